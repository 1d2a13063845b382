module tb_monitor;

  import mkb_pkg::*;

  localparam int SYM_MAX = (1 << (SYM_W - 1)) - 1;
  localparam int SYM_MIN = -(1 << (SYM_W - 1));
  localparam int IDLE_GAP = 1000;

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
  phasor_beat_t phasor;
  logic [WINDOW_W-1:0] cpr_window;
  monitor_status_t status;
  slip_status_t slip_status;

  // The beats are sent as the carrier recovery output and reach the monitor's
  // frame ports through a stand-in for the frame unit latency. Valid beats get
  // consecutive tags, so the monitor's alignment assertion is exercised.
  localparam int FRAME_LATENCY = mkb_frame_pkg::FRAME_LATENCY;

  tag_t tag_q;
  meta_t cpr_meta;
  meta_t frame_meta_q[FRAME_LATENCY];
  sym_beat_t frame_z_q[FRAME_LATENCY];
  decision_beat_t frame_decision_q[FRAME_LATENCY];

  always_comb begin
    cpr_meta = meta;
    cpr_meta.tag = meta.valid ? tag_q : '0;
    cpr_meta.modulation = modulation;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      frame_meta_q <= '{default: '0};
    end else if (srst) begin
      frame_meta_q <= '{default: '0};
    end else begin
      if (meta.valid) tag_q <= tag_q + tag_t'(LANES);
      frame_meta_q[0] <= cpr_meta;
      for (int stage = 1; stage < FRAME_LATENCY; stage++) frame_meta_q[stage] <= frame_meta_q[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    frame_z_q[0] <= z;
    frame_decision_q[0] <= decision;
    for (int stage = 1; stage < FRAME_LATENCY; stage++) begin
      frame_z_q[stage] <= frame_z_q[stage-1];
      frame_decision_q[stage] <= frame_decision_q[stage-1];
    end
  end

  mkb_monitor u_monitor (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .srst_i          (srst),
      .cfg_i           (cfg),
      .cpr_window_i    (cpr_window),
      .cpr_meta_i      (cpr_meta),
      .cpr_phasor_i    (phasor),
      .frame_meta_i    (frame_meta_q[FRAME_LATENCY-1]),
      .frame_z_i       (frame_z_q[FRAME_LATENCY-1]),
      .frame_decision_i(frame_decision_q[FRAME_LATENCY-1]),
      .slip_meta_i     ('0),
      .slip_z_i        ('0),
      .slip_decision_i ('0),
      .slip_status_i   (slip_status),
      .status_o        (status)
  );

  // the accumulator alone, for windows longer than the monitor allows
  logic accum_valid;
  logic accum_first;
  logic accum_last;
  logic accum_done;
  logic [39:0] accum_error_sum;
  logic [39:0] accum_reference_sum;

  mkb_monitor_accum #(
      .ACC_W(40)
  ) u_accum (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .srst_i         (srst),
      .valid_i        (accum_valid),
      .first_i        (accum_first),
      .last_i         (accum_last),
      .modulation_i   (modulation),
      .z_i            (z[0]),
      .decision_i     (decision[0]),
      .done_o         (accum_done),
      .error_sum_o    (accum_error_sum),
      .reference_sum_o(accum_reference_sum)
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
    int sigma_n[POLS];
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

  // radial error of lane 0 and its sigma_n per window, as the monitor chapter defines them
  typedef int pol_result_t[POLS];

  localparam longint RADIAL_LIMIT = 24576;
  longint radial_acc[POLS];
  longint unsigned radial_square_acc[POLS];
  pol_result_t sigma_n_expected[$];

  function automatic longint limit_radial(longint value);
    if (value > RADIAL_LIMIT) return RADIAL_LIMIT;
    if (value < -RADIAL_LIMIT) return -RADIAL_LIMIT;
    return value;
  endfunction

  function automatic longint mean_power();
    if (modulation == MOD_QPSK) return 2 * QPSK_LEVEL * QPSK_LEVEL;
    return QAM16_INNER * QAM16_INNER + QAM16_OUTER * QAM16_OUTER;
  endfunction

  function automatic longint radial_sample(sym_t value, decision_t d);
    longint mr;
    longint mi;
    longint power;
    longint gain;
    longint difference;
    mr = longint'(point_re(d));
    mi = longint'(point_im(d));
    power = mr * mr + mi * mi;
    gain = longint'(int'(8192.0 * $sqrt(real'(mean_power()) / real'(power))));
    difference = limit_radial((longint'(value.re) * mr + longint'(value.im) * mi - power) >>> 6);
    return limit_radial((difference * gain) >>> 13);
  endfunction

  function automatic pol_result_t expect_sigma_n();
    pol_result_t result;
    int shift;
    shift = window_log2 - LANE_W;
    for (int pol = 0; pol < POLS; pol++) begin
      longint magnitude;
      longint unsigned mean_magnitude;
      longint unsigned second;
      longint variance;
      magnitude = radial_acc[pol] < 0 ? -radial_acc[pol] : radial_acc[pol];
      mean_magnitude = longint'(magnitude * 4) / (64'd1 << shift);
      second = (radial_square_acc[pol] * 16) >> shift;
      if (second > 64'hFFFF_FFFF) second = 64'hFFFF_FFFF;
      variance = longint'(second) - longint'(mean_magnitude * mean_magnitude);
      if (variance < 0) variance = 0;
      result[pol] = (variance >>> 7) > 65535 ? 65535 : int'(variance >>> 7);
    end
    return result;
  endfunction

  // residual phase of lane 0 in floating point, in turns
  localparam real PHASE_LIMIT = 0.375;
  real residual_acc[POLS];
  real residual_square_acc[POLS];
  int residual_count[POLS];
  typedef real pol_real_t[POLS];
  pol_real_t residual_mean[$];
  pol_real_t residual_variance[$];
  pol_result_t residual_counts[$];

  function automatic real residual_phase(sym_t value, decision_t d);
    real mr;
    real mi;
    real turns;
    mr = real'(point_re(d));
    mi = real'(point_im(d));
    turns = $atan2(real'(value.im) * mr - real'(value.re) * mi,
                   real'(value.re) * mr + real'(value.im) * mi) / (2.0 * 3.14159265358979323846);
    if (turns > PHASE_LIMIT) return PHASE_LIMIT;
    if (turns < -PHASE_LIMIT) return -PHASE_LIMIT;
    return turns;
  endfunction

  function automatic bit zero_symbol(sym_t value);
    return value.re == 0 && value.im == 0;
  endfunction

  // Carrier phase psi of lanes 0 and 1 in floating point, in turns, and the
  // increments delta_1 and delta_257 with the rules of the chapter for a
  // history that is not full and for angles of a zero vector. The symbols of
  // the zero case are either 0 or near their decided points, so the carrier
  // CORDIC input is 0 exactly when z is. Slips are not modelled.
  localparam int HISTORY = 256 / LANES;
  real psi_history[POLS][$];
  bit psi_zero_history[POLS][$];
  real increment_acc[POLS][2];
  real increment_square_acc[POLS][2];
  int increment_count[POLS];
  typedef real pol_pair_t[POLS][2];
  pol_pair_t increment_mean[$];
  pol_pair_t increment_variance[$];
  pol_result_t increment_counts[$];

  function automatic real carrier_phase(sym_t value, phasor_t phasor_value, decision_t d);
    real rotated_re;
    real rotated_im;
    real mr;
    real mi;
    rotated_re = real'(value.re) * real'(phasor_value.re) - real'(value.im) * real'(phasor_value.im);
    rotated_im = real'(value.re) * real'(phasor_value.im) + real'(value.im) * real'(phasor_value.re);
    mr = real'(point_re(d));
    mi = real'(point_im(d));
    return $atan2(rotated_im * mr - rotated_re * mi, rotated_re * mr + rotated_im * mi) /
        (2.0 * 3.14159265358979323846);
  endfunction

  function automatic real wrap_turns(real turns);
    real wrapped;
    wrapped = turns - $floor(turns + 0.5);
    if (wrapped > PHASE_LIMIT) return PHASE_LIMIT;
    if (wrapped < -PHASE_LIMIT) return -PHASE_LIMIT;
    return wrapped;
  endfunction

  task automatic model_increments(int pol);
    real psi0;
    real psi1;
    bit zero0;
    bit zero1;
    psi0  = carrier_phase(z[pol][0], phasor[pol][0], decision[pol][0]);
    psi1  = carrier_phase(z[pol][1], phasor[pol][1], decision[pol][1]);
    zero0 = zero_symbol(z[pol][0]);
    zero1 = zero_symbol(z[pol][1]);
    if (psi_history[pol].size() == HISTORY) begin
      real earlier;
      bit  earlier_zero;
      earlier = psi_history[pol].pop_front();
      earlier_zero = psi_zero_history[pol].pop_front();
      if (!zero0 && !zero1 && !earlier_zero) begin
        real lag_one;
        real lag_long;
        lag_one = wrap_turns(psi1 - psi0);
        lag_long = wrap_turns(psi1 - earlier);
        increment_acc[pol][0] += lag_one;
        increment_square_acc[pol][0] += lag_one * lag_one;
        increment_acc[pol][1] += lag_long;
        increment_square_acc[pol][1] += lag_long * lag_long;
        increment_count[pol]++;
      end
    end
    psi_history[pol].push_back(psi0);
    psi_zero_history[pol].push_back(zero0);
  endtask

  task automatic model_beat(bit restart);
    if (restart) begin
      for (int pol = 0; pol < POLS; pol++) begin
        psi_history[pol].delete();
        psi_zero_history[pol].delete();
      end
    end
    if (restart || beat_count == 0) begin
      for (int pol = 0; pol < POLS; pol++) begin
        error_acc[pol] = 0;
        reference_acc[pol] = 0;
        radial_acc[pol] = 0;
        radial_square_acc[pol] = 0;
        residual_acc[pol] = 0.0;
        residual_square_acc[pol] = 0.0;
        residual_count[pol] = 0;
        for (int lag = 0; lag < 2; lag++) begin
          increment_acc[pol][lag] = 0.0;
          increment_square_acc[pol][lag] = 0.0;
        end
        increment_count[pol] = 0;
      end
      beat_count = 0;
    end
    for (int pol = 0; pol < POLS; pol++) begin
      longint radial;
      real residual;
      int radial_lane;
      radial_lane = (meta.pilot[0] || meta.preamble[0]) ? 1 : 0;
      radial = radial_sample(z[pol][radial_lane], decision[pol][radial_lane]);
      radial_acc[pol] += radial;
      radial_square_acc[pol] += $unsigned(radial * radial);
      // lane 1 stands in for a pilot or preamble symbol in lane 0, and a zero
      // symbol gives no phi
      if (!(meta.pilot[0] || meta.preamble[0]) || !(meta.pilot[1] || meta.preamble[1])) begin
        int lane;
        lane = (meta.pilot[0] || meta.preamble[0]) ? 1 : 0;
        if (!zero_symbol(z[pol][lane])) begin
          residual = residual_phase(z[pol][lane], decision[pol][lane]);
          residual_acc[pol] += residual;
          residual_square_acc[pol] += residual * residual;
          residual_count[pol]++;
        end
      end
      model_increments(pol);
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
      begin
        window_t w;
        pol_result_t sigma_n;
        w = expect_window(error_acc, reference_acc);
        sigma_n = expect_sigma_n();
        w.sigma_n = sigma_n;
        expected.push_back(w);
        sigma_n_expected.push_back(sigma_n);
      end
      begin
        pol_real_t mean;
        pol_real_t variance;
        for (int pol = 0; pol < POLS; pol++) begin
          mean[pol] = residual_acc[pol] / real'(residual_count[pol]);
          variance[pol] = residual_square_acc[pol] / real'(residual_count[pol]) -
              mean[pol] * mean[pol];
        end
        residual_mean.push_back(mean);
        residual_variance.push_back(variance);
        residual_counts.push_back(residual_count);
      end
      begin
        pol_pair_t mean;
        pol_pair_t variance;
        for (int pol = 0; pol < POLS; pol++) begin
          for (int lag = 0; lag < 2; lag++) begin
            mean[pol][lag] = increment_acc[pol][lag] / real'(increment_count[pol]);
            variance[pol][lag] = increment_square_acc[pol][lag] / real'(increment_count[pol]) -
                mean[pol][lag] * mean[pol][lag];
          end
        end
        increment_mean.push_back(mean);
        increment_variance.push_back(variance);
        increment_counts.push_back(increment_count);
      end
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
        status.sigma_n_x == 16'(w.sigma_n[0]) && status.sigma_n_y == 16'(w.sigma_n[1]) &&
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
                "update: evm %0d/%0d snr %0d/%0d noise %0d/%0d scale %0d/%0d sigma_n %0d/%0d, expected %0d/%0d %0d/%0d %0d/%0d %0d/%0d %0d/%0d",
                status.evm_x,
                status.evm_y,
                status.snr_x,
                status.snr_y,
                status.noise_var_x,
                status.noise_var_y,
                status.llr_scale_x,
                status.llr_scale_y,
                status.sigma_n_x,
                status.sigma_n_y,
                w.evm[0],
                w.evm[1],
                w.snr[0],
                w.snr[1],
                w.noise[0],
                w.noise[1],
                w.scale[0],
                w.scale[1],
                w.sigma_n[0],
                w.sigma_n[1]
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

  // phase results of every update
  typedef struct {
    int sigma_p[POLS];
    int sigma_n[POLS];
    int phase_var[POLS];
    int length[POLS];
    int alpha[POLS];
    int offset;
    int residual_count[POLS];
    int increment_count[POLS];
  } phase_result_t;

  phase_result_t phase_results[$];
  int snr_low_events = 0;
  int phase_high_events = 0;

  always begin
    @(negedge clk);
    if (rst_n && status.update) begin
      phase_result_t result;
      result.sigma_p[0] = int'(status.sigma_p_x);
      result.sigma_p[1] = int'(status.sigma_p_y);
      result.sigma_n[0] = int'(status.sigma_n_x);
      result.sigma_n[1] = int'(status.sigma_n_y);
      result.phase_var[0] = int'(status.phase_var_x);
      result.phase_var[1] = int'(status.phase_var_y);
      result.length[0] = int'(status.length_x);
      result.length[1] = int'(status.length_y);
      result.alpha[0] = int'(status.alpha_x);
      result.alpha[1] = int'(status.alpha_y);
      result.offset = int'(status.residual_offset);
      result.residual_count[0] = int'(u_monitor.g_phase[0].u_phase.u_results.count_hold_q[0]);
      result.residual_count[1] = int'(u_monitor.g_phase[1].u_phase.u_results.count_hold_q[0]);
      result.increment_count[0] = int'(u_monitor.g_phase[0].u_phase.u_results.count_hold_q[2]);
      result.increment_count[1] = int'(u_monitor.g_phase[1].u_phase.u_results.count_hold_q[2]);
      phase_results.push_back(result);
    end
    if (rst_n && status.snr_low) snr_low_events++;
    if (rst_n && status.phase_var_high) phase_high_events++;
  end

  localparam real PI = 3.14159265358979323846;
  localparam int LAG = 257;

  // Eq. 3 of the forgetting-factor paper with sigma_p^2 = 1, Eq. 1 at alpha = 1
  function automatic real eq3(real alpha, int length, real ratio);
    real a_l;
    real walk;
    real noise;
    if (alpha >= 1.0)
      return real'((length + 1) * (2 * length + 1)) / real'(6 * length) + ratio / real'(2 * length);
    a_l = alpha ** length;
    walk = ((1.0 - alpha ** (2 * length)) / (1.0 - alpha * alpha) + real'(length) * a_l * a_l -
            2.0 * a_l * (1.0 - a_l) / (1.0 - alpha)) / ((1.0 - a_l) * (1.0 - a_l));
    noise = 0.5 * (1.0 - alpha) * (1.0 + a_l) / ((1.0 - a_l) * (1.0 + alpha));
    return walk + noise * ratio;
  endfunction

  // golden-section search over 0.25 .. 1, the end points included
  function automatic real best_alpha(int length, real ratio);
    real low;
    real high;
    real left;
    real right;
    real golden;
    real best;
    golden = ($sqrt(5.0) - 1.0) / 2.0;
    low = 0.25;
    high = 1.0;
    repeat (60) begin
      left  = high - golden * (high - low);
      right = low + golden * (high - low);
      if (eq3(left, length, ratio) <= eq3(right, length, ratio)) high = right;
      else low = left;
    end
    best = (low + high) / 2.0;
    if (eq3(1.0, length, ratio) <= eq3(best, length, ratio)) best = 1.0;
    if (eq3(0.25, length, ratio) < eq3(best, length, ratio)) best = 0.25;
    return best;
  endfunction

  // ratio cell edges as the monitor chapter gives them, from floor(256 r)
  function automatic void cell_edges(longint unsigned ratio256, output real low, output real high);
    int leading;
    int quarter;
    leading = 0;
    for (int bit_index = 0; bit_index < 32; bit_index++)
    if (ratio256[bit_index]) leading = bit_index;
    if (leading < 6) begin
      low  = 0.0;
      high = 0.3125;
    end else if (leading > 21) begin
      low  = 2.0 ** 13 * 1.75;
      high = 1.0e12;
    end else begin
      quarter = int'((ratio256 >> (leading - 2)) & 3);
      low = 2.0 ** (leading - 8) * (1.0 + real'(quarter) / 4.0);
      high = 2.0 ** (leading - 8) * (1.0 + real'(quarter + 1) / 4.0);
    end
  endfunction

  task automatic check_implied(phase_result_t result, int pol, int length);
    longint unsigned ratio256;
    real ratio;
    real exact;
    int closed_length;
    real low;
    real high;
    real alpha_low;
    real alpha_high;
    real alpha;
    ratio256 = divide(longint'(result.sigma_n[pol]), longint'(result.sigma_p[pol]) << 16, 32);
    ratio = real'(ratio256) / 256.0;
    exact = 0.25 * $sqrt(1.0 + 24.0 * ratio) - 0.75;
    closed_length = int'($ceil(exact));
    if (closed_length < 1) closed_length = 1;
    if (closed_length > 32) closed_length = 32;
    check(result.length[pol] >= closed_length - 1 && result.length[pol] <= closed_length + 1,
          $sformatf(
          "pol %0d implied L %0d against %0d at ratio %f",
          pol,
          result.length[pol],
          closed_length,
          ratio
          ));
    cell_edges(ratio256, low, high);
    alpha_low = best_alpha(length, low);
    alpha_high = best_alpha(length, high);
    alpha = real'(result.alpha[pol]) / 32768.0;
    check(alpha >= alpha_low - 1.0 / 256.0 && alpha <= alpha_high + 1.0 / 256.0, $sformatf(
          "pol %0d implied alpha %f outside %f .. %f (ratio %f, L %0d)",
          pol,
          alpha,
          alpha_low,
          alpha_high,
          ratio,
          length
          ));
  endtask

  // standard deviations of the estimates over one window of beats
  function automatic real noise_phase(real sigma_n2);
    return (modulation == MOD_QAM16) ? sigma_n2 * 17.0 / 18.0 : sigma_n2 / 2.0;
  endfunction

  function automatic real sigma_p_deviation(real sigma_p2, real sigma_n2, int beats);
    real white;
    real lag_sum;
    real lag_one;
    white   = 2.0 * noise_phase(sigma_n2);
    lag_sum = (real'(LAG) * sigma_p2 + white) ** 2;
    for (int m = 1; m * LANES < LAG; m++) lag_sum += 2.0 * (sigma_p2 * real'(LAG - m * LANES)) ** 2;
    lag_one = (sigma_p2 + white) ** 2;
    return $sqrt(2.0 / real'(beats) * (lag_sum + lag_one)) / real'(LAG - 1);
  endfunction

  function automatic real drift_deviation(real sigma_p2, real sigma_n2, int beats);
    real white;
    real lag_sum;
    white   = 2.0 * noise_phase(sigma_n2);
    lag_sum = real'(LAG) * sigma_p2 + white;
    for (int m = 1; m * LANES < LAG; m++) lag_sum += 2.0 * sigma_p2 * real'(LAG - m * LANES);
    return $sqrt((lag_sum + sigma_p2 + white) / real'(beats)) / real'(LAG - 1);
  endfunction

  // Mean of the sigma_n estimate under Gaussian noise with hard decisions, on
  // the unit-power constellation. With d the decided point and e = z - d, the
  // radial error is (d_re e_re + d_im e_im) / |d|, so its first two moments
  // follow from the probability and the first two error moments of each
  // decided level given the sent level, one component at a time. The estimate
  // reads twice its variance. Decision errors shorten the error, so at 15 dB
  // in 16-QAM this is a few percent below sigma_n^2.
  function automatic real decided_noise(real sigma_n2);
    localparam int Steps = 4000;
    real amplitude[4];
    real probability[4][4];
    real first[4][4];
    real second[4][4];
    real deviation;
    real mean;
    real square;
    int levels;
    levels = (modulation == MOD_QAM16) ? 4 : 2;
    for (int index = 0; index < levels; index++) begin
      amplitude[index] = (modulation == MOD_QAM16) ? real'(2 * index - 3) / $sqrt(10.0) :
          real'(2 * index - 1) / $sqrt(2.0);
    end
    deviation = $sqrt(sigma_n2 / 2.0);
    for (int sent = 0; sent < levels; sent++) begin
      for (int decided = 0; decided < levels; decided++) begin
        real low;
        real high;
        real step;
        low = (decided == 0) ? amplitude[sent] - 12.0 * deviation :
            (amplitude[decided-1] + amplitude[decided]) / 2.0;
        high = (decided == levels - 1) ? amplitude[sent] + 12.0 * deviation :
            (amplitude[decided] + amplitude[decided+1]) / 2.0;
        if (low < amplitude[sent] - 12.0 * deviation) low = amplitude[sent] - 12.0 * deviation;
        if (high > amplitude[sent] + 12.0 * deviation) high = amplitude[sent] + 12.0 * deviation;
        probability[sent][decided] = 0.0;
        first[sent][decided] = 0.0;
        second[sent][decided] = 0.0;
        if (high > low) begin
          step = (high - low) / real'(Steps);
          for (int point = 0; point < Steps; point++) begin
            real x;
            real weight;
            x = low + (real'(point) + 0.5) * step;
            weight = $exp(-((x - amplitude[sent]) ** 2) / sigma_n2) /
                (deviation * $sqrt(2.0 * PI)) * step;
            probability[sent][decided] += weight;
            first[sent][decided] += (x - amplitude[decided]) * weight;
            second[sent][decided] += (x - amplitude[decided]) ** 2 * weight;
          end
        end
      end
    end
    mean   = 0.0;
    square = 0.0;
    for (int sent_re = 0; sent_re < levels; sent_re++) begin
      for (int sent_im = 0; sent_im < levels; sent_im++) begin
        for (int re = 0; re < levels; re++) begin
          for (int im = 0; im < levels; im++) begin
            real power;
            real radius;
            power  = amplitude[re] ** 2 + amplitude[im] ** 2;
            radius = $sqrt(power);
            mean += (amplitude[re] * first[sent_re][re] * probability[sent_im][im] +
                     amplitude[im] * first[sent_im][im] * probability[sent_re][re]) / radius;
            square += (amplitude[re] ** 2 * second[sent_re][re] * probability[sent_im][im] +
                       amplitude[im] ** 2 * second[sent_im][im] * probability[sent_re][re] +
                       2.0 * amplitude[re] * amplitude[im] * first[sent_re][re] * first[sent_im][im]) / power;
          end
        end
      end
    end
    mean /= real'(levels * levels);
    square /= real'(levels * levels);
    return 2.0 * (square - mean * mean);
  endfunction

  // channel: Wiener phase with drift and AWGN per polarization; the phasor is the
  // phase one symbol earlier, so z keeps one phase step and the noise
  real channel_phase[POLS];

  // Carrier slips: the phasor turns by a quarter turn at the onset and stays
  // there, as after a slip that the slip unit corrects downstream. The slip
  // unit's report comes SLIP_REPORT beats later, on the status of the slip
  // unit output, which lags the carrier recovery output by the frame and slip
  // unit latencies.
  localparam int SLIP_DELAY = FRAME_LATENCY + 3;
  localparam int SLIP_REPORT = 48 / LANES;
  int slip_beats = 0;
  int slip_turns[POLS];
  int slip_report_at[POLS];
  int slips_sent = 0;
  int channel_beat = 0;
  logic [POLS-1:0] slip_in = '0;
  logic [POLS-1:0] slip_line[SLIP_DELAY];

  initial begin
    slip_status = '0;
    for (int stage = 0; stage < SLIP_DELAY; stage++) slip_line[stage] = '0;
    forever begin
      @(negedge clk);
      #1;
      slip_status.slip_event = slip_line[SLIP_DELAY-1];
      for (int stage = SLIP_DELAY - 1; stage > 0; stage--) slip_line[stage] = slip_line[stage-1];
      slip_line[0] = slip_in;
      slip_in = '0;
    end
  end

  // Symbols set to exactly 0 by the zero case: whole beats, and single
  // symbols of lanes 0 and 1 whose neighbours 256 symbols on are not zero.
  bit zero_symbols = 1'b0;
  int zero_run_start[2];
  int zero_run_length[2];

  function automatic bit zero_position(int beat, int pol, int lane);
    for (int run = 0; run < 2; run++) begin
      if (beat >= zero_run_start[run] && beat < zero_run_start[run] + zero_run_length[run]) return 1'b1;
    end
    if (lane == 0) return beat % 37 == 5 + 3 * pol;
    if (lane == 1) return beat % 41 == 11 + 7 * pol || beat % 74 == 5 + 3 * pol;
    return beat % 3 == lane % 3;
  endfunction

  localparam int SUPERFRAME = 4160;
  localparam int PREAMBLE = 64;
  localparam int PILOT_PERIOD = 32;

  // frame_offset places symbol 0 of the case at that superframe position, or
  // leaves the beat unmarked when negative
  task automatic send_channel_beat(real sigma_p2, real sigma_n2, real drift, bit restart, bit pilot,
                                   int frame_offset = -1);
    @(negedge clk);
    meta = META_IDLE;
    meta.valid = 1'b1;
    meta.restart = restart;
    meta.pilot[0] = pilot;
    meta.framed = pilot || frame_offset >= 0;
    if (frame_offset >= 0) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int position;
        position = (channel_beat * LANES + lane + frame_offset) % SUPERFRAME;
        meta.preamble[lane] = position < PREAMBLE;
        meta.pilot[lane] = position >= PREAMBLE && position % PILOT_PERIOD == 0;
      end
    end
    for (int pol = 0; pol < POLS; pol++) begin
      if (slip_beats > 0 && channel_beat % slip_beats == slip_beats / 2) begin
        slip_turns[pol] += (channel_beat / slip_beats) % 2 == 0 ? 1 : -1;
        slip_report_at[pol] = channel_beat + SLIP_REPORT;
        slips_sent++;
      end
      if (slip_beats > 0 && channel_beat == slip_report_at[pol]) slip_in[pol] = 1'b1;
    end
    channel_beat++;
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        decision_t sent;
        real previous;
        real sent_re;
        real sent_im;
        real r_re;
        real r_im;
        real z_re;
        real z_im;
        sent = random_point();
        if (((pilot && lane == 0) || meta.pilot[lane]) && modulation == MOD_QAM16) begin
          sent.i_outer = 1'b1;
          sent.q_outer = 1'b1;
        end
        previous = channel_phase[pol] + real'(slip_turns[pol]) * PI / 2.0;
        channel_phase[pol] += drift + $sqrt(sigma_p2) * gaussian();
        sent_re = real'(point_re(sent)) / real'(SYM_ONE);
        sent_im = real'(point_im(sent)) / real'(SYM_ONE);
        r_re = sent_re * $cos(channel_phase[pol]) - sent_im * $sin(channel_phase[pol]) +
            $sqrt(sigma_n2 / 2.0) * gaussian();
        r_im = sent_re * $sin(channel_phase[pol]) + sent_im * $cos(channel_phase[pol]) +
            $sqrt(sigma_n2 / 2.0) * gaussian();
        z_re = r_re * $cos(previous) + r_im * $sin(previous);
        z_im = r_im * $cos(previous) - r_re * $sin(previous);
        z[pol][lane].re = clip(z_re * real'(SYM_ONE));
        z[pol][lane].im = clip(z_im * real'(SYM_ONE));
        phasor[pol][lane].re = PHASOR_W'($rtoi($floor(real'(PHASOR_ONE) * $cos(previous) + 0.5)));
        phasor[pol][lane].im = PHASOR_W'($rtoi($floor(real'(PHASOR_ONE) * $sin(previous) + 0.5)));
        if (zero_symbols && zero_position(channel_beat - 1, pol, lane)) z[pol][lane] = '0;
        decision[pol][lane] = slice(z[pol][lane]);
      end
    end
    model_beat(restart);
  endtask

  // Each angle of the unit is within one step q = 2^-16 turn of the exact phi,
  // which moves the variance by at most 2 q sqrt(v) + q^2 whatever the errors
  // are. The mean is floored to q/4 and the mean square to q^2/16, which adds
  // at most (|mu| + q) q / 2 + q^2 / 8. The scale 40,426 / 2^10 stands for
  // (2 pi)^2 and the last shift floors, which adds its relative error and one
  // LSB. The samples never reach the clamp, because phi against the sliced
  // point stays within an eighth of a turn, but the model clamps them anyway.

  task automatic check_phase_var(int got, real mean, real variance, string what);
    real step;
    real rad2_lsb;
    real exact;
    real tolerance;
    real low;
    real high;
    step = 2.0 ** -16;
    rad2_lsb = 4.0 * PI * PI * 2.0 ** 20;
    if (variance < 0.0) variance = 0.0;
    exact = variance * rad2_lsb;
    tolerance = (2.0 * step * $sqrt(variance) + step * step +
                 (magnitude(mean) + step) * step / 2.0 + step * step / 8.0) * rad2_lsb +
        magnitude(40426.0 / 1024.0 / (4.0 * PI * PI) - 1.0) * exact + 1.0;
    low = (exact - tolerance > 65535.0) ? 65535.0 : exact - tolerance;
    high = (exact + tolerance > 65535.0) ? 65535.0 : exact + tolerance;
    $display("  %s phase_var %0d, expected %f +- %f", what, got, exact, tolerance);
    check(real'(got) >= low && real'(got) <= high, $sformatf(
          "%s phase_var %0d, expected %f +- %f", what, got, exact, tolerance));
  endtask

  // Estimates against the channel, each within four standard deviations of
  // its average over both polarizations and the measured windows. With pilots,
  // lane 0 holds a corner point once every 32 symbols, where the frame puts
  // them when the pilots fall into lane 0.
  task automatic phase_case(modulation_e format, real snr_db, real sigma_p2, real offset,
                            bit pilots = 1'b0, int slips = 0, int frame_offset = -1);
    localparam int Windows = 2;
    localparam int WindowLog2 = 15;
    localparam int PilotPeriod = 32;
    real sigma_n2;
    real drift;
    int  beats;
    int  pilot_beats;
    int  first_result;
    real sum_p;
    real sum_n;
    real sum_offset;
    real tolerance;
    real estimate;
    real expected_n;
    modulation = format;
    sigma_n2 = 10.0 ** (-snr_db / 10.0);
    drift = 2.0 * PI * offset;
    window_log2 = WindowLog2;
    cfg.window_log2 = 4'(window_log2);
    beats = (1 << window_log2) / LANES;
    pilot_beats = (LANES >= PilotPeriod) ? 1 : PilotPeriod / LANES;
    for (int pol = 0; pol < POLS; pol++) begin
      channel_phase[pol] = 0.3 + pol;
      slip_turns[pol] = 0;
      slip_report_at[pol] = -1;
    end
    slip_beats   = slips / LANES;
    slips_sent   = 0;
    channel_beat = 0;

    // the window after the restart is left out, its first beats have no history
    first_result = phase_results.size() + 2;
    sigma_n_expected.delete();
    residual_mean.delete();
    residual_variance.delete();
    residual_counts.delete();
    send_channel_beat(sigma_p2, sigma_n2, drift, 1'b1, pilots, frame_offset);
    for (int beat = 1; beat < (Windows + 1) * beats; beat++) begin
      send_channel_beat(sigma_p2, sigma_n2, drift, 1'b0, pilots && beat % pilot_beats == 0,
                        frame_offset);
    end
    send_idle(IDLE_GAP);
    slip_beats = 0;
    if (slips > 0) begin
      $display("  %0d quarter-turn slips sent, one every %0d beats", slips_sent, slips / LANES);
      check(slips_sent >= 2 * POLS * Windows, $sformatf("only %0d slips sent", slips_sent));
    end
    expect_drained($sformatf("phase %s %0.1f dB", format.name(), snr_db));
    check(phase_results.size() == first_result + Windows - 1, $sformatf(
          "%0d updates in the phase case", phase_results.size() - first_result + 2));
    if (phase_results.size() < first_result + Windows - 1) return;
    for (int index = first_result; index < first_result + Windows; index++) begin
      $display(
          "  window: sigma_p %0d/%0d sigma_n %0d/%0d phase %0d/%0d L %0d/%0d alpha %0d/%0d offset %0d",
          phase_results[index-1].sigma_p[0], phase_results[index-1].sigma_p[1],
          phase_results[index-1].sigma_n[0], phase_results[index-1].sigma_n[1],
          phase_results[index-1].phase_var[0], phase_results[index-1].phase_var[1],
          phase_results[index-1].length[0], phase_results[index-1].length[1],
          phase_results[index-1].alpha[0], phase_results[index-1].alpha[1],
          phase_results[index-1].offset);
    end

    // sigma_n exactly as the chapter defines it
    check(sigma_n_expected.size() == Windows + 1, $sformatf(
          "%0d windows modelled in the phase case", sigma_n_expected.size()));
    for (int window = 1; window <= Windows && window < sigma_n_expected.size(); window++) begin
      for (int pol = 0; pol < POLS; pol++) begin
        check(phase_results[first_result+window-2].sigma_n[pol] == sigma_n_expected[window][pol],
              $sformatf(
              "window %0d pol %0d sigma_n %0d, expected %0d",
              window,
              pol,
              phase_results[first_result+window-2].sigma_n[pol],
              sigma_n_expected[window][pol]
              ));
      end
    end

    // phase_var against the floating-point variance of phi
    check(residual_variance.size() == Windows + 1, $sformatf(
          "%0d phase variances modelled in the phase case", residual_variance.size()));
    for (int window = 1; window <= Windows && window < residual_variance.size(); window++) begin
      for (int pol = 0; pol < POLS; pol++) begin
        check_phase_var(phase_results[first_result+window-2].phase_var[pol],
                        residual_mean[window][pol], residual_variance[window][pol], $sformatf(
                        "window %0d pol %0d", window, pol));
      end
    end

    // Kept phi samples against the model. Beats with pilot or preamble
    // symbols in both lanes 0 and 1 give none, and a framed case must hold some.
    for (int window = 1; window <= Windows && window < residual_counts.size(); window++) begin
      for (int pol = 0; pol < POLS; pol++) begin
        check(
            phase_results[first_result+window-2].residual_count[pol] ==
                  residual_counts[window][pol],
            $sformatf(
            "window %0d pol %0d keeps %0d phi samples, expected %0d",
            window,
            pol,
            phase_results[first_result+window-2].residual_count[pol],
            residual_counts[window][pol]
            ));
        if (frame_offset >= 0) begin
          check(
              residual_counts[window][pol] < beats, $sformatf(
              "window %0d pol %0d has no beat with reference symbols in lanes 0 and 1", window, pol
              ));
        end
      end
    end
    if (frame_offset >= 0) begin
      $display("  framed: %0d of %0d beats keep phi in the first measured window",
               residual_counts[1][0], beats);
    end

    sum_p = 0.0;
    sum_n = 0.0;
    sum_offset = 0.0;
    for (int index = first_result; index < first_result + Windows; index++) begin
      for (int pol = 0; pol < POLS; pol++) begin
        sum_p += real'(phase_results[index-1].sigma_p[pol]) / 2.0 ** 24;
        sum_n += real'(phase_results[index-1].sigma_n[pol]) / 2.0 ** 16;
        check_implied(phase_results[index-1], pol, int'(cpr_window));
      end
      sum_offset += real'(phase_results[index-1].offset);
    end

    estimate = sum_p / real'(POLS * Windows);
    tolerance = 4.0 * sigma_p_deviation(sigma_p2, sigma_n2, beats) / $sqrt(real'(POLS * Windows)) +
        2.0 ** -24;
    $display("%s %0.1f dB: sigma_p^2 %g estimated %g, tolerance %g", format.name(), snr_db,
             sigma_p2, estimate, tolerance);
    check(magnitude(estimate - sigma_p2) <= tolerance, $sformatf(
          "sigma_p^2 %g against %g +- %g", estimate, sigma_p2, tolerance));

    estimate = sum_n / real'(POLS * Windows);
    expected_n = decided_noise(sigma_n2);
    tolerance = 4.0 * sigma_n2 * $sqrt(2.0 / real'(beats)) / $sqrt(real'(POLS * Windows)) +
        2.0 ** -16;
    $display("%s %0.1f dB: sigma_n^2 %g (%g with decision errors) estimated %g, tolerance %g",
             format.name(), snr_db, sigma_n2, expected_n, estimate, tolerance);
    check(magnitude(estimate - expected_n) <= tolerance, $sformatf(
          "sigma_n^2 %g against %g +- %g", estimate, expected_n, tolerance));

    // offset in steps of 2^-20 cycles per symbol, averaged over the polarizations in the design
    estimate = sum_offset / real'(Windows);
    tolerance = (4.0 * drift_deviation(sigma_p2, sigma_n2, beats) / $sqrt(real'(POLS * Windows))) /
        (2.0 * PI) * 2.0 ** 20 + 1.0;
    $display("%s %0.1f dB: offset %f steps estimated %f, tolerance %f", format.name(), snr_db,
             offset * 2.0 ** 20, estimate, tolerance);
    check(magnitude(estimate - offset * 2.0 ** 20) <= tolerance, $sformatf(
          "offset %f against %f +- %f", estimate, offset * 2.0 ** 20, tolerance));
  endtask

  // Each carrier phase psi is within PSI_STEPS steps of the exact angle (the
  // input shift and the CORDIC), so an increment is within twice that. The
  // variance bound is that of check_phase_var with this step, and the means
  // are floored to q/4.
  localparam real PSI_STEPS = 6.0;

  function automatic real variance_bound(real mean, real variance, real step);
    real q;
    q = 2.0 ** -16;
    if (variance < 0.0) variance = 0.0;
    return 2.0 * step * $sqrt(variance) + step * step + (magnitude(mean) + step) * q / 2.0 +
        q * q / 8.0;
  endfunction

  // Symbols that are exactly 0: whole beats, one run longer than the history
  // and one at the end of a window, and single zeros in lanes 0 and 1. No
  // phase sample may come from their angles.
  task automatic zero_case();
    localparam int Windows = 2;
    real sigma_p2;
    real sigma_n2;
    real drift;
    int  beats;
    int  first_result;
    modulation = MOD_QPSK;
    sigma_p2 = 1.0e-4;
    sigma_n2 = 10.0 ** (-2.5);
    drift = 2.0 * PI * 1.0e-4;
    window_log2 = (LANE_W + 9 > 15) ? 15 : LANE_W + 9;
    cfg.window_log2 = 4'(window_log2);
    beats = (1 << window_log2) / LANES;
    for (int pol = 0; pol < POLS; pol++) begin
      channel_phase[pol] = 0.3 + pol;
      slip_turns[pol] = 0;
      slip_report_at[pol] = -1;
    end
    slip_beats = 0;
    channel_beat = 0;
    zero_run_start[0] = beats + beats / 3;
    zero_run_length[0] = HISTORY + 8;
    zero_run_start[1] = 2 * beats - 12;
    zero_run_length[1] = 12;
    zero_symbols = 1'b1;

    first_result = phase_results.size() + 2;
    sigma_n_expected.delete();
    residual_mean.delete();
    residual_variance.delete();
    residual_counts.delete();
    increment_mean.delete();
    increment_variance.delete();
    increment_counts.delete();
    send_channel_beat(sigma_p2, sigma_n2, drift, 1'b1, 1'b1);
    for (int beat = 1; beat < (Windows + 1) * beats; beat++) begin
      send_channel_beat(sigma_p2, sigma_n2, drift, 1'b0, beat % (32 / LANES > 0 ? 32 / LANES : 1) == 0);
    end
    send_idle(IDLE_GAP);
    zero_symbols = 1'b0;
    expect_drained("zero symbols");
    check(phase_results.size() == first_result + Windows - 1, $sformatf(
          "%0d updates in the zero case", phase_results.size() - first_result + 2));
    check(increment_counts.size() == Windows + 1, $sformatf(
          "%0d windows modelled in the zero case", increment_counts.size()));
    if (phase_results.size() < first_result + Windows - 1 || increment_counts.size() < Windows + 1)
      return;

    for (int window = 1; window <= Windows; window++) begin
      phase_result_t result;
      real offset_sum;
      real offset_tolerance;
      result = phase_results[first_result+window-2];
      offset_sum = 0.0;
      offset_tolerance = 0.0;
      for (int pol = 0; pol < POLS; pol++) begin
        real step;
        real exact;
        real tolerance;
        real mean[2];
        real variance[2];
        string what;
        what = $sformatf("zero case window %0d pol %0d", window, pol);

        // phi: zero symbols of the sample lane left out
        check_phase_var(result.phase_var[pol], residual_mean[window][pol],
                        residual_variance[window][pol], what);
        check(result.residual_count[pol] == residual_counts[window][pol], $sformatf(
              "%s keeps %0d phi samples, expected %0d", what, result.residual_count[pol],
              residual_counts[window][pol]));
        check(residual_counts[window][pol] < beats - 8, $sformatf(
              "%s: only %0d phi samples left out", what, beats - residual_counts[window][pol]));

        // increments: zero psi now or 256 symbols earlier left out
        check(result.increment_count[pol] == increment_counts[window][pol], $sformatf(
              "%s keeps %0d increments, expected %0d", what, result.increment_count[pol],
              increment_counts[window][pol]));
        check(increment_counts[window][pol] < beats - 16, $sformatf(
              "%s: only %0d increments left out", what, beats - increment_counts[window][pol]));

        step = 2.0 * PSI_STEPS * 2.0 ** -16;
        for (int lag = 0; lag < 2; lag++) begin
          mean[lag] = increment_mean[window][pol][lag];
          variance[lag] = increment_variance[window][pol][lag];
        end
        exact = variance[1] - variance[0];
        if (exact < 0.0) exact = 0.0;
        exact = exact / 256.0 * 4.0 * PI * PI * 2.0 ** 24;
        tolerance = (variance_bound(mean[0], variance[0], step) +
                     variance_bound(mean[1], variance[1], step)) / 256.0 * 4.0 * PI * PI * 2.0 ** 24 +
            magnitude(40426.0 / 1024.0 / (4.0 * PI * PI) - 1.0) * exact + 2.0;
        $display("  %s sigma_p %0d, expected %f +- %f", what, result.sigma_p[pol], exact, tolerance);
        check(magnitude(real'(result.sigma_p[pol]) - exact) <= tolerance, $sformatf(
              "%s sigma_p %0d, expected %f +- %f", what, result.sigma_p[pol], exact, tolerance));

        offset_sum += (mean[1] - mean[0]) / 256.0 * 2.0 ** 20;
        offset_tolerance += (2.0 * step + 2.0 ** -17) / 256.0 * 2.0 ** 20 + 1.0;
      end

      // drift of both polarizations, as their mean in residual_offset
      offset_sum /= real'(POLS);
      offset_tolerance = offset_tolerance / real'(POLS) + 1.0;
      $display("  zero case window %0d offset %0d, expected %f +- %f", window, result.offset,
               offset_sum, offset_tolerance);
      check(magnitude(real'(result.offset) - offset_sum) <= offset_tolerance, $sformatf(
            "zero case window %0d offset %0d, expected %f +- %f", window, result.offset, offset_sum,
            offset_tolerance));
    end
  endtask

  // The reference sum of a window longer than the monitor allows carries into
  // its high half, which the monitor's own windows never reach.
  task automatic long_window_case();
    localparam int Beats = 9500;
    longint unsigned error_total;
    longint unsigned reference_total;
    bit seen;
    modulation = MOD_QAM16;
    error_total = 0;
    reference_total = 0;
    for (int beat = 0; beat < Beats; beat++) begin
      @(negedge clk);
      meta = META_IDLE;
      accum_valid = 1'b1;
      accum_first = beat == 0;
      accum_last = beat == Beats - 1;
      for (int lane = 0; lane < LANES; lane++) begin
        decision_t corner;
        longint er;
        longint ei;
        corner = decision_t'(4'b1010 | 4'($urandom_range(0, 1)) | (4'($urandom_range(0, 1)) << 2));
        decision[0][lane] = corner;
        z[0][lane].re = clip(real'(point_re(corner) + $urandom_range(0, 60) - 30));
        z[0][lane].im = clip(real'(point_im(corner) + $urandom_range(0, 60) - 30));
        er = longint'(z[0][lane].re) - longint'(point_re(corner));
        ei = longint'(z[0][lane].im) - longint'(point_im(corner));
        error_total += $unsigned(er * er + ei * ei);
        reference_total += 2 * QAM16_OUTER * QAM16_OUTER;
      end
    end
    @(negedge clk);
    accum_valid = 1'b0;
    accum_first = 1'b0;
    accum_last = 1'b0;
    seen = 1'b0;
    repeat (20) begin
      @(negedge clk);
      if (accum_done) begin
        seen = 1'b1;
        check(accum_reference_sum == 40'(reference_total), $sformatf(
              "long window reference sum %0d, expected %0d", accum_reference_sum, reference_total));
        check(accum_error_sum == 40'(error_total), $sformatf(
              "long window error sum %0d, expected %0d", accum_error_sum, error_total));
      end
    end
    check(seen, "long window never closed");
    check(reference_total >= 64'd1 << 32, "long window stayed below 2^32");
  endtask

  // Symbols and decisions drawn over their whole range give error powers
  // that use every bit of the lane sums, which the windows above leave low.
  task automatic full_range_case(modulation_e format);
    localparam int Beats = 64;
    longint unsigned error_total;
    longint unsigned reference_total;
    bit seen;
    modulation = format;
    error_total = 0;
    reference_total = 0;
    for (int beat = 0; beat < Beats; beat++) begin
      @(negedge clk);
      meta = META_IDLE;
      accum_valid = 1'b1;
      accum_first = beat == 0;
      accum_last = beat == Beats - 1;
      for (int lane = 0; lane < LANES; lane++) begin
        decision_t decided;
        longint er;
        longint ei;
        decided = decision_t'($urandom());
        decision[0][lane] = decided;
        z[0][lane].re = SYM_W'($urandom());
        z[0][lane].im = SYM_W'($urandom());
        if (beat % 4 == 0) begin
          z[0][lane].re = SYM_W'(point_re(decided) < 0 ? SYM_MAX : SYM_MIN);
          z[0][lane].im = SYM_W'(point_im(decided) < 0 ? SYM_MAX : SYM_MIN);
        end
        er = longint'(z[0][lane].re) - longint'(point_re(decided));
        ei = longint'(z[0][lane].im) - longint'(point_im(decided));
        error_total += $unsigned(er * er + ei * ei);
        reference_total += $unsigned(
            longint'(point_re(
                decided
            )) * longint'(point_re(
                decided
            )) + longint'(point_im(
                decided
            )) * longint'(point_im(
                decided
            ))
        );
      end
    end
    @(negedge clk);
    accum_valid = 1'b0;
    accum_first = 1'b0;
    accum_last = 1'b0;
    seen = 1'b0;
    repeat (20) begin
      @(negedge clk);
      if (accum_done) begin
        seen = 1'b1;
        check(accum_reference_sum == 40'(reference_total), $sformatf(
              "%s full range reference sum %0d, expected %0d",
              format.name(),
              accum_reference_sum,
              reference_total
              ));
        check(
            accum_error_sum == 40'(error_total), $sformatf(
            "%s full range error sum %0d, expected %0d", format.name(), accum_error_sum, error_total
            ));
      end
    end
    check(seen, "full range window never closed");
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
    window_log2 = LANE_W + 4;
    cfg.window_log2 = 4'(window_log2);
    modulation = MOD_QPSK;
    meta = META_IDLE;
    z = '0;
    decision = '0;
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        phasor[pol][lane].re = PHASOR_W'(PHASOR_ONE);
        phasor[pol][lane].im = '0;
      end
    end
    cpr_window = WINDOW_W'(10);
    cfg.snr_low = '0;
    cfg.phase_var_high = 16'hFFFF;
    accum_valid = 1'b0;
    accum_first = 1'b0;
    accum_last = 1'b0;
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
    window_log2 = LANE_W + 2;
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
    window_log2 = LANE_W + 3;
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

    // phase statistics against the channel, both signs of offset
    phase_case(MOD_QPSK, 20.0, 1.0e-3, 1.0e-4);
    cpr_window = WINDOW_W'(20);
    phase_case(MOD_QAM16, 15.0, 1.0e-4, -2.0e-4);
    cpr_window = WINDOW_W'(10);

    // no offset, so the drifts of the two polarizations differ in sign
    phase_case(MOD_QPSK, 20.0, 1.0e-4, 0.0);

    // every pilot in lane 0, the lane of the samples
    phase_case(MOD_QAM16, 20.0, 1.0e-3, 1.0e-4, 1'b1);

    // quarter-turn slips reported by the slip unit, several in every window
    phase_case(MOD_QAM16, 15.0, 1.0e-4, 1.0e-4, 1'b1, 4000);
    phase_case(MOD_QPSK, 15.0, 1.0e-3, -1.0e-4, 1'b0, 6000);

    // superframes starting at lane 1, so that lanes 0 and 1 hold preamble
    // symbols, or the last preamble symbol and the first pilot, in one or
    // more beats of every superframe
    phase_case(MOD_QAM16, 20.0, 1.0e-4, 1.0e-4, 1'b0, 0, SUPERFRAME - 1);

    // symbols of exactly 0, whose angles give no phase sample
    zero_case();

    // threshold events, one of each per update
    snr_low_events = 0;
    phase_high_events = 0;
    cfg.snr_low = 16'hFFFF;
    cfg.phase_var_high = '0;
    pattern = 2;
    noise_sd = 20.0;
    window_log2 = LANE_W + 6;
    cfg.window_log2 = 4'(window_log2);
    send_window();
    expect_drained("threshold window");
    check(snr_low_events == 1 && phase_high_events == 1, $sformatf(
          "threshold events %0d snr low, %0d phase high", snr_low_events, phase_high_events));
    cfg.snr_low = '0;
    cfg.phase_var_high = 16'hFFFF;
    send_window();
    expect_drained("threshold window off");
    check(snr_low_events == 1 && phase_high_events == 1, "threshold events with limits off");

    // accumulator past 2^32
    long_window_case();
    full_range_case(MOD_QPSK);
    full_range_case(MOD_QAM16);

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

    // windows of 64 beats back to back, shorter than the sequence; each update
    // must hold the results of one window, sigma_n included
    window_log2 = LANE_W + 6;
    cfg.window_log2 = 4'(window_log2);
    windows_closed = 0;
    updates = 0;
    skipped = 0;
    repeat (64 * 64) send_beat();
    send_idle(IDLE_GAP);
    check(updates >= 3 && updates < windows_closed, $sformatf(
          "64-beat windows: %0d updates from %0d windows", updates, windows_closed));
    $display("64-beat windows: %0d updates from %0d windows, %0d skipped", updates, windows_closed,
             skipped);
    expected.delete();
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
