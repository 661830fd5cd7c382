// fft_framer synthesis file list, in dependency order; paths from the repository root.
rtl/fft_framer/ff_pkg.sv
rtl/fft_framer/ff_front.sv
rtl/fft_framer/ff_ring_ram.sv
rtl/fft_framer/ff_loader.sv
rtl/fft_framer/ff_framer.sv
rtl/fft_framer/ff_derot.sv
rtl/fft_framer/ff_fft_buf_ram.sv
rtl/fft_framer/ff_fft_twiddle.sv
rtl/fft_framer/ff_fft_bfly.sv
rtl/fft_framer/ff_fft_ctrl.sv
rtl/fft_framer/ff_fft.sv
rtl/fft_framer/ff_out.sv
rtl/fft_framer/fft_framer.sv
