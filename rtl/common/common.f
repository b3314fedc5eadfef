rtl/common/dr_pkg.sv
rtl/common/dr_ram_pkg.sv
rtl/common/dr_reset_sync.sv
rtl/common/dr_delay.sv
rtl/common/dr_onehot_mux.sv
rtl/common/dr_fifo.sv
rtl/common/dr_cmul3.sv
rtl/common/dr_ram_1rw_macro.sv
rtl/common/dr_ram_1r1w_macro.sv
rtl/common/dr_ram_tiles.sv
rtl/common/dr_ram_1rw.sv
rtl/common/dr_ram_1r1w_mask.sv
rtl/common/dr_ram_1r1w.sv
rtl/common/dr_ram_2r1w.sv
rtl/common/dr_rsqrt_seed.sv
rtl/common/dr_rsqrt.sv
