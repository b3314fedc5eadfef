rtl/txout/dr_txout_ramp.sv
rtl/txout/dr_txout_protect.sv
rtl/txout/dr_txout_meter.sv
rtl/txout/dr_txout.sv
