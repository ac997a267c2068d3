`verilator_config

// Every module includes the shared FUJ_ localparam files whole and uses a few
// names. A waiver by include file name missed most of these warnings, so the
// waiver matches the shared prefix instead.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'FUJ_*'"

// The synchronized reset drives asynchronous resets, and the bound checkers read
// it in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*/fuj_rst_sync.v" -match "*'*.rs_sync_q'"
