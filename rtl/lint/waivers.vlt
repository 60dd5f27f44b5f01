`verilator_config
// =============================================================================
// waivers.vlt
// Lint waivers, each with its reason
// =============================================================================

// Package constants and accessors serve every unit and the testbench, so some
// are unused in any one build.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/snd_pkg.sv"

// Header accessors take the whole 128-bit header and read one field of it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/snd_pkg.sv" -match "*Bits of function variable are not used: 'hdr'*"
