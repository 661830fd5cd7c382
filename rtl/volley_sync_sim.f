// volley-sync simulation file list: the synthesis list plus the project's own
// behavioral model of the SRAM macro.
-f rtl/volley_sync.f
rtl/sim/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
