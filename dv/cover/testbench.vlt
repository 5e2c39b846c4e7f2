// Testbench code without counters

`verilator_config

// Count the design and the cover points alone, since the report reads nothing else
coverage_off -file "dv/tb/*"
coverage_off -file "dv/unit/*"
