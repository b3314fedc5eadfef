rtl/adapt/dr_fp_round.sv
rtl/adapt/dr_fp_mul.sv
rtl/adapt/dr_fp_add.sv
rtl/adapt/dr_fp_cmac.sv
rtl/adapt/dr_fp_from_int.sv
rtl/adapt/dr_solve_pkg.sv
rtl/adapt/dr_solve_intake.sv
rtl/adapt/dr_solve_pivot.sv
rtl/adapt/dr_solve_seq.sv
rtl/adapt/dr_solve_datapath.sv
rtl/adapt/dr_solve.sv
