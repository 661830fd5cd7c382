# M22: the reset value of the samples-since-t0 counter. Until the first sample after
# reset, since_arm_q is 0, so every frame restarts (frame_since_t0 = 0) and the
# counter is rewritten before it is read; PDR proves the outputs equal.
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
gold-nomatch since_t0_q
gold-nomatch since_arm_q
gold-nomatch first_since_arm
gold-nomatch restart_now
gold-nomatch frame_since_t0

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
xprop off
engine abc pdr
