-f rtl/common/common.f
-f rtl/adapt/dr_solve.f
-f rtl/adapt/dr_corr.f
-f rtl/adapt/dr_loop.f
-f rtl/adapt/dr_cap.f
-f rtl/adapt/dr_align.f
