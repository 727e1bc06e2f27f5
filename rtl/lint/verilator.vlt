`verilator_config

// Assertions use rst_n in disable iff, which Verilator counts as a synchronous use
// of an asynchronous reset. Assertions are not synthesized, so the mix is harmless.
lint_off -rule SYNCASYNCNET
