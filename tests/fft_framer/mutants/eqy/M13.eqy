# M13: the reset value of the transform's result class. A transform starts with the
# class cleared (its first clock), and the class is read only while a transform runs,
# so the reset value is never read; PDR proves the outputs equal (the transform's
# counters in one partition with the class, so that its start is seen).
[gold]
read_slang -D SYNTHESIS --top ff_fft_ctrl rtl/fft_framer/ff_pkg.sv gold/rtl/fft_framer/ff_fft_ctrl.sv
prep -top ff_fft_ctrl
async2sync
setundef -zero -init

[gate]
read_slang -D SYNTHESIS --top ff_fft_ctrl rtl/fft_framer/ff_pkg.sv rtl/fft_framer/ff_fft_ctrl.sv
prep -top ff_fft_ctrl
async2sync
setundef -zero -init

[match *]
gold-nomatch xf_cls_q
gold-nomatch stage_cls
gold-nomatch xf_active_q
gold-nomatch xf_stage_q
gold-nomatch xf_tick_q
gold-nomatch xf_shift_q
gold-nomatch xf_exp_q
gold-nomatch xf_start
gold-nomatch xf_run
gold-nomatch xf_stage
gold-nomatch xf_tick
gold-nomatch xf_stage_end
gold-nomatch xf_last
gold-nomatch xf_wr

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
xprop off
engine abc pdr
