# M06: the reset value of the buffers' block exponents. A buffer's exponent is written
# in the last clock of its transform, before its first bin is on fout_o; until then
# it shows only on fout_o's exponent without valid, which the output stage never
# takes (ctrl_obs.sv). PDR proves the outputs equal, over the whole unit as one
# partition (the exponent is read only after the phases that lead to it).
[gold]
read_slang -D SYNTHESIS --top ctrl_obs rtl/fft_framer/ff_pkg.sv gold/rtl/fft_framer/ff_fft_ctrl.sv tests/fft_framer/mutants/eqy/ctrl_obs.sv
prep -top ctrl_obs
async2sync
setundef -zero -init

[gate]
read_slang -D SYNTHESIS --top ctrl_obs rtl/fft_framer/ff_pkg.sv rtl/fft_framer/ff_fft_ctrl.sv tests/fft_framer/mutants/eqy/ctrl_obs.sv
prep -top ctrl_obs
async2sync
setundef -zero -init

[match *]
gold-nomatch u_ctrl.*
gold-nomatch fout

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
xprop off
engine abc pdr
