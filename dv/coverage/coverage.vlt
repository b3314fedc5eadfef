`verilator_config

// Lines and branches are measured on the RTL only. Cover points and
// covergroups are recorded wherever they are declared.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/model/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*rtl/sim/*"
coverage_off -file "*dv/coverage/dr_cover_groups.sv"
