[tasks]
bank

[options]
mode bmc
depth 40

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top dr_cfr_gen_formal dr_pkg.sv dr_ram_pkg.sv dr_delay.sv dr_cmul3.sv dr_ram_1r1w_macro.sv dr_ram_tiles.sv dr_ram_1r1w_mask.sv dr_ram_1r1w.sv dr_cfr_tables_pkg.sv dr_cfr_pkg.sv dr_cfr_gen.sv dr_sim_macro_1r1w.sv fakeregfile_128x64.sv dr_cfr_gen_formal.sv
prep -top dr_cfr_gen_formal
memory -nomap

[files]
../../rtl/common/dr_pkg.sv
../../rtl/common/dr_ram_pkg.sv
../../rtl/common/dr_delay.sv
../../rtl/common/dr_cmul3.sv
../../rtl/common/dr_ram_1r1w_macro.sv
../../rtl/common/dr_ram_tiles.sv
../../rtl/common/dr_ram_1r1w_mask.sv
../../rtl/common/dr_ram_1r1w.sv
../../rtl/cfr/dr_cfr_tables_pkg.sv
../../rtl/cfr/dr_cfr_pkg.sv
../../rtl/cfr/dr_cfr_gen.sv
../../rtl/sim/dr_sim_macro_1r1w.sv
../../rtl/sim/fakeregfile_128x64.sv
dr_cfr_gen_formal.sv
