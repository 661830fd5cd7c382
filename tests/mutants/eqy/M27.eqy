# M27: the reset value of the sample register's I. smp_o.valid resets to 0 and rises
# only in the clock after an accepted strobe has loaded the register, so the reset
# value never reaches a payload that counts (front_obs.sv: payload with valid only).
[gold]
read_slang -D SYNTHESIS --top front_obs rtl/vs_pkg.sv gold/rtl/vs_front.sv tests/mutants/eqy/front_obs.sv
prep -top front_obs
flatten
async2sync
setundef -zero -init

[gate]
read_slang -D SYNTHESIS --top front_obs rtl/vs_pkg.sv rtl/vs_front.sv tests/mutants/eqy/front_obs.sv
prep -top front_obs
flatten
async2sync
setundef -zero -init

[match *]
gold-nomatch u_front.*
gold-nomatch smp

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
xprop off
engine abc pdr
