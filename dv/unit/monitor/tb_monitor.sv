module tb_monitor;

  import mkb_pkg::*;

  localparam int SYM_MAX = (1 << (SYM_W - 1)) - 1;
  localparam int SYM_MIN = -(1 << (SYM_W - 1));
  localparam int IDLE_GAP = 400;

  logic clk;
  logic rst_n;
  logic srst;
  initial clk = 1'b0;
  always #5 clk = !clk;

  monitor_cfg_t cfg;
  modulation_e modulation;
  meta_t meta;
  sym_beat_t z;
  decision_beat_t decision;
  monitor_status_t status;

  mkb_monitor u_monitor (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .srst_i         (srst),
      .cfg_i          (cfg),
      .modulation_i   (modulation),
      .cpr_meta_i     (meta),
      .cpr_z_i        (z),
      .cpr_decision_i (decision),
      .cpr_phasor_i   ('0),
      .slip_meta_i    ('0),
      .slip_z_i       ('0),
      .slip_decision_i('0),
      .slip_status_i  ('0),
      .status_o       (status)
  );

  int errors = 0;
  int checks = 0;

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("error at %0t: %s", $time, what);
    end
  endtask

  // reference model of the result arithmetic
  function automatic longint unsigned divide(longint unsigned a, longint unsigned b, int bits);
    while (b >= (64'd1 << 31)) begin
      a = a >> 1;
      b = b >> 1;
    end
    if (b == 0 || a >= b) return (64'd1 << bits) - 1;
    return (a << bits) / b;
  endfunction

  function automatic longint unsigned isqrt(longint unsigned value);
    longint unsigned root;
    root = longint'($floor($sqrt(real'(value))));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  typedef struct {
    longint unsigned error_sum[POLS];
    longint unsigned reference_sum[POLS];
    int evm[POLS];
    int snr[POLS];
    int noise[POLS];
    int scale[POLS];
  } window_t;

  function automatic window_t expect_window(longint unsigned error_sum[POLS],
                                            longint unsigned reference_sum[POLS]);
    window_t w;
    for (int pol = 0; pol < POLS; pol++) begin
      longint unsigned ratio;
      longint unsigned quotient;
      w.error_sum[pol] = error_sum[pol];
      w.reference_sum[pol] = reference_sum[pol];
      ratio = divide(error_sum[pol], reference_sum[pol], 32);
      w.evm[pol] = int'(isqrt(ratio));
      w.noise[pol] = int'(ratio >> 16);
      quotient = divide(reference_sum[pol], error_sum[pol] << 8, 16);
      w.snr[pol] = int'(quotient);
      w.scale[pol] = (quotient == 0) ? 1 : int'(quotient);
    end
    return w;
  endfunction

  // window bookkeeping as the chapter defines it
  int window_log2;
  int beat_count = 0;
  longint unsigned error_acc[POLS];
  longint unsigned reference_acc[POLS];
  window_t expected[$];
  int windows_closed = 0;

  function automatic int level(bit outer);
    if (modulation == MOD_QPSK) return QPSK_LEVEL;
    return outer ? QAM16_OUTER : QAM16_INNER;
  endfunction

  function automatic int point_re(decision_t d);
    return d.i_neg ? -level(d.i_outer) : level(d.i_outer);
  endfunction

  function automatic int point_im(decision_t d);
    return d.q_neg ? -level(d.q_outer) : level(d.q_outer);
  endfunction

  task automatic model_beat(bit restart);
    if (restart || beat_count == 0) begin
      for (int pol = 0; pol < POLS; pol++) begin
        error_acc[pol] = 0;
        reference_acc[pol] = 0;
      end
      beat_count = 0;
    end
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        longint er;
        longint ei;
        longint mr;
        longint mi;
        mr = longint'(point_re(decision[pol][lane]));
        mi = longint'(point_im(decision[pol][lane]));
        er = longint'(z[pol][lane].re) - mr;
        ei = longint'(z[pol][lane].im) - mi;
        error_acc[pol] += $unsigned(er * er + ei * ei);
        reference_acc[pol] += $unsigned(mr * mr + mi * mi);
      end
    end
    beat_count++;
    if (beat_count == (1 << window_log2) / LANES) begin
      expected.push_back(expect_window(error_acc, reference_acc));
      windows_closed++;
      beat_count = 0;
    end
  endtask

  // seeded noise
  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic real uniform();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (real'(rng_state >> 11) + 0.5) / real'(64'd1 << 53);
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * 3.14159265358979323846 * uniform());
  endfunction

  function automatic logic signed [SYM_W-1:0] clip(real value);
    int rounded;
    rounded = int'(value);
    if (rounded > SYM_MAX) rounded = SYM_MAX;
    if (rounded < SYM_MIN) rounded = SYM_MIN;
    return SYM_W'(rounded);
  endfunction

  function automatic decision_t random_point();
    decision_t d;
    d = decision_t'($urandom_range(15));
    if (modulation == MOD_QPSK) begin
      d.i_outer = 1'b0;
      d.q_outer = 1'b0;
    end
    return d;
  endfunction

  function automatic decision_t slice(sym_t value);
    decision_t d;
    d.i_neg = value.re < 0;
    d.q_neg = value.im < 0;
    d.i_outer = modulation == MOD_QAM16 && (int'(value.re) >= QAM16_THRESHOLD || int'(value.re) <= -QAM16_THRESHOLD);
    d.q_outer = modulation == MOD_QAM16 && (int'(value.im) >= QAM16_THRESHOLD || int'(value.im) <= -QAM16_THRESHOLD);
    return d;
  endfunction

  // error patterns: 0 none, 1 deterministic, 2 gaussian, 3 far off
  int  pattern;
  real noise_sd;
  int  symbol_index = 0;

  task automatic send_beat(bit restart = 1'b0);
    @(negedge clk);
    meta = META_IDLE;
    meta.valid = 1'b1;
    meta.restart = restart;
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        decision_t sent;
        sym_t value;
        sent = random_point();
        case (pattern)
          1: begin
            value.re = clip(real'(point_re(sent) + (symbol_index * 37) % 41 - 20));
            value.im = clip(real'(point_im(sent) + (symbol_index * 53) % 29 - 14));
            decision[pol][lane] = sent;
          end
          2: begin
            value.re = clip(real'(point_re(sent)) + noise_sd * gaussian());
            value.im = clip(real'(point_im(sent)) + noise_sd * gaussian());
            decision[pol][lane] = slice(value);
          end
          3: begin
            sent.i_outer = 1'b0;
            sent.q_outer = 1'b0;
            value.re = SYM_W'(point_re(sent) < 0 ? SYM_MAX : SYM_MIN);
            value.im = SYM_W'(point_im(sent) < 0 ? SYM_MAX : SYM_MIN);
            decision[pol][lane] = sent;
          end
          default: begin
            value.re = SYM_W'(point_re(sent));
            value.im = SYM_W'(point_im(sent));
            decision[pol][lane] = sent;
          end
        endcase
        z[pol][lane] = value;
        symbol_index++;
      end
    end
    model_beat(restart);
  endtask

  task automatic send_idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      meta = META_IDLE;
      z = sym_beat_t'({
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      });
      decision = decision_beat_t'($urandom());
    end
  endtask

  task automatic send_window(int gap = IDLE_GAP);
    repeat ((1 << window_log2) / LANES) send_beat();
    send_idle(gap);
  endtask

  // updates against the model, in order; a window may be skipped only when allowed
  bit skip_allowed = 1'b0;
  int updates = 0;
  int skipped = 0;
  int last_evm[POLS];
  int last_scale[POLS];

  function automatic bit same_window(window_t w);
    return status.evm_x == 16'(w.evm[0]) && status.evm_y == 16'(w.evm[1]) &&
        status.snr_x == 16'(w.snr[0]) && status.snr_y == 16'(w.snr[1]) &&
        status.noise_var_x == 16'(w.noise[0]) && status.noise_var_y == 16'(w.noise[1]) &&
        status.llr_scale_x == 16'(w.scale[0]) && status.llr_scale_y == 16'(w.scale[1]);
  endfunction

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // doubles from the same sums, one LSB allowed for the truncation
  task automatic check_double(window_t w);
    for (int pol = 0; pol < POLS; pol++) begin
      real sigma2;
      real scale;
      real evm;
      int  got_scale;
      int  got_evm;
      int  got_noise;
      sigma2 = real'(w.error_sum[pol]) / real'(w.reference_sum[pol]);
      scale = 256.0 / sigma2;
      evm = $sqrt(sigma2) * 65536.0;
      got_scale = (pol == 1) ? int'(status.llr_scale_y) : int'(status.llr_scale_x);
      got_evm = (pol == 1) ? int'(status.evm_y) : int'(status.evm_x);
      got_noise = (pol == 1) ? int'(status.noise_var_y) : int'(status.noise_var_x);
      if (scale < 65535.0) begin
        check(magnitude(real'(got_scale) - scale) <= 1.0, $sformatf(
              "pol %0d llr scale %0d against 256/sigma^2 %f", pol, got_scale, scale));
      end
      if (evm < 65535.0) begin
        check(magnitude(real'(got_evm) - evm) <= 1.0, $sformatf(
              "pol %0d evm %0d against %f", pol, got_evm, evm));
      end
      if (sigma2 < 1.0) begin
        check(magnitude(real'(got_noise) - sigma2 * 65536.0) <= 1.0, $sformatf(
              "pol %0d noise %0d against %f", pol, got_noise, sigma2 * 65536.0));
      end
    end
  endtask

  always begin
    @(negedge clk);
    if (rst_n && status.update) begin
      bit found;
      found = 1'b0;
      updates++;
      while (expected.size() > 0 && !found) begin
        window_t w;
        w = expected.pop_front();
        if (same_window(w)) begin
          found = 1'b1;
          check_double(w);
        end else if (skip_allowed) begin
          skipped++;
        end else begin
          check(1'b0, $sformatf(
                "update: evm %0d/%0d snr %0d/%0d noise %0d/%0d scale %0d/%0d, expected %0d/%0d %0d/%0d %0d/%0d %0d/%0d",
                status.evm_x,
                status.evm_y,
                status.snr_x,
                status.snr_y,
                status.noise_var_x,
                status.noise_var_y,
                status.llr_scale_x,
                status.llr_scale_y,
                w.evm[0],
                w.evm[1],
                w.snr[0],
                w.snr[1],
                w.noise[0],
                w.noise[1],
                w.scale[0],
                w.scale[1]
                ));
          found = 1'b1;
        end
      end
      if (!found) check(1'b0, "update with no window left to match");
      checks++;
    end
  end

  task automatic expect_drained(string what);
    check(expected.size() == 0, $sformatf("%s: %0d windows without an update", what, expected.size()
          ));
    expected.delete();
  endtask

  task automatic noise_case(modulation_e format, real snr_db, bit check_estimate);
    real sigma2;
    real estimate;
    modulation = format;
    pattern = 2;
    sigma2 = 10.0 ** (-snr_db / 10.0);
    noise_sd = $sqrt(sigma2 / 2.0) * real'(SYM_ONE);
    window_log2 = 12;
    cfg.window_log2 = 4'(window_log2);
    send_window();
    expect_drained($sformatf("noise %s %0.1f dB", format.name(), snr_db));
    estimate = 256.0 / real'(status.llr_scale_x);
    $display("%s at %0.1f dB: sigma^2 %f, estimated %f (scale %0d)", format.name(), snr_db, sigma2,
             estimate, status.llr_scale_x);
    if (check_estimate) begin
      check(magnitude(estimate / sigma2 - 1.0) < 0.1, $sformatf(
            "estimate %f of sigma^2 %f", estimate, sigma2));
    end
  endtask

  initial begin
    rst_n = 1'b0;
    srst = 1'b0;
    cfg.window_log2 = 4'd6;
    window_log2 = 6;
    modulation = MOD_QPSK;
    meta = META_IDLE;
    z = '0;
    decision = '0;
    pattern = 1;
    noise_sd = 0.0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // reset values
    send_idle(20);
    check(status.llr_scale_x == 16'h0A00 && status.llr_scale_y == 16'h0A00, "llr scale at reset");
    check(status.evm_x == 0 && status.snr_y == 0 && status.noise_var_x == 0, "results at reset");

    // deterministic error, QPSK and 16-QAM, gaps of invalid beats
    repeat (3) send_window();
    expect_drained("qpsk pattern");
    modulation = MOD_QAM16;
    window_log2 = 4;
    cfg.window_log2 = 4'(window_log2);
    repeat (3) begin
      repeat ((1 << window_log2) / LANES) begin
        send_beat();
        send_idle(3);
      end
      send_idle(IDLE_GAP);
    end
    expect_drained("16-QAM pattern");

    // no error, then far-off symbols
    pattern = 0;
    send_window();
    expect_drained("no error");
    check(
        status.evm_x == 0 && status.noise_var_y == 0 && status.snr_x == 16'hFFFF &&
              status.llr_scale_y == 16'hFFFF,
        "saturation without error");
    pattern = 3;
    send_window();
    expect_drained("far off");
    check(
        status.evm_x == 16'hFFFF && status.noise_var_y == 16'hFFFF && status.snr_x == 0 &&
              status.llr_scale_y == 1,
        "saturation with large error");

    // software reset keeps results and drops the partial window
    pattern = 1;
    window_log2 = 5;
    cfg.window_log2 = 4'(window_log2);
    send_beat();
    send_beat();
    last_evm[0]   = int'(status.evm_x);
    last_scale[1] = int'(status.llr_scale_y);
    @(negedge clk);
    meta = META_IDLE;
    srst = 1'b1;
    beat_count = 0;
    @(negedge clk);
    srst = 1'b0;
    send_idle(IDLE_GAP);
    check(status.evm_x == 16'(last_evm[0]) && status.llr_scale_y == 16'(last_scale[1]),
          "results kept over software reset");
    send_window();
    expect_drained("after software reset");

    // a restart beat opens a new window
    send_beat();
    send_beat();
    send_beat(1'b1);
    repeat ((1 << window_log2) / LANES - 1) send_beat();
    send_idle(IDLE_GAP);
    expect_drained("restart");

    // seeded noise
    noise_case(MOD_QAM16, 12.0, 1'b0);
    noise_case(MOD_QAM16, 18.0, 1'b1);
    noise_case(MOD_QAM16, 24.0, 1'b1);
    noise_case(MOD_QPSK, 8.0, 1'b0);
    noise_case(MOD_QPSK, 14.0, 1'b1);
    noise_case(MOD_QPSK, 22.0, 1'b1);

    // windows faster than the sequence, later windows are skipped
    pattern = 2;
    noise_sd = 20.0;
    window_log2 = LANE_W;
    cfg.window_log2 = 4'(window_log2);
    skip_allowed = 1'b1;
    windows_closed = 0;
    updates = 0;
    repeat (200) send_beat();
    send_idle(IDLE_GAP);
    check(updates >= 1 && updates < windows_closed, $sformatf(
          "short windows: %0d updates from %0d windows", updates, windows_closed));
    expected.delete();

    $display("short windows: %0d updates from %0d windows, %0d skipped", updates, windows_closed,
             skipped);
    if (errors == 0 && checks > 0) begin
      $display("PASS tb_monitor: %0d checks", checks);
      $finish;
    end else begin
      $display("FAIL tb_monitor: %0d errors in %0d checks", errors, checks);
      $fatal(1, "monitor test failed");
    end
  end

  initial begin
    #50ms;
    $display("FAIL tb_monitor: timeout");
    $fatal(1, "timeout");
  end

endmodule
