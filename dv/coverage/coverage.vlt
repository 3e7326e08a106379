`verilator_config

// TESTBENCH CODE
// The report counts the RTL only. Cover points keep their counters.
coverage_off -file "*/tb/*"
coverage_off -file "*tb_hnt_*"
coverage_off -file "*/formal/*"
