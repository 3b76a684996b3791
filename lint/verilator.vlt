// ============================================================================
// lint/verilator.vlt: lint waivers, each with its reason
// ============================================================================
`verilator_config

// The package carries every encoding of the protocol and the register map,
// and no single build reads all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/agr_pkg.sv"
