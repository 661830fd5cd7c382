// Elaboration of fft_framer at a given cp_len and cp_backoff (parameters CP_LEN and
// CP_BACKOFF), every input tied: the legal range of the configuration is checked at
// elaboration (fft_framer specification, "Configuration").

module tb_ff_cfg_limit;
  import ff_pkg::*;

  parameter int CP_LEN = 487;
  parameter int CP_BACKOFF = 8;

  localparam ff_cfg_t CFG = '{
      clks_per_sample: 16,
      cp_len: CP_LEN,
      fft_len: 512,
      ring_depth: 2048,
      drop_margin: 16,
      cp_backoff: CP_BACKOFF
  };

  logic clk;
  logic rst_n;

  fft_framer #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .smp_valid_i  (1'b0),
      .smp_i_i      ('0),
      .smp_q_i      ('0),
      .sym_start_i  (1'b0),
      .cfo_i        ('0),
      .cfo_valid_i  (1'b0),
      .enable_i     (1'b0),
      .ref_windows_i(2'd2),
      .sym_count_i  ('0),
      .inverse_i    (1'b0),
      .clr_i        (1'b0),
      .out_valid_o  (),
      .out_ready_i  (1'b1),
      .out_i_o      (),
      .out_q_o      (),
      .out_bin_o    (),
      .out_last_o   (),
      .out_kind_o   (),
      .out_index_o  (),
      .out_exp_o    (),
      .out_inverse_o(),
      .overrun_o    (),
      .restart_o    (),
      .drop_o       (),
      .nocfo_o      (),
      .abandon_o    (),
      .overrun_cnt_o(),
      .restart_cnt_o(),
      .drop_cnt_o   (),
      .abandon_cnt_o(),
      .busy_o       ()
  );

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

endmodule
