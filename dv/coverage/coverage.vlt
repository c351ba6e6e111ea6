`verilator_config
// line points of the design alone: the testbench, model and macro models are left uninstrumented,
// which also keeps their C++ small; cover properties and covergroups there still count
coverage_off -file "dv/*"
coverage_off -file "*verilated_std.sv"
