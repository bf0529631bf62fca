`verilator_config
coverage_off -file "dv/*"
coverage_off -file "rtl/sim_models/*"
coverage_off -file "*/verilated_std.sv"
