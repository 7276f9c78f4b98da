`verilator_config
// Coverage counts the design only.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/bfm/*"
coverage_off -file "*dv/tlm/*"
