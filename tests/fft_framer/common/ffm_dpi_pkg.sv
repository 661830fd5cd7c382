// DPI-C imports of the fft_framer reference model (fft_framer specification,
// "Verification" and "Bit-true arithmetic"); the C side is tests/fft_framer/model/ffm.h.
//
// Arithmetic: ffm_coef(k) gives C_k, S_k; ffm_phase(cfo, d) the phase
//   (-cfo d) mod 2^25 of the sample at distance d from the boundary B;
//   ffm_phase_next the per-sample step; ffm_rotate the rotator (y = 16 bits).
// Transform slots 0 .. FFM_SLOTS-1: ffm_fft_put(slot, n, yi, yq) for n = 0 .. 511
//   (loaded values, before the inverse swap), E = ffm_fft_run(slot, inverse),
//   ffm_fft_get(slot, k, oi, oq) bin k in natural order (after the output swap),
//   ffm_fft_shift(slot, s) = sh_s, ffm_fft_sqnr(slot) in dB against the double DFT.
// Generator: ffm_rng_seed(ffm_seed("name")) seeds the model's xoshiro256**; the
//   ffm_gen_* calls fill a buffer read by ffm_gen_i(n) / ffm_gen_q(n): 12-bit
//   samples (ffm_gen_ofdm12, ffm_gen_frame) or 16-bit loaded values (tone,
//   impulse, constants, random). A frame's boundary B is ffm_gen_boundary().
// Framing: ffm_win_start(s0, kind, index, cp_len, cp_backoff) (every window b =
//   min(cp_backoff, cp_len) samples early, ffm_backoff) and the D rules
//   (ffm_win_ready, ffm_win_present, ffm_win_too_old); ffm_front_step(strobe)
//   once per clock for the pacing (1 accepted, -1 early, 0 no strobe).
// Block model: ffm_blk_config(clks_per_sample, cp_len, cp_backoff); ffm_blk_sample(i, q) for
//   every accepted sample; ffm_blk_pulse(enable, cfo, cfo_valid, ref_windows,
//   sym_count, inverse) at a pulse (s0 = the last accepted sample; returns 0
//   ignored, 1 started, 2 replaced an unfinished list). Each window is computed
//   as soon as its last sample is in, numbered w = 0, 1, ... over all pulses:
//   ffm_blk_win(w, ...) its meta, exponent, list number and too_old (too old or
//   not present when it became ready: the block must drop it), ffm_blk_bin(w, k)
//   its expected bins, ffm_blk_loaded(w, n) its derotated values. ffm_blk_stop()
//   ends the list (enable_i fell); the last 1,024 windows are kept. ffm_blk_skip(count)
//   moves the pending payload window count windows on, a jump in time that changes
//   nothing but the payload number (0 if count x (512 + cp_len) samples is not a
//   multiple of 2^16 or the phase would move).
// Clock by clock: ffm_ctl_config(clks_per_sample, cp_len, cp_backoff), then each clock
//   read ffm_ctl_out (out_valid_o and the window and bin of the value), ffm_ctl_flag and
//   ffm_ctl_count, then ffm_ctl_step with that clock's inputs. Its windows are named by
//   list (one per enabled pulse since reset), kind and index, as the block model's.

package ffm_dpi_pkg;

  localparam int FFM_N = 512;
  localparam int FFM_SLOTS = 16;
  localparam int FFM_KIND_REF = 0;
  localparam int FFM_KIND_PAY = 1;
  localparam int FFM_STORE_MAX = 23172;
  localparam int FFM_NORM_LIM = 8192;
  localparam int FFM_CP_BACKOFF = 8;  // default back-off into the cyclic prefix, samples

  // random numbers and seeds
  import "DPI-C" function int unsigned ffm_seed(input string name);
  import "DPI-C" function void ffm_rng_seed(input int unsigned seed);
  import "DPI-C" function int unsigned ffm_rng_u32();
  import "DPI-C" function int ffm_rng_range(
    input int lo,
    input int hi
  );
  import "DPI-C" function real ffm_rng_uniform();
  import "DPI-C" function real ffm_rng_gauss();

  // bit-true arithmetic
  import "DPI-C" function int ffm_qs(input int m);
  import "DPI-C" function void ffm_coef(
    input  int k,
    output int c,
    output int s
  );
  import "DPI-C" function int ffm_phase(
    input int cfo,
    input longint d
  );
  import "DPI-C" function int ffm_phase_next(
    input int phi,
    input int cfo
  );
  import "DPI-C" function int ffm_rot_index(input int phi);
  import "DPI-C" function void ffm_rotate(
    input  int i,
    input  int q,
    input  int phi,
    output int yi,
    output int yq
  );
  import "DPI-C" function real ffm_rot_err(
    input int i,
    input int q,
    input int phi
  );
  import "DPI-C" function int ffm_cls(input int v);
  import "DPI-C" function int ffm_bitrev(input int x);

  // transform slots
  import "DPI-C" function void ffm_fft_put(
    input int slot,
    input int n,
    input int yi,
    input int yq
  );
  import "DPI-C" function void ffm_fft_in(
    input  int slot,
    input  int n,
    output int yi,
    output int yq
  );
  import "DPI-C" function int ffm_fft_run(
    input int slot,
    input int inverse
  );
  import "DPI-C" function void ffm_fft_get(
    input  int slot,
    input  int k,
    output int oi,
    output int oq
  );
  import "DPI-C" function int ffm_fft_exp(input int slot);
  import "DPI-C" function int ffm_fft_shift(
    input int slot,
    input int s
  );
  import "DPI-C" function int ffm_fft_max_norm(input int slot);
  import "DPI-C" function int ffm_fft_max_store(input int slot);
  import "DPI-C" function real ffm_fft_sqnr(input int slot);
  import "DPI-C" function void ffm_fft_ref(
    input  int  slot,
    input  int  k,
    output real re,
    output real im
  );
  import "DPI-C" function int ffm_fft_copy(
    input int dst,
    input int src
  );

  // generator
  import "DPI-C" function int ffm_gen_len();
  import "DPI-C" function int ffm_gen_i(input int n);
  import "DPI-C" function int ffm_gen_q(input int n);
  import "DPI-C" function int ffm_gen_ofdm12(input real backoff_db);
  import "DPI-C" function void ffm_gen_tone16(
    input int  bin,
    input real amp,
    input real phase0
  );
  import "DPI-C" function void ffm_gen_impulse16(
    input int pos,
    input int vi,
    input int vq
  );
  import "DPI-C" function void ffm_gen_const16(
    input int vi,
    input int vq
  );
  import "DPI-C" function void ffm_gen_alt16(
    input int vi,
    input int vq
  );
  import "DPI-C" function void ffm_gen_random16(input int lim);
  import "DPI-C" function int ffm_gen_frame(
    input int unsigned seed,
    input real snr_db,
    input real cfo_spacings,
    input real backoff_db,
    input int lead_in,
    input int n_payload,
    input int n_taps,
    input int cp_len
  );
  import "DPI-C" function int ffm_gen_boundary();
  import "DPI-C" function real ffm_gen_cfo();
  import "DPI-C" function int ffm_gen_qpsk(
    input int sym,
    input int bin
  );
  import "DPI-C" function void ffm_gen_chan(
    input  int  bin,
    output real re,
    output real im
  );

  // framing
  import "DPI-C" function int ffm_backoff(
    input int cp_len,
    input int cp_backoff
  );
  import "DPI-C" function longint ffm_win_offset(
    input int kind,
    input longint index,
    input int cp_len,
    input int cp_backoff
  );
  import "DPI-C" function int ffm_win_start(
    input int s0,
    input int kind,
    input longint index,
    input int cp_len,
    input int cp_backoff
  );
  import "DPI-C" function int ffm_win_d(
    input int wr_idx,
    input int ws
  );
  import "DPI-C" function int ffm_win_ready(
    input int wr_idx,
    input int ws
  );
  import "DPI-C" function int ffm_win_present(
    input int wr_idx,
    input int fill,
    input int ws
  );
  import "DPI-C" function int ffm_win_too_old(
    input int wr_idx,
    input int fill,
    input int ws
  );
  import "DPI-C" function void ffm_front_reset(input int clks_per_sample);
  import "DPI-C" function int ffm_front_step(input int strobe);

  // block model
  import "DPI-C" function void ffm_blk_config(
    input int clks_per_sample,
    input int cp_len,
    input int cp_backoff
  );
  import "DPI-C" function void ffm_blk_reset();
  import "DPI-C" function void ffm_blk_sample(
    input int i,
    input int q
  );
  import "DPI-C" function int ffm_blk_wr_idx();
  import "DPI-C" function int ffm_blk_fill();
  import "DPI-C" function int ffm_blk_pulse(
    input int enable,
    input int cfo,
    input int cfo_valid,
    input int ref_windows,
    input int sym_count,
    input int inverse
  );
  import "DPI-C" function void ffm_blk_stop();
  import "DPI-C" function int ffm_blk_skip(input longint count);
  import "DPI-C" function int ffm_blk_active();
  import "DPI-C" function int ffm_blk_windows();
  import "DPI-C" function int ffm_blk_win(
    input  int w,
    output int kind,
    output int index,
    output int inverse,
    output int start,
    output int phase,
    output int exp,
    output int list,
    output int too_old
  );
  import "DPI-C" function int ffm_blk_find(
    input int list,
    input int kind,
    input int index
  );
  import "DPI-C" function void ffm_blk_bin(
    input  int w,
    input  int k,
    output int oi,
    output int oq
  );
  import "DPI-C" function void ffm_blk_loaded(
    input  int w,
    input  int n,
    output int yi,
    output int yq
  );
  import "DPI-C" function real ffm_blk_sqnr(input int w);

  // clock by clock: the control of the whole block (window list with the abandon rule,
  // loader reads, buffer phases, unload, output skid buffer, flags and counts)
  localparam int FFM_PH_EMPTY = 0;
  localparam int FFM_PH_LOAD = 1;
  localparam int FFM_PH_FULL = 2;
  localparam int FFM_PH_XFORM = 3;
  localparam int FFM_PH_DONE = 4;
  localparam int FFM_PH_UNLOAD = 5;
  localparam int FFM_ST_IDLE = 0;
  localparam int FFM_ST_WAIT = 1;
  localparam int FFM_ST_LOAD = 2;
  localparam int FFM_ST_SETTLE = 3;
  localparam int FFM_FL_OVERRUN = 0;
  localparam int FFM_FL_RESTART = 1;
  localparam int FFM_FL_DROP = 2;
  localparam int FFM_FL_ABANDON = 3;
  localparam int FFM_FL_NOCFO = 4;
  import "DPI-C" function void ffm_ctl_config(
    input int clks_per_sample,
    input int cp_len,
    input int cp_backoff
  );
  import "DPI-C" function void ffm_ctl_reset();
  import "DPI-C" function void ffm_ctl_step(
    input int strobe,
    input int pulse,
    input int enable,
    input int cfo,
    input int cfo_valid,
    input int ref_windows,
    input int sym_count,
    input int inverse,
    input int out_ready,
    input int clr
  );
  import "DPI-C" function int ffm_ctl_out(
    output int list,
    output int kind,
    output int index,
    output int inverse,
    output int bin
  );
  import "DPI-C" function int ffm_ctl_flag(input int which);
  import "DPI-C" function int ffm_ctl_count(input int which);
  import "DPI-C" function int ffm_ctl_state();
  import "DPI-C" function int ffm_ctl_phase(input int buffer);
  import "DPI-C" function int ffm_ctl_pointer(input int which);
  import "DPI-C" function int ffm_ctl_win_o(
    output int list,
    output int kind,
    output int index,
    output int start,
    output int phase
  );
  import "DPI-C" function int ffm_ctl_ld(
    output int list,
    output int kind,
    output int index,
    output int n
  );
  import "DPI-C" function int ffm_ctl_abandon_clock();
  import "DPI-C" function int ffm_ctl_taken(input int buffer);
  import "DPI-C" function int ffm_ctl_xform_last(input int buffer);
  import "DPI-C" function int ffm_ctl_handover();
  import "DPI-C" function int ffm_ctl_unloading(
    output int list,
    output int kind,
    output int index
  );
  import "DPI-C" function int ffm_ctl_skip(input longint count);
  import "DPI-C" function int ffm_ctl_list();
  import "DPI-C" function void ffm_ctl_external_engine(input int on);
  import "DPI-C" function void ffm_ctl_ld_ready(input int ready);
  import "DPI-C" function int ffm_ctl_event(input int which);
  import "DPI-C" function int ffm_ctl_ring_read(
    output int start,
    output int m_first,
    output int samples
  );
  import "DPI-C" function int ffm_ctl_rot(
    output int start,
    output int phase,
    output int cfo,
    output int kind,
    output int index,
    output int inverse,
    output int n
  );
  import "DPI-C" function int ffm_ctl_ld_full(
    output int start,
    output int phase,
    output int cfo,
    output int kind,
    output int index,
    output int inverse,
    output int n
  );
  import "DPI-C" function int ffm_ctl_win_cfo(
    output int cfo,
    output int inverse
  );
  import "DPI-C" function int ffm_ctl_pending(
    output int kind,
    output int index,
    output int start,
    output int d
  );
  import "DPI-C" function int ffm_ctl_loader_busy();
  import "DPI-C" function int ffm_ctl_active();
  import "DPI-C" function int ffm_ctl_errors();
  import "DPI-C" function longint ffm_ctl_figure(input int which);
  // cover points of the abandon rule (ffm.h): counts of abandon clocks
  localparam int FFM_COV_LOADER = 0;
  localparam int FFM_COV_LOAD = 1;
  localparam int FFM_COV_FULL = 2;
  localparam int FFM_COV_XFORM = 3;
  localparam int FFM_COV_DONE = 4;
  localparam int FFM_COV_UNLOAD = 5;
  localparam int FFM_COV_TWO = 6;
  localparam int FFM_COV_BOTH_BUSY = 7;
  localparam int FFM_COV_LAST_BIN = 8;
  localparam int FFM_COV_STALLED = 9;
  localparam int FFM_COV_FIRST_READ = 10;
  localparam int FFM_COV_IDLE = 11;
  localparam int FFM_COV_RESTART_NONE = 12;
  localparam int FFM_COV_ABANDON_ONLY = 13;
  localparam int FFM_COV_BACK_TO_BACK = 14;
  localparam int FFM_COV_N = 15;
  import "DPI-C" function longint ffm_ctl_cover(input int which);

  // the engine alone, clock by clock (ffm.h)
  import "DPI-C" function void ffm_eng_reset();
  import "DPI-C" function int ffm_eng_step(
    input int ld_valid,
    input int ld_n,
    input int kind,
    input int index,
    input int inverse,
    input int abandon,
    input int fout_ready
  );
  import "DPI-C" function int ffm_eng_bufs(input int abandon);
  import "DPI-C" function int ffm_eng_fout(
    output int load,
    output int kind,
    output int index,
    output int inverse,
    output int bin
  );
  import "DPI-C" function int ffm_eng_ld_ready();
  import "DPI-C" function int ffm_eng_phase(input int buffer);
  import "DPI-C" function int ffm_eng_load_of(input int buffer);
  import "DPI-C" function int ffm_eng_errors();

endpackage
