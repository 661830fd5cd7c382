// chan_est simulation file list: the synthesis list plus the project's own
// behavioral model of the table and copy buffer macro.
-f rtl/chan_est/chan_est.f
rtl/sim/RM_IHPSG13_1P_512x64_c2_bm_bist.sv
