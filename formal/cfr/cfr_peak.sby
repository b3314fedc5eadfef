[tasks]
peak

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS --top dr_cfr_det dr_pkg.sv dr_cfr_tables_pkg.sv dr_cfr_pkg.sv dr_cfr_det.sv
prep -top dr_cfr_det

[files]
../../rtl/common/dr_pkg.sv
../../rtl/cfr/dr_cfr_tables_pkg.sv
../../rtl/cfr/dr_cfr_pkg.sv
../../rtl/cfr/dr_cfr_det.sv
