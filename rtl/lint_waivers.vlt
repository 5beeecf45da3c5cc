`verilator_config
// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

// Shared headers
// Every module includes the shared definitions and coefficient tables, and each
// uses only a few of their localparams. Verilator 5.052 drops these file
// waivers when a header is read again for another module, so every includer
// also wraps the include in lint_off and lint_on UNUSEDPARAM.
lint_off -rule UNUSEDPARAM -file "*mk_defs.vh"
lint_off -rule UNUSEDPARAM -file "*mk_coeffs.vh"
