`verilator_config

// Only the RTL is measured, so the testbenches, models and property modules carry no line or branch points
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/sys/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/model/*"
coverage_off -file "*formal/*"

