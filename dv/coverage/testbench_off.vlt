// Testbench coverage switch

`verilator_config

// Count no line or branch outside the RTL
// The report reads only the RTL lines and the cover points. The counters would be inlined into every
// call of the testbench tasks, and those of the bound checkers run on every clock. Cover points of the
// testbenches and checkers are still counted. Verilator matches each pattern against the path as the
// file list gives it, before ../ is resolved, so a pattern that ends in a bare * in a bench folder would
// also take the RTL that the bench's file list reaches through ../.
coverage_off -file "dv/tb/tb.sv"
coverage_off -file "dv/tb/ard_tb_*"
coverage_off -file "dv/tb/../sva/*"
coverage_off -file "dv/unit/*/tb_*.sv"
coverage_off -file "dv/unit/*/../../sva/*"
coverage_off -file "dv/unit/schbnk/schbnk_*.sv"
coverage_off -file "dv/unit/lib/fakeregfile_*.v"
