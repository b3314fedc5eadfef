rtl/dpd/dr_dpd_bin_edges.sv
rtl/dpd/dr_dpd_bin.sv
rtl/dpd/dr_dpd_bank.sv
rtl/dpd/dr_dpd_branch.sv
rtl/dpd/dr_dpd_act.sv
