`verilator_config
// =============================================================================
// waivers.vlt
// Lint waivers, each with its reason
// =============================================================================

// Package constants and accessors serve every unit and the testbench, so some
// are unused in any one build.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/snd_pkg.sv"
