rtl/adapt/dr_align_taps.sv
rtl/adapt/dr_align_mac.sv
rtl/adapt/dr_align_peak.sv
rtl/adapt/dr_align_frac.sv
rtl/adapt/dr_align_interp.sv
rtl/adapt/dr_align_scale.sv
rtl/adapt/dr_align_gain.sv
rtl/adapt/dr_align.sv
