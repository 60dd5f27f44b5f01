`verilator_config
// =============================================================================
// exclude.vlt
// Coverage exclusions, each with its reason
// =============================================================================

// Bound checkers and cover modules are verification code, not shipped RTL
coverage_off -file "*rtl/*/*_chk.sv"
coverage_off -file "*rtl/*/*_cov.sv"
