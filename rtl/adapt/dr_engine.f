-f rtl/common/common.f
-f rtl/adapt/dr_solve.f
-f rtl/adapt/dr_corr.f
-f rtl/adapt/dr_loop.f
-f rtl/adapt/dr_cap.f
-f rtl/adapt/dr_align.f
rtl/regs/dr_regs_counter.sv
rtl/adapt/dr_adapt_regs.sv
rtl/adapt/dr_adapt.sv
