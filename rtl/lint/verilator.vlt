// =============================================================================
// rtl/lint/verilator.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// Macro blackboxes have no body, so their inputs are unread and their
// outputs undriven by design.
lint_off -rule UNUSEDSIGNAL -file "*rtl/macros/bb/*"
lint_off -rule UNDRIVEN -file "*rtl/macros/bb/*"
