rtl/adapt/dr_loop_ratio.sv
rtl/adapt/dr_loop_paths.sv
rtl/adapt/dr_loop_writer.sv
rtl/adapt/dr_loop_regen.sv
rtl/adapt/dr_loop_sets.sv
rtl/adapt/dr_loop_judge.sv
rtl/adapt/dr_loop_visit.sv
rtl/adapt/dr_loop.sv
