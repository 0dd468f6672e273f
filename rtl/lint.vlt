`verilator_config

// Checker resets
// A bound checker samples the reset in disable iff, which Verilator counts as
// a synchronous use of an asynchronous reset. We waive the rule only where the
// message names a checker under rtl/sva/. The RTL-only pass of make lint runs
// without the checkers, so real mixing in the design is still reported there.
lint_off -rule SYNCASYNCNET -file "*" -match "*rtl/sva/*"

// Reset synchronizer
// The last stage of the chain drives the asynchronous resets downstream while
// the chain itself shifts on the clock, so one vector has both uses by design.
lint_off -rule SYNCASYNCNET -file "*/cbt_reset_sync.sv"

// Package constants
// The package also serves units that are not in every build, such as the
// flush and the soft engines, so some of its constants have no reader yet.
lint_off -rule UNUSEDPARAM -file "*/cbt_pkg.sv"

// The test-pattern package and the field package serve several builds, and
// the unit builds of the test-pattern modules read only part of them.
lint_off -rule UNUSEDPARAM -file "*/cbt_tp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/cbt_gf_pkg.sv"
