[tasks]
bank

[options]
bank: mode bmc
bank: depth 24

[engines]
smtbmc yices

[script]
bank: read_slang -DFORMAL -DSYNTHESIS --keep-hierarchy dr_pkg.sv dr_ram_pkg.sv dr_delay.sv dr_onehot_mux.sv dr_fifo.sv dr_sim_macro_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv dr_ram_1r1w_macro.sv dr_ram_tiles.sv dr_ram_1r1w_mask.sv dr_ram_1r1w.sv dr_fp_round.sv dr_fp_mul.sv dr_fp_add.sv dr_fp_cmac.sv dr_loop_writer.sv dr_loop_regen.sv dr_loop_regen_formal.sv --top dr_loop_regen_formal
# The MAC and the RAM contents do not decide which bank is written, so their
# outputs are cut free
bank: hierarchy -top dr_loop_regen_formal
bank: cutpoint dr_fp_cmac* dr_ram_1r1w*
bank: prep -top dr_loop_regen_formal
async2sync

[files]
../../rtl/common/dr_pkg.sv
../../rtl/common/dr_ram_pkg.sv
../../rtl/common/dr_delay.sv
../../rtl/common/dr_onehot_mux.sv
../../rtl/common/dr_fifo.sv
../../rtl/sim/dr_sim_macro_1r1w.sv
../../rtl/sim/fakeregfile_128x64.sv
../../rtl/sim/fakeregfile_64x64.sv
../../rtl/common/dr_ram_1r1w_macro.sv
../../rtl/common/dr_ram_tiles.sv
../../rtl/common/dr_ram_1r1w_mask.sv
../../rtl/common/dr_ram_1r1w.sv
../../rtl/adapt/dr_fp_round.sv
../../rtl/adapt/dr_fp_mul.sv
../../rtl/adapt/dr_fp_add.sv
../../rtl/adapt/dr_fp_cmac.sv
../../rtl/adapt/dr_loop_writer.sv
../../rtl/adapt/dr_loop_regen.sv
dr_loop_regen_formal.sv
