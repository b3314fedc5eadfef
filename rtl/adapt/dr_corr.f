rtl/adapt/dr_corr_basis.sv
rtl/adapt/dr_corr_mac.sv
rtl/adapt/dr_corr.sv
