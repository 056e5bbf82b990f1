`verilator_config
// Waivers for lint, each with its reason.
// The package carries constants and functions for every unit, and its sizing functions read
// only some fields of the build configuration they take.
lint_off -rule UNUSEDPARAM -file "*/bmb_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/bmb_pkg.sv"
// Every assertion's "disable iff (!rst_ni)" counts as a synchronous use of the asynchronous
// reset, so this warning fires on every unit with assertions. The lint-reset-<build> pass
// checks the logic for it with the assertions removed (SYNTHESIS) and this file not read.
lint_off -rule SYNCASYNCNET
