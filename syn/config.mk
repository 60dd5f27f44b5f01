# =============================================================================
# config.mk
# OpenROAD flow configuration, IHP SG13G2 at 80 MHz
# =============================================================================

export DESIGN_NAME     = snd_rc_top
export DESIGN_NICKNAME = snd_rc
export PLATFORM        = ihp-sg13g2

# Sources in file-list order, packages and interfaces first
export SND_ROOT        := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES   := $(shell $(SND_ROOT)/syn/filelist.sh $(SND_ROOT) rtl/snd_rc.f)
export VERILOG_DEFINES = -DSND_SRAM_MACROS
export SDC_FILE        = $(SND_ROOT)/syn/snd_rc.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1

# Two-port SRAM macros behind snd_ram_2p
SRAM_DIR  = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_2P   = RM_IHPSG13_2P_64x32_c2 RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_512x32_c2_bm_bist
export ADDITIONAL_LEFS      = $(foreach m,$(SRAM_2P),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_2P),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_2P),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(SRAM_2P),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS       = $(foreach m,$(SRAM_2P),$(SRAM_DIR)/gds/$(m).gds)

export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2
export CORE_UTILIZATION  = 40
export PLACE_DENSITY     = 0.6

# The device-read ring of each port (32 x 146 bits) is a register array that
# is compared in every entry each cycle and read at three indices, so it is
# kept in flops on purpose and the flow's memory limit is raised past it.
export SYNTH_MEMORY_MAX_BITS = 4672
