`verilator_config
// The figures count the design only. These files are testbench code.
coverage_off -file "*dv/tb/*"   // router testbench
coverage_off -file "*dv/unit/*" // unit testbenches and their models
coverage_off -file "*dv/bfm/*"  // bus-functional models
coverage_off -file "*dv/tlm/*"  // transaction-level model and scoreboard
