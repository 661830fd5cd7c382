# M11: the default of smp_o in vs_front's output block. Every field of the struct
# is assigned after it, so the default is dead code: the netlists are the same.
[gold]
read_slang -D SYNTHESIS --top vs_front rtl/vs_pkg.sv gold/rtl/vs_front.sv
prep -top vs_front

[gate]
read_slang -D SYNTHESIS --top vs_front rtl/vs_pkg.sv rtl/vs_front.sv
prep -top vs_front

[strategy sat]
use sat
depth 5
