# =============================================================================
# cont_bound.sby
# Containment gate within one cycle of detection
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top snd_cont_bound_fv snd_pkg.sv snd_cfg_if.sv snd_ctl_if.sv snd_err_if.sv snd_csr_if.sv snd_containment.sv snd_cont_bound_fv.sv
prep -top snd_cont_bound_fv

[files]
../rtl/pkg/snd_pkg.sv
../rtl/if/snd_cfg_if.sv
../rtl/if/snd_ctl_if.sv
../rtl/if/snd_err_if.sv
../rtl/if/snd_csr_if.sv
../rtl/cont/snd_containment.sv
snd_cont_bound_fv.sv
