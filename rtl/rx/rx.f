-f rtl/rx/dr_ddc.f
-f rtl/rx/dr_rx_agc.f
rtl/rx/dr_rx_path.sv
