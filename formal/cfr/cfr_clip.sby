[tasks]
steps
slice
rsqrt_yices rsqrt
rsqrt_bitwuzla rsqrt
rsqrt_pdr rsqrt
bound
small4 small
small6 small
small8 small

[options]
steps: mode bmc
steps: depth 16
slice: mode bmc
slice: depth 110
rsqrt_yices: mode bmc
rsqrt_bitwuzla: mode bmc
rsqrt_pdr: mode prove
rsqrt: depth 12
bound: mode bmc
bound: depth 16
small: mode bmc
small: depth 16

[engines]
steps: smtbmc bitwuzla
slice: smtbmc yices
rsqrt_yices: smtbmc yices
rsqrt_bitwuzla: smtbmc bitwuzla
rsqrt_pdr: abc pdr
bound: smtbmc bitwuzla
small: smtbmc bitwuzla

[script]
steps: read_slang -DFORMAL -DSYNTHESIS --top dr_clip dr_pkg.sv dr_cfr_tables_pkg.sv dr_cfr_pkg.sv dr_clip_seed.sv dr_clip_rsqrt.sv dr_delay.sv dr_clip.sv
steps: prep -top dr_clip
steps: chformal -remove c:*u_rsqrt.f_* c:*f_clip_bound
slice: read_slang -DFORMAL -DSYNTHESIS --top dr_clip_rsqrt_formal dr_pkg.sv dr_cfr_tables_pkg.sv dr_cfr_pkg.sv dr_clip_seed.sv dr_clip_rsqrt.sv dr_clip_rsqrt_formal.sv
slice: prep -top dr_clip_rsqrt_formal
rsqrt: read_slang -DFORMAL -DSYNTHESIS --top dr_clip_rsqrt dr_pkg.sv dr_cfr_tables_pkg.sv dr_cfr_pkg.sv dr_clip_seed.sv dr_clip_rsqrt.sv
rsqrt: prep -top dr_clip_rsqrt
bound: read_slang -DFORMAL -DSYNTHESIS --top dr_clip dr_pkg.sv dr_cfr_tables_pkg.sv dr_cfr_pkg.sv dr_clip_seed.sv dr_clip_rsqrt.sv dr_delay.sv dr_clip.sv
bound: prep -top dr_clip
bound: chformal -assert2assume c:*u_rsqrt.f_*
small4: read_slang -DFORMAL -DSYNTHESIS --top dr_clip_formal -G SIZE_W=4 dr_pkg.sv dr_cfr_tables_pkg.sv dr_cfr_pkg.sv dr_clip_seed.sv dr_clip_rsqrt.sv dr_delay.sv dr_clip.sv dr_clip_formal.sv
small6: read_slang -DFORMAL -DSYNTHESIS --top dr_clip_formal -G SIZE_W=6 dr_pkg.sv dr_cfr_tables_pkg.sv dr_cfr_pkg.sv dr_clip_seed.sv dr_clip_rsqrt.sv dr_delay.sv dr_clip.sv dr_clip_formal.sv
small8: read_slang -DFORMAL -DSYNTHESIS --top dr_clip_formal -G SIZE_W=8 dr_pkg.sv dr_cfr_tables_pkg.sv dr_cfr_pkg.sv dr_clip_seed.sv dr_clip_rsqrt.sv dr_delay.sv dr_clip.sv dr_clip_formal.sv
small: prep -top dr_clip_formal
small: chformal -assert2assume c:*u_rsqrt.f_*

[files]
../../rtl/common/dr_pkg.sv
../../rtl/common/dr_delay.sv
../../rtl/cfr/dr_cfr_tables_pkg.sv
../../rtl/cfr/dr_cfr_pkg.sv
../../rtl/cfr/dr_clip_seed.sv
../../rtl/cfr/dr_clip_rsqrt.sv
../../rtl/cfr/dr_clip.sv
dr_clip_formal.sv
dr_clip_rsqrt_formal.sv
