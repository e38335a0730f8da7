// Testbench coverage switch

`verilator_config

// Count no line or branch of the testbenches
// The report reads only the RTL lines and the cover points, and the counters would be inlined
// into every call of the testbench tasks. Cover points of the testbenches are still counted.
coverage_off -file "dv/tb/tb.sv"
coverage_off -file "dv/tb/ard_tb_*"
coverage_off -file "dv/unit/*/tb_*.sv"
