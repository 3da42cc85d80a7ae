`verilator_config

// The package is shared by every unit and by the testbenches, so any one
// build leaves some of its constants unused.
lint_off -rule UNUSEDPARAM -file "*/fa_pkg.sv"

// Concurrent assertions sample the reset through disable iff, and the linter
// counts that as a synchronous use of an asynchronous reset. This holds for
// the reset pin and for the synchronizer flop that drives the internal reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*/fa_rst_sync.sv" -match "*u_rst_sync.sync_q'*"
