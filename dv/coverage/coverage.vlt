`verilator_config

// Line and branch coverage is counted for the RTL only, so the testbench
// carries no counters. Checkers and the test-plan cover points stay.
coverage_off -file "dv/tests/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/bfm/*"
coverage_off -file "dv/tb/*"
coverage_off -file "dv/cut/*"
coverage_off -file "dv/unit/*"
