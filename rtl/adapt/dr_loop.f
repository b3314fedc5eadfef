rtl/adapt/dr_loop_regen.sv
rtl/adapt/dr_loop.sv
