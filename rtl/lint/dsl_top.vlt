// ============================================================================
// dsl_top.vlt : Verilator lint waivers
// ============================================================================
`verilator_config

// Macro black boxes have no body, so their inputs are unused and their
// outputs undriven by design.
lint_off -rule UNUSEDSIGNAL -file "*syn/macros_bb.v"
lint_off -rule UNDRIVEN -file "*syn/macros_bb.v"

// The black boxes of all macros share one file.
lint_off -rule DECLFILENAME -file "*syn/macros_bb.v"


// The synchronizer's last stage drives every asynchronous reset in the block
// while the stages feed each other as data, which is its purpose.
lint_off -rule SYNCASYNCNET -file "*rtl/common/dsl_rst_sync.v"
