# M06: the reset value of the meter's window-end flag. An event leaves the meter only
# from stage 4 of a counted sample, and counting the sample loads the flag, so the
# reset value never reaches an event that the converter loads (meter_obs.sv: the
# event's fields with its valid only). The flag is kept in one partition with the
# meter's stages, so that their relation is proved, not cut.
[gold]
read_slang -D SYNTHESIS --top meter_obs rtl/agc_loop/agc_pkg.sv gold/rtl/agc_loop/agc_meter.sv tests/agc_loop/mutants/eqy/meter_obs.sv
prep -top meter_obs
flatten
async2sync
setundef -zero -init

[gate]
read_slang -D SYNTHESIS --top meter_obs rtl/agc_loop/agc_pkg.sv rtl/agc_loop/agc_meter.sv tests/agc_loop/mutants/eqy/meter_obs.sv
prep -top meter_obs
flatten
async2sync
setundef -zero -init

[match *]
gold-nomatch u_meter.win_end_q
gold-nomatch u_meter.stage_q
gold-nomatch u_meter.meas_o
gold-nomatch meas

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
xprop off
engine abc pdr
