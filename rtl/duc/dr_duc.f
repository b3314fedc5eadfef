rtl/duc/dr_duc_tables_pkg.sv
rtl/duc/dr_duc_pkg.sv
rtl/duc/dr_duc_feed.sv
rtl/duc/dr_duc_halfband.sv
rtl/duc/dr_duc_x3.sv
rtl/duc/dr_duc_nco.sv
rtl/duc/dr_duc.sv
