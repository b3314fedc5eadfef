# No output of dr_regs may depend on an input in the same cycle: the input
# cone of every output port, cut at the flops, must hold no input port
read_slang -DSYNTHESIS rtl/common/dr_pkg.sv rtl/regs/dr_regs_pkg.sv rtl/regs/dr_regs_counter.sv rtl/regs/dr_regs_forward.sv rtl/regs/dr_regs_actuator.sv rtl/regs/dr_regs_irq.sv rtl/regs/dr_regs_port.sv rtl/regs/dr_regs.sv --top dr_regs
hierarchy -top dr_regs
proc
flatten
opt_clean
select -assert-none o:* %ci*:-$adff,$dff,$adffe,$dffe,$sdff,$aldff,$dffsr i:* %i
