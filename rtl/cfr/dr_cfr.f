rtl/cfr/dr_cfr_tables_pkg.sv
rtl/cfr/dr_cfr_pkg.sv
rtl/cfr/dr_cfr_det.sv
rtl/cfr/dr_cfr_gen.sv
rtl/cfr/dr_cfr_table.sv
rtl/cfr/dr_cfr_stage.sv
rtl/cfr/dr_cfr_pulse.sv
rtl/cfr/dr_clip_seed.sv
rtl/cfr/dr_clip_rsqrt.sv
rtl/cfr/dr_clip.sv
rtl/cfr/dr_cfr.sv
