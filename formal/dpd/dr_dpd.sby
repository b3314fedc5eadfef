[tasks]
bank
act
pair

[options]
bank: mode prove
bank: depth 8
act: mode prove
act: depth 16
pair: mode prove
pair: depth 16

[engines]
smtbmc yices

[script]
bank: read_slang -DFORMAL -DSYNTHESIS dr_pkg.sv dr_dpd_bank.sv --top dr_dpd_bank
act: read_slang -DFORMAL -DSYNTHESIS dr_pkg.sv dr_ram_pkg.sv dr_cmul3.sv dr_ram_1r1w_macro.sv dr_ram_tiles.sv dr_ram_1r1w_mask.sv dr_ram_1r1w.sv dr_sim_macro_1r1w.sv fakeregfile_128x64.sv dr_dpd_bin_edges.sv dr_dpd_bin.sv dr_dpd_bank.sv dr_dpd_branch.sv dr_dpd_act.sv --top dr_dpd_act
pair: read_slang -DFORMAL -DSYNTHESIS dr_pkg.sv dr_ram_pkg.sv dr_cmul3.sv dr_ram_1r1w_macro.sv dr_ram_tiles.sv dr_ram_1r1w_mask.sv dr_ram_1r1w.sv dr_sim_macro_1r1w.sv fakeregfile_128x64.sv dr_dpd_bin_edges.sv dr_dpd_bin.sv dr_dpd_bank.sv dr_dpd_branch.sv dr_dpd_act.sv dr_dpd_pair_formal.sv --top dr_dpd_pair_formal
bank: prep -top dr_dpd_bank
act: prep -top dr_dpd_act
pair: prep -top dr_dpd_pair_formal
async2sync

[files]
../../rtl/common/dr_formal_reset.svh
../../rtl/common/dr_pkg.sv
../../rtl/common/dr_ram_pkg.sv
../../rtl/common/dr_cmul3.sv
../../rtl/common/dr_ram_1r1w_macro.sv
../../rtl/common/dr_ram_tiles.sv
../../rtl/common/dr_ram_1r1w_mask.sv
../../rtl/common/dr_ram_1r1w.sv
../../rtl/sim/dr_sim_macro_1r1w.sv
../../rtl/sim/fakeregfile_128x64.sv
../../rtl/dpd/dr_dpd_bin_edges.sv
../../rtl/dpd/dr_dpd_bin.sv
../../rtl/dpd/dr_dpd_bank.sv
../../rtl/dpd/dr_dpd_branch.sv
../../rtl/dpd/dr_dpd_act.sv
dr_dpd_pair_formal.sv
