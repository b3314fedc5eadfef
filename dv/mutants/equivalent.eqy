# Equivalence of one mutant row, filled in by scripts/mutants.py

# Case tables become ROMs in proc, and the sby flow of eqy does not take memories
[gold]
read_slang -DSYNTHESIS --no-implicit-memories --top {top} {parameters} {gold}
prep -flatten -top {top}
memory_map

[gate]
read_slang -DSYNTHESIS --no-implicit-memories --top {top} {parameters} {gate}
prep -flatten -top {top}
memory_map

# Merge all partitions, because a solver run per matched register took minutes per module
[partition *]
merge *

# Unbounded proof
[strategy pdr]
use sby
engine abc pdr
