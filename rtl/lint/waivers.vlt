// ============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// The package carries constants of both builds and of the interface
// specification; a build or a lint of one unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/dk_pkg.sv"

// The synchronized reset also disables the concurrent assertions, which
// counts as a synchronous use of the reset net in this lint.
lint_off -rule SYNCASYNCNET -file "*/dk_rst_sync.sv"
