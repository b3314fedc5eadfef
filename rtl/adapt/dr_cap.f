rtl/adapt/dr_cap_buffer.sv
rtl/adapt/dr_cap.sv
