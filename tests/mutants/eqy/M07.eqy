# M07: the configuration flop's value on the arm pulse. After the arm pulse the first
# sample always restarts coarse (first_since_arm), so cfg_fine_q is rewritten before
# it is read; PDR proves the outputs equal.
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
gold-nomatch cfg_fine_q
gold-nomatch since_arm_q
gold-nomatch first_since_arm
gold-nomatch restart_now
gold-nomatch frame_fine

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
xprop off
engine abc pdr
