// fft_framer simulation file list: the synthesis list plus the project's own
// behavioral models of the ring macro and the window buffer banks.
-f rtl/fft_framer/fft_framer.f
rtl/sim/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
rtl/sim/RM_IHPSG13_1P_256x32_c2_bm_bist.sv
