rtl/rx/dr_ddc_pkg.sv
rtl/rx/dr_ddc_schedule_check.sv
rtl/rx/dr_ddc_x3.sv
rtl/rx/dr_ddc_halfband.sv
rtl/rx/dr_ddc_out.sv
rtl/rx/dr_ddc.sv
