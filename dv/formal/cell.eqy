# Equivalence of one combinational cell at one parameter set (the test plan, "Formal"); make eqy
# fills in the gold and gate files, the module and its parameters. Internal names are purged so
# that only the ports are matched, and all outputs form one partition, proved by sby with abc
# pdr (structural hashing merges the identical gate structures at once; SAT on the per-bit
# partitions of the carry-save tree took longer than ten minutes).
[gold]
read_slang @GOLD@ --top @TOP@ @PARAMS@
prep -top @TOP@
flatten
opt_clean -purge

[gate]
read_slang @GATE@ --top @TOP@ @PARAMS@
prep -top @TOP@
flatten
opt_clean -purge

[collect *]
group *

[strategy sby]
use sby
engine abc pdr
depth 1
