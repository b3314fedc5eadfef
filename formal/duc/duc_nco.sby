[tasks]
phase

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top dr_duc_nco dr_pkg.sv dr_duc_pkg.sv dr_duc_tables_pkg.sv dr_duc_nco.sv
prep -top dr_duc_nco

[files]
../../rtl/common/dr_formal_reset.svh
../../rtl/common/dr_pkg.sv
../../rtl/duc/dr_duc_pkg.sv
../../rtl/duc/dr_duc_tables_pkg.sv
../../rtl/duc/dr_duc_nco.sv
