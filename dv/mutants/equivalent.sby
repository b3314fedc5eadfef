# Miter of one mutant row, filled in by scripts/mutants.py

[options]
mode prove
depth {depth}

# On the dr_duc_halfband miter bitwuzla finished the induction step in about
# 30 seconds, while yices was still running after a minute
[engines]
smtbmc bitwuzla

[script]
# A cut submodule, the same in both copies, is turned into ports. Its inputs
# are compared and its outputs are inputs shared by both copies.
read_slang -DSYNTHESIS --no-implicit-memories --keep-hierarchy --top {top} {parameters} {gold}
hierarchy -top {top}
{keep}
proc
flatten
{evert}
hierarchy -top {top}
prep -top {top}
memory_map
chformal -remove
opt_clean
rename {top} gold
design -stash gold

read_slang -DSYNTHESIS --no-implicit-memories --keep-hierarchy --top {top} {parameters} {gate}
hierarchy -top {top}
{keep}
proc
flatten
{evert}
hierarchy -top {top}
prep -top {top}
memory_map
chformal -remove
opt_clean
rename {top} gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# Every register of one name must hold the same value in both, which makes
# the miter inductive. Expose them before async2sync, which moves the reset
# mux onto the register outputs. Nets are split first so that an undriven bit
# beside a register is not exposed, because it is free in each copy.
splitnets -driver
expose -dff -shared {expose}
async2sync

# The base case starts both copies from the same all-zero state
setundef -init -zero
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
