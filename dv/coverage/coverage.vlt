`verilator_config
// Line and branch points of the design only. Cover points in the testbench are kept, because
// coverage_off leaves user coverage alone.
coverage_off -file "dv/*"
coverage_off -file "*/tb_top/*"
