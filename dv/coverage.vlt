`verilator_config
// Only the RTL and the cover points are measured. The rest of the testbench carries no line
// counters, which also keeps counters out of checker function calls that -Wall flags as side
// effects.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/sram/*"
coverage_off -file "*dv/checkers/*_sva.sv"
