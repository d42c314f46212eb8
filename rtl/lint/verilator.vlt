// =============================================================================
// rtl/lint/verilator.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// Macro blackboxes have no body, so their inputs are unread and their
// outputs undriven by design.
lint_off -rule UNUSEDSIGNAL -file "*rtl/macros/bb/*"
lint_off -rule UNDRIVEN -file "*rtl/macros/bb/*"

// Packages hold the constants of every unit and of the register header, and
// not every constant is read by the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "*rtl/tdbs_*_pkg.sv"

// An output that the parent does not need is connected to nothing with an
// empty named connection, which states the intent at the instance.
lint_off -rule PINCONNECTEMPTY

// Pass 2 needs neither the yaw rate nor the pose velocity of the ego result.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tdbs_dbsm.sv" -match "*'i_ego'[107:84,65:0]*"
