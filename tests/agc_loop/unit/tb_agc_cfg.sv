// Unit bench of the configuration check agc_cfg_legal (agc_loop specification,
// "Configuration"): every field at and beyond the ends of its legal range, the
// constraints between fields, and the proportional step's constraint over every
// dead_band, acq_gain and db_per_code, against a reference written from the table.

module tb_agc_cfg
  import agc_pkg::*;
;

  localparam int unsigned MAX_ERRORS = 20;

  int unsigned errors = 0;
  int unsigned checks = 0;

  // The specification's acq_recip = round(2^10 * acq_gain / (16 * db_per_code)), in
  // double precision (no tie occurs at a legal pair).
  function automatic int ref_recip(input int unsigned acq_gain, input int unsigned db_per_code);
    return int'($floor(1024.0 * real'(acq_gain) / (16.0 * real'(db_per_code)) + 0.5));
  endfunction

  // The legal ranges and constraints of the table, field by field.
  function automatic bit ref_legal(input agc_cfg_t cfg);
    int recip;
    recip = ref_recip(cfg.acq_gain, cfg.db_per_code);
    if (cfg.clks_per_sample < 8 || cfg.clks_per_sample > 255) return 1'b0;
    if (cfg.win_log2 < 6 || cfg.win_log2 > 12) return 1'b0;
    if (cfg.blank_len > 4095) return 1'b0;
    if (cfg.gain_min > 63 || cfg.gain_max > 63) return 1'b0;
    if (cfg.gain_min > cfg.gain_init || cfg.gain_init > cfg.gain_max) return 1'b0;
    if (cfg.dead_band > 255 || cfg.hyst > 255) return 1'b0;
    if (cfg.attack_step < 1 || cfg.attack_step > 15) return 1'b0;
    if (cfg.decay_step < 1 || cfg.decay_step > 15) return 1'b0;
    if (cfg.decay_step > cfg.attack_step) return 1'b0;
    if (cfg.clip_step < 1 || cfg.clip_step > 15) return 1'b0;
    if (cfg.clip_max > 4095) return 1'b0;
    if (cfg.db_per_code < 4 || cfg.db_per_code > 64) return 1'b0;
    if (cfg.acq_thresh > 255) return 1'b0;
    if (cfg.acq_gain < 1 || cfg.acq_gain > 16) return 1'b0;
    if (cfg.acq_max_step < 1 || cfg.acq_max_step > 63) return 1'b0;
    if (cfg.hold_max > 65535) return 1'b0;
    if (cfg.rssi_offset < -1024 || cfg.rssi_offset > 1023) return 1'b0;
    if (recip < 1 || (int'(cfg.dead_band) + 1) * recip <= 512) return 1'b0;
    return 1'b1;
  endfunction

  task automatic check(input string what, input agc_cfg_t cfg);
    bit expected;
    bit got;
    expected = ref_legal(cfg);
    got = agc_cfg_legal(cfg);
    checks++;
    if (got != expected) begin
      errors++;
      if (errors <= MAX_ERRORS) begin
        $display("MISMATCH %s: agc_cfg_legal %0d, specification %0d", what, got, expected);
      end
    end
  endtask

  // One field set to a value, the others at the defaults; the bounds of unsigned
  // fields that can go below their minimum are tried one below it.
  task automatic field(input string name, input int value);
    agc_cfg_t cfg;
    cfg = AGC_CFG_DEFAULT;
    case (name)
      "clks_per_sample": cfg.clks_per_sample = value;
      "win_log2": cfg.win_log2 = value;
      "blank_len": cfg.blank_len = value;
      "gain_min": begin
        cfg.gain_min  = value;
        cfg.gain_init = (value > 32) ? value : 32;
      end
      "gain_max": begin
        cfg.gain_max  = value;
        cfg.gain_init = (value < 32) ? value : 32;
        cfg.gain_min  = 0;
      end
      "gain_init": cfg.gain_init = value;
      "dead_band": cfg.dead_band = value;
      "hyst": cfg.hyst = value;
      "attack_step": cfg.attack_step = value;
      "decay_step": cfg.decay_step = value;
      "clip_step": cfg.clip_step = value;
      "clip_max": cfg.clip_max = value;
      "db_per_code": cfg.db_per_code = value;
      "acq_thresh": cfg.acq_thresh = value;
      "acq_gain": cfg.acq_gain = value;
      "acq_max_step": cfg.acq_max_step = value;
      "hold_max": cfg.hold_max = value;
      "rssi_offset": cfg.rssi_offset = value;
      default: $fatal(1, "tb_agc_cfg: no field %s", name);
    endcase
    check($sformatf("%s = %0d", name, value), cfg);
  endtask

  task automatic range(input string name, input int low, input int high);
    if (low > 0 || name == "rssi_offset") field(name, low - 1);
    field(name, low);
    field(name, low + 1);
    field(name, high - 1);
    field(name, high);
    field(name, high + 1);
  endtask

  initial begin
    agc_cfg_t cfg;
    int unsigned legal_pairs = 0;
    if (agc_cfg_legal(AGC_CFG_DEFAULT) != 1'b1) begin
      $display("MISMATCH: the default configuration is not legal");
      errors++;
    end
    range("clks_per_sample", 8, 255);
    range("win_log2", 6, 12);
    range("blank_len", 0, 4095);
    range("gain_min", 0, 63);
    range("gain_max", 0, 63);
    range("dead_band", 0, 255);
    range("hyst", 0, 255);
    range("attack_step", 2, 15);
    range("decay_step", 1, 2);
    range("clip_step", 1, 15);
    range("clip_max", 0, 4095);
    range("db_per_code", 4, 64);
    range("acq_thresh", 0, 255);
    range("acq_gain", 1, 16);
    range("acq_max_step", 1, 63);
    range("hold_max", 0, 65535);
    range("rssi_offset", -1024, 1023);
    // Constraints between fields: gain_init between the limits, decay no faster
    // than attack.
    for (int init = 0; init <= 63; init++) begin
      cfg = AGC_CFG_DEFAULT;
      cfg.gain_min = 8;
      cfg.gain_max = 56;
      cfg.gain_init = init;
      check($sformatf("gain_init = %0d in 8 .. 56", init), cfg);
    end
    for (int attack = 1; attack <= 15; attack++) begin
      for (int decay = 1; decay <= 15; decay++) begin
        cfg = AGC_CFG_DEFAULT;
        cfg.attack_step = attack;
        cfg.decay_step = decay;
        check($sformatf("attack %0d, decay %0d", attack, decay), cfg);
      end
    end
    // Every proportional step moves a code: the constraint over every dead_band,
    // acq_gain and db_per_code of the legal ranges.
    for (int band = 0; band <= 255; band++) begin
      for (int gain = 1; gain <= 16; gain++) begin
        for (int dbpc = 4; dbpc <= 64; dbpc++) begin
          cfg = AGC_CFG_DEFAULT;
          cfg.dead_band = band;
          cfg.acq_gain = gain;
          cfg.db_per_code = dbpc;
          if (ref_legal(cfg)) legal_pairs++;
          check($sformatf("dead_band %0d, acq_gain %0d, db_per_code %0d", band, gain, dbpc), cfg);
        end
      end
    end
    $display(
        "tb_agc_cfg: %0d checks, %0d mismatches; %0d of %0d (dead_band, acq_gain, db_per_code) legal",
        checks, errors, legal_pairs, 256 * 16 * 61);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
