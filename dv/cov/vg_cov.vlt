`verilator_config
// Code coverage (make COVERAGE=1): only the RTL is instrumented. The testbench, the
// reference model, the agents, the bound checkers and Verilator's own std package carry
// no line or branch points; covergroups (--coverage-user) are not affected.
coverage_off -file "dv/*"
coverage_off -file "*verilated_std.sv"
