// chan_est synthesis file list, in dependency order; paths from the repository root.
rtl/chan_est/ce_pkg.sv
rtl/chan_est/ce_mul.sv
rtl/chan_est/ce_in.sv
rtl/chan_est/ce_ram.sv
rtl/chan_est/ce_div.sv
rtl/chan_est/ce_load.sv
rtl/chan_est/ce_seq.sv
rtl/chan_est/ce_ofs.sv
rtl/chan_est/ce_log.sv
rtl/chan_est/ce_qual.sv
rtl/chan_est/ce_est.sv
rtl/chan_est/ce_out.sv
rtl/chan_est/chan_est.sv
