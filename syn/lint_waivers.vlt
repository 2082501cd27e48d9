// =============================================================================
// lint_waivers.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// Package constants
// The package names whole encoding tables (TLP types, completion status,
// message routing), and every build uses only the codes its units decode.
lint_off -rule UNUSEDPARAM -file "*/csw_pkg.sv"
