// ----------------------------------------------------------------------------
// waivers.vlt : Verilator lint waivers for the shipped builds
// ----------------------------------------------------------------------------

`verilator_config

// ============================================================================
// Packages
// ============================================================================

// The shared packages hold constants for every unit, and each build uses
// only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ecc/hf_ecc_pkg.sv"
