# Router unit equivalence

# Map memories to flops, so the SAT strategy takes every partition. Internal names are kept,
# so the registers of both designs are matched and each partition stays small.
[gold]
read_rtlil gold.il
memory_map

[gate]
read_rtlil gate.il
memory_map

[strategy sat]
use sat
depth 5
