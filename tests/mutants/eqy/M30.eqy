# M30: the reset value of the pending restart index. The index is read only with
# pending_valid_q, which resets to 0 and is set together with a new index, so no
# reset value reaches an output. Both designs start from the same state (zero, as
# after any power-up the ports cannot tell apart); PDR proves the outputs equal.
[gold]
read_slang -D SYNTHESIS --top vs_slot_sched rtl/vs_pkg.sv gold/rtl/vs_slot_sched.sv
prep -top vs_slot_sched
async2sync
setundef -zero -init

[gate]
read_slang -D SYNTHESIS --top vs_slot_sched rtl/vs_pkg.sv rtl/vs_slot_sched.sv
prep -top vs_slot_sched
async2sync
setundef -zero -init

[match *]
gold-nomatch pending_*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
xprop off
engine abc pdr
