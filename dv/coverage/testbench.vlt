`verilator_config

// only the RTL's lines and the checkers' cover points are counted
coverage_off -file "dv/top/*"
coverage_off -file "dv/unit/*"
