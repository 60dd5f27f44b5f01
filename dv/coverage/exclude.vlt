`verilator_config
// =============================================================================
// exclude.vlt
// Coverage exclusions, each with its reason
// =============================================================================

// Bound checkers and cover modules are verification code, not shipped RTL
coverage_off -file "*rtl/*/*_chk.sv"
coverage_off -file "*rtl/*/*_cov.sv"

// Simulation model of the SRAM macro's undefined read during a same-address
// write. Synthesis builds the macros instead (SND_SRAM_MACROS), and the RAM
// checker (a_no_collision) fails any run that writes and reads one address in
// the same cycle.
coverage_off -file "*rtl/lib/snd_ram_2p.sv" -lines 151-157
