# =============================================================================
# rx_credits.sby
# Receive credit balance, by induction
# =============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SND_FV_RX_BALANCE --top snd_rx_check_fv snd_pkg.sv snd_cfg_if.sv snd_ctl_if.sv snd_tlp_if.sv snd_rxc_if.sv snd_np_if.sv snd_post_if.sv snd_fence_if.sv snd_err_if.sv snd_ram_2p.sv snd_rx_pkg.sv snd_rx_decode.sv snd_rx_post_buf.sv snd_rx_check.sv snd_rx_check_chk.sv snd_rx_check_fv.sv
hierarchy -top snd_rx_check_fv
blackbox snd_ram_2p
prep -top snd_rx_check_fv

[files]
../rtl/pkg/snd_pkg.sv
../rtl/if/snd_cfg_if.sv
../rtl/if/snd_ctl_if.sv
../rtl/if/snd_tlp_if.sv
../rtl/if/snd_rxc_if.sv
../rtl/if/snd_np_if.sv
../rtl/if/snd_post_if.sv
../rtl/if/snd_fence_if.sv
../rtl/if/snd_err_if.sv
../rtl/lib/snd_ram_2p.sv
../rtl/rx/snd_rx_pkg.sv
../rtl/rx/snd_rx_decode.sv
../rtl/rx/snd_rx_post_buf.sv
../rtl/rx/snd_rx_check.sv
../rtl/rx/snd_rx_check_chk.sv
snd_rx_check_fv.sv
