dv/tb/dr_sys_if.sv
dv/tb/dr_axil_if.sv
dv/tb/dr_axis_if.sv
dv/tb/dr_dac_if.sv
dv/tb/dr_obs_if.sv
dv/tb/dr_tb_pkg.sv
