// ============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// The package carries constants of both builds and of the interface
// specification; a build or a lint of one unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/dk_pkg.sv"

// The two synchronizer stages are one vector, so Verilator sees the first
// stage read on the clock by the last stage and by the run copy while the
// last stage clears flops asynchronously. The disable iff and $past of the
// assertions also sample this reset on the clock. Verilator reports the net
// once, so the entry hides every synchronous use of the reset, and data uses
// are caught by the reset load check of make elab instead.
lint_off -rule SYNCASYNCNET -file "*/dk_rst_sync.sv" -match "*u_rst_sync.sync_q'*"
