rtl/rx/dr_rx_tables_pkg.sv
rtl/rx/dr_rx_agc_meter.sv
rtl/rx/dr_rx_agc_comp.sv
rtl/rx/dr_rx_agc.sv
