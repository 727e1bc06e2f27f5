`verilator_config

// Assertions use rst_n in disable iff, which Verilator counts as a synchronous use
// of an asynchronous reset. Assertions are not synthesized, so the mix is harmless.
lint_off -rule SYNCASYNCNET

// The package holds the figures and helpers of every unit and both builds, and
// each helper takes the whole configuration struct to read a few fields of it.
// A build that uses only part of the package is not a fault.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hum_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/hum_pkg.sv"

// Copies refused at admission all belong to replicated frames, so the release unit
// sets the replicated flag of their headroom return itself.
lint_off -rule UNUSEDSIGNAL -file "*rtl/core/hum_re_release.sv" -match "*adm_end_hr*"
