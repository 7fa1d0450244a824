`verilator_config

// Only the RTL is measured, so the testbenches, models and property modules carry no line or branch points
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/sys/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/model/*"
coverage_off -file "*formal/*"


// The macro models stand in for the PDK's RAM macros in simulation and are not taped out as RTL
coverage_off -file "*rtl/macros/*"
