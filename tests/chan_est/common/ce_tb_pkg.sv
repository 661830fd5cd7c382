// Helpers of the chan_est benches (chan_est specification, "Verification"): case lists,
// the stream source with gaps and the hold rule, the consumer's ready patterns, the
// reference load driver, and the value and table generators on the model's PRNG.

package ce_tb_pkg;
  import cem_dpi_pkg::*;

  localparam int N = 512;
  localparam int STORE_MAX = 23172;

  // Names of a case list, +cases=<dir> naming the folder; an unreadable or empty list is
  // a failure, never an empty run.
  function automatic void read_cases(input string list, output string names[$]);
    string dir;
    string path;
    string line;
    int fd;
    names = {};
    if (!$value$plusargs("cases=%s", dir)) dir = "tests/cases";
    path = {dir, "/", list, ".txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: case list %s not readable", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      string name;
      name = "";
      for (int pos = 0; pos < line.len(); pos++) begin
        if (line[pos] == "#") break;
        if (line[pos] != " " && line[pos] != "\t" && line[pos] != "\n" && line[pos] != "\r")
          name = {name, line.substr(pos, pos)};
      end
      if (name.len() > 0) names.push_back(name);
    end
    $fclose(fd);
    if (names.size() == 0) $fatal(1, "TEST FAILED: case list %s is empty", path);
  endfunction

  // One value of the framer's stream.
  typedef struct {
    int i;
    int q;
    int bin;
    bit last;
    bit kind;
    int index;
    int exponent;
  } stream_val_t;

  // One transfer of the load port.
  typedef struct {
    bit clear;
    int bin;
    int a;
    int b;
  } load_xfer_t;

  // Stream source: values from a queue, offered with random idle clocks between them
  // (gap_pct per clock, or none inside a window when burst is set); a value offered is
  // held until taken.
  class stream_src;
    stream_val_t queue[$];
    stream_val_t cur;
    bit offering = 1'b0;
    int gap_pct = 0;
    bit burst = 1'b0;  // no gaps inside a window
    longint taken = 0;

    function bit idle();
      return queue.size() == 0 && !offering;
    endfunction

    function void flush();
      queue = {};
      offering = 1'b0;
    endfunction

    // The value driven in this clock, with the sink's ready of this clock.
    function void drive(input bit ready, output bit valid, output stream_val_t v);
      if (!offering && queue.size() > 0) begin
        bit gap = gap_pct > 0 && cem_rng_range(0, 99) < gap_pct;
        if (burst && queue[0].bin != 0) gap = 1'b0;
        if (!gap) begin
          cur = queue.pop_front();
          offering = 1'b1;
        end
      end
      valid = offering;
      v = cur;
      if (offering && ready) begin
        offering = 1'b0;
        taken++;
      end
    endfunction
  endclass

  // The consumer's out_ready: always, random with a probability, or random with long
  // stalls.
  class consumer;
    int ready_pct  = 100;
    int stall_pct  = 0;  // chance per clock that a stall starts
    int stall_max  = 0;  // longest stall, clocks
    int stall_left = 0;

    function bit ready();
      if (stall_left > 0) begin
        stall_left--;
        return 1'b0;
      end
      if (stall_pct > 0 && cem_rng_range(0, 9999) < stall_pct) begin
        stall_left = cem_rng_range(1, stall_max);
        return 1'b0;
      end
      return ready_pct >= 100 || cem_rng_range(0, 99) < ready_pct;
    endfunction
  endclass

  // The reference load driver: transfers from a queue, offered with random delays, held
  // until taken.
  class load_drv;
    load_xfer_t queue[$];
    load_xfer_t cur;
    bit offering = 1'b0;
    int gap_pct = 0;
    longint taken = 0;

    function bit idle();
      return queue.size() == 0 && !offering;
    endfunction

    function void flush();
      queue = {};
      offering = 1'b0;
    endfunction

    function void drive(input bit ready, output bit valid, output load_xfer_t x);
      if (!offering && queue.size() > 0) begin
        if (gap_pct == 0 || cem_rng_range(0, 99) >= gap_pct) begin
          cur = queue.pop_front();
          offering = 1'b1;
        end
      end
      valid = offering;
      x = cur;
      if (offering && ready) begin
        offering = 1'b0;
        taken++;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------- scoreboard
  // chan_est's outputs in one clock, as the benches sample them (4-state).
  typedef struct {
    logic        in_ready;
    logic        out_valid;
    logic [15:0] out_i;
    logic [15:0] out_q;
    logic [8:0]  out_bin;
    logic        out_last;
    logic [1:0]  out_kind;
    logic [15:0] out_index;
    logic [5:0]  out_exp;
    logic        out_mask;
    logic        ld_ready;
    logic        ld_busy;
    logic        tbl_complete;
    logic [9:0]  tbl_count;
    logic        q_valid;
    logic [12:0] q_signal;
    logic [12:0] q_noise;
    logic [12:0] q_snr;
    logic [9:0]  q_bins;
    logic [4:0]  flags;
    logic [7:0]  counts[CEM_NCNT];
    logic        busy;
  } ce_outs_t;

  // Every output against the model's outputs of the same clock; the mismatches as text.
  function automatic void check_outputs(input ce_outs_t d, ref string errs[$]);
    int m_valid, m_i, m_q, m_bin, m_last, m_kind, m_index, m_exp, m_mask;
    int m_in_ready, m_ld_ready, m_complete, m_count, m_busy;
    int m_qv, m_sig, m_noise, m_snr, m_bins;
    int m_flags;
    cem_blk_out(m_valid, m_i, m_q, m_bin, m_last, m_kind, m_index, m_exp, m_mask);
    cem_blk_ctl(m_in_ready, m_ld_ready, m_complete, m_count, m_busy);
    cem_blk_q(m_qv, m_sig, m_noise, m_snr, m_bins);
    m_flags = cem_blk_flags();
    if (d.out_valid !== 1'(m_valid))
      errs.push_back($sformatf("out_valid_o %b, model %0d", d.out_valid, m_valid));
    else if (m_valid != 0) begin
      if (d.out_i !== 16'(m_i) || d.out_q !== 16'(m_q) || d.out_bin !== 9'(m_bin) ||
          d.out_last !== 1'(m_last) || d.out_kind !== 2'(m_kind) || d.out_index !== 16'(m_index) ||
          d.out_exp !== 6'(m_exp) || d.out_mask !== 1'(m_mask))
        errs.push_back($sformatf(
                       "out (%0d, %0d) bin %0d last %b kind %0d index %0h exp %0d mask %b; model (%0d, %0d) bin %0d last %0d kind %0d index %0h exp %0d mask %0d",
                       $signed(
                           d.out_i
                       ),
                       $signed(
                           d.out_q
                       ),
                       d.out_bin,
                       d.out_last,
                       d.out_kind,
                       d.out_index,
                       $signed(
                           d.out_exp
                       ),
                       d.out_mask,
                       m_i,
                       m_q,
                       m_bin,
                       m_last,
                       m_kind,
                       m_index,
                       m_exp,
                       m_mask
                       ));
    end
    if (d.in_ready !== 1'(m_in_ready))
      errs.push_back($sformatf("in_ready_o %b, model %0d", d.in_ready, m_in_ready));
    if (d.ld_ready !== 1'(m_ld_ready) || d.ld_busy !== 1'(!m_ld_ready))
      errs.push_back(
          $sformatf("ld_ready_o %b ld_busy_o %b, model ready %0d", d.ld_ready, d.ld_busy, m_ld_ready
          ));
    if (d.tbl_complete !== 1'(m_complete) || d.tbl_count !== 10'(m_count))
      errs.push_back($sformatf(
                     "tbl_complete_o %b tbl_count_o %0d, model %0d %0d",
                     d.tbl_complete,
                     d.tbl_count,
                     m_complete,
                     m_count
                     ));
    if (d.busy !== 1'(m_busy)) errs.push_back($sformatf("busy_o %b, model %0d", d.busy, m_busy));
    if (d.q_valid !== 1'(m_qv) || d.q_signal !== 13'(m_sig) || d.q_noise !== 13'(m_noise) ||
        d.q_snr !== 13'(m_snr) || d.q_bins !== 10'(m_bins))
      errs.push_back($sformatf(
                     "q valid %b signal %0d noise %0d snr %0d bins %0d; model %0d %0d %0d %0d %0d",
                     d.q_valid,
                     $signed(
                         d.q_signal
                     ),
                     $signed(
                         d.q_noise
                     ),
                     $signed(
                         d.q_snr
                     ),
                     d.q_bins,
                     m_qv,
                     m_sig,
                     m_noise,
                     m_snr,
                     m_bins
                     ));
    for (int k = 0; k < CEM_NCNT; k++) begin
      if (d.flags[k] !== m_flags[k] || d.counts[k] !== 8'(cem_blk_count(k)))
        errs.push_back($sformatf(
                       "event %0d: flag %b count %0d, model %0d %0d",
                       k,
                       d.flags[k],
                       d.counts[k],
                       m_flags[k],
                       cem_blk_count(
                           k
                       )
                       ));
    end
  endfunction

  // ---------------------------------------------------------------- generators
  // A reference table: kind 0 QPSK of one magnitude on +-1 .. +-200 (the model's element
  // C subcarriers), zeros elsewhere; 1 random components over the whole 16-bit range with
  // a few zeros; 2 magnitudes spread over every octave; 3 extremes (powers of two, the
  // largest and smallest magnitudes, every sign combination).
  function automatic void gen_table(input int kind, output int ta[N], output int tb[N]);
    int mag = 1 << cem_rng_range(6, 14);
    for (int k = 0; k < N; k++) begin
      int sub = k < N / 2 ? k : k - N;
      ta[k] = 0;
      tb[k] = 0;
      case (kind)
        0: begin
          if (sub != 0 && sub >= -200 && sub <= 200) begin
            ta[k] = cem_rng_range(0, 1) ? mag : -mag;
            tb[k] = cem_rng_range(0, 1) ? mag : -mag;
          end
        end
        1: begin
          if (cem_rng_range(0, 19) != 0) begin
            ta[k] = cem_rng_range(-32768, 32767);
            tb[k] = cem_rng_range(-32768, 32767);
          end
        end
        2: begin
          int e = cem_rng_range(0, 15);
          ta[k] = cem_rng_range(-(1 << e), (1 << e) - 1);
          tb[k] = cem_rng_range(-(1 << e), (1 << e) - 1);
        end
        default: begin
          int e = cem_rng_range(0, 15);
          int p2 = e == 15 ? 32767 : 1 << e;
          case (cem_rng_range(
              0, 7
          ))
            0: begin
              ta[k] = p2;
              tb[k] = 0;
            end
            1: begin
              ta[k] = 0;
              tb[k] = -p2;
            end
            2: begin
              ta[k] = -32768;
              tb[k] = -32768;
            end
            3: begin
              ta[k] = cem_rng_range(0, 1) ? 1 : -1;
              tb[k] = cem_rng_range(0, 1) ? 1 : -1;
            end
            4: begin
              ta[k] = cem_rng_range(0, 1) ? 32767 : -32768;
              tb[k] = cem_rng_range(0, 1) ? 32767 : -32768;
            end
            5: begin
              ta[k] = cem_rng_range(0, 1) ? p2 : -p2;
              tb[k] = cem_rng_range(0, 1) ? p2 : -p2;
            end
            6: begin
              ta[k] = 0;
              tb[k] = 0;
            end
            default: begin
              ta[k] = cem_rng_range(0, 1) ? 1 : -1;
              tb[k] = 0;
            end
          endcase
        end
      endcase
    end
  endfunction

  function automatic int clip_store(input int v);
    if (v > STORE_MAX) return STORE_MAX;
    if (v < -STORE_MAX) return -STORE_MAX;
    return v;
  endfunction

  // Window values: kind 0 uniform within +-lim (lim drawn per window); 1 full-scale
  // corners +-23172; 2 zero; 3 a channel times the table's reference plus noise, scaled
  // to a random level (meaningful estimates and quality sums); base (kind 3) is the
  // noise-free part, shared by the two copies of a frame.
  function automatic void gen_values(input int kind, input real base_re[N], input real base_im[N],
                                     input real noise, output int vi[N], output int vq[N]);
    int lim = cem_rng_range(0, 3) == 0 ? STORE_MAX : (1 << cem_rng_range(0, 14));
    for (int k = 0; k < N; k++) begin
      case (kind)
        0: begin
          vi[k] = cem_rng_range(-lim, lim);
          vq[k] = cem_rng_range(-lim, lim);
        end
        1: begin
          vi[k] = cem_rng_range(0, 1) ? STORE_MAX : -STORE_MAX;
          vq[k] = cem_rng_range(0, 1) ? STORE_MAX : -STORE_MAX;
        end
        2: begin
          vi[k] = 0;
          vq[k] = 0;
        end
        default: begin
          vi[k] = clip_store(int'($floor(base_re[k] + noise * cem_rng_gauss() + 0.5)));
          vq[k] = clip_store(int'($floor(base_im[k] + noise * cem_rng_gauss() + 0.5)));
        end
      endcase
    end
  endfunction

  // The noise-free bins of a frame: a random channel of a few taps times the reference,
  // scaled so that the largest component is near peak.
  function automatic void gen_base(input int ta[N], input int tb[N], input real peak,
                                   output real base_re[N], output real base_im[N]);
    real h_re[8];
    real h_im[8];
    real big = 1e-9;
    for (int d = 0; d < 8; d++) begin
      real amp = d == 0 ? 1.0 : (cem_rng_range(0, 2) == 0 ? 0.4 * cem_rng_uniform() : 0.0);
      real ph = 6.283185307179586 * cem_rng_uniform();
      h_re[d] = amp * $cos(ph);
      h_im[d] = amp * $sin(ph);
    end
    for (int k = 0; k < N; k++) begin
      real hr = 0.0;
      real hi = 0.0;
      for (int d = 0; d < 8; d++) begin
        real w = -6.283185307179586 * real'((k * d) % N) / real'(N);
        hr += h_re[d] * $cos(w) - h_im[d] * $sin(w);
        hi += h_re[d] * $sin(w) + h_im[d] * $cos(w);
      end
      base_re[k] = hr * real'(ta[k]) - hi * real'(tb[k]);
      base_im[k] = hr * real'(tb[k]) + hi * real'(ta[k]);
      if (base_re[k] > big) big = base_re[k];
      if (-base_re[k] > big) big = -base_re[k];
      if (base_im[k] > big) big = base_im[k];
      if (-base_im[k] > big) big = -base_im[k];
    end
    for (int k = 0; k < N; k++) begin
      base_re[k] = base_re[k] * peak / big;
      base_im[k] = base_im[k] * peak / big;
    end
  endfunction

endpackage
