[tasks]
rsqrt
steps
small6 small
bound

[options]
mode bmc
timeout 3600
rsqrt: depth 11
steps: depth 15
small: depth 15
bound: depth 15

[engines]
smtbmc bitwuzla

[script]
rsqrt: read_slang -DFORMAL -DSYNTHESIS --top dr_clip_rsqrt dr_pkg.sv dr_cfr_tables_pkg.sv dr_cfr_pkg.sv dr_clip_seed.sv dr_clip_rsqrt.sv
rsqrt: prep -top dr_clip_rsqrt
steps: read_slang -DFORMAL -DSYNTHESIS --top dr_clip dr_pkg.sv dr_cfr_tables_pkg.sv dr_cfr_pkg.sv dr_clip_seed.sv dr_clip_rsqrt.sv dr_delay.sv dr_clip.sv
small6: read_slang -DFORMAL -DSYNTHESIS --top dr_clip_formal -G SIZE_W=6 dr_pkg.sv dr_cfr_tables_pkg.sv dr_cfr_pkg.sv dr_clip_seed.sv dr_clip_rsqrt.sv dr_delay.sv dr_clip.sv dr_clip_formal.sv
bound: read_slang -DFORMAL -DSYNTHESIS --top dr_clip dr_pkg.sv dr_cfr_tables_pkg.sv dr_cfr_pkg.sv dr_clip_seed.sv dr_clip_rsqrt.sv dr_delay.sv dr_clip.sv
steps: prep -top dr_clip
small: prep -top dr_clip_formal
bound: prep -top dr_clip
memory_map
steps: chformal -remove c:*u_rsqrt.f_* c:*f_clip_bound
small: chformal -assert2assume c:*u_rsqrt.f_*
bound: chformal -assert2assume c:*u_rsqrt.f_*

[files]
../../rtl/common/dr_formal_reset.svh
../../rtl/common/dr_pkg.sv
../../rtl/common/dr_delay.sv
../../rtl/cfr/dr_cfr_tables_pkg.sv
../../rtl/cfr/dr_cfr_pkg.sv
../../rtl/cfr/dr_clip_seed.sv
../../rtl/cfr/dr_clip_rsqrt.sv
../../rtl/cfr/dr_clip.sv
dr_clip_formal.sv
