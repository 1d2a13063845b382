module tb_timing_loop;
  import mkb_pkg::*;

  localparam int PLL_DELAY = 8;
  localparam int SPAN = 16;
  localparam int NSYM = 1 << 16;
  localparam real PI = 3.141592653589793;

  // ingress settings at the reset values of the build
  localparam mkb_regs_pkg::word_t LOOP_RESET = mkb_regs_pkg::setting_reset(mkb_regs_pkg::SET_INGRESS_LOOP);
  localparam mkb_regs_pkg::word_t AGC_RESET = mkb_regs_pkg::setting_reset(mkb_regs_pkg::SET_INGRESS_AGC);
  localparam mkb_regs_pkg::word_t LOS_RESET = mkb_regs_pkg::setting_reset(mkb_regs_pkg::SET_INGRESS_LOS);

  logic clk = 0;
  logic rst_n = 0;
  logic srst = 0, valid = 0, enable = 0;
  adc_rail_t xi, xq, yi, yq;
  ingress_cfg_t icfg;
  ted_cfg_t tcfg;
  acq_cmd_t cmd;
  meta_t meta;
  sample_beat_t sample;
  ingress_status_t istatus;
  logic signed [FREQ_W-1:0] word;
  ted_status_t tstatus;

  real sym_re[2][NSYM];
  real sym_im[2][NSYM];
  real t_now, ppm, tau0, beta, rms, noise, lag, follow, rate_word, carrier, step;
  logic signed [FREQ_W-1:0] word_hist[PLL_DELAY+1];
  int beats, fout, kp, ki, seed, points, step_beat;
  string path_log;

  always #1 clk = ~clk;

  mkb_ingress u_ingress (
      .clk_i(clk),
      .rst_ni(rst_n),
      .srst_i(srst),
      .adc_valid_i(valid),
      .adc_xi_i(xi),
      .adc_xq_i(xq),
      .adc_yi_i(yi),
      .adc_yq_i(yq),
      .cfg_i(icfg),
      .cmd_i(cmd),
      .meta_o(meta),
      .sample_o(sample),
      .status_o(istatus)
  );

  mkb_ted u_ted (
      .clk_i(clk),
      .rst_ni(rst_n),
      .srst_i(srst),
      .meta_i(meta),
      .sample_i(sample),
      .cfg_i(tcfg),
      .enable_i(enable),
      .freq_word_o(word),
      .status_o(tstatus)
  );

  function automatic real rc(real t);
    real den, s;
    if (t < 1e-9 && t > -1e-9) return 1.0;
    den = 1.0 - (2.0 * beta * t) ** 2;
    s   = $sin(PI * t) / (PI * t);
    if (den < 1e-9 && den > -1e-9) return PI / 4.0 * $sin(PI / (2.0 * beta)) / (PI / (2.0 * beta));
    return s * $cos(PI * beta * t) / den;
  endfunction

  function automatic int adc(real v);
    int q;
    q = $rtoi(v + (v >= 0 ? 0.5 : -0.5));
    if (q > 127) q = 127;
    if (q < -128) q = -128;
    return q;
  endfunction

  function automatic real gauss();
    real u1, u2;
    u1 = ($urandom % 1000000 + 1) / 1000001.0;
    u2 = ($urandom % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // sample the two polarizations at symbol time t
  task automatic sample_at(input real t, output real re[2], output real im[2]);
    int  k0;
    real h;
    k0 = $rtoi(t);
    for (int p = 0; p < 2; p++) begin
      re[p] = 0.0;
      im[p] = 0.0;
    end
    for (int k = k0 - SPAN; k <= k0 + SPAN; k++) begin
      h = rc(t - k);
      for (int p = 0; p < 2; p++) begin
        re[p] += sym_re[p][k%NSYM] * h;
        im[p] += sym_im[p][k%NSYM] * h;
      end
    end
  endtask

  // carrier offset of the given cycles per symbol
  task automatic rotate(input real t, inout real re[2], inout real im[2]);
    real c, s, x;
    c = $cos(2.0 * PI * carrier * t);
    s = $sin(2.0 * PI * carrier * t);
    for (int p = 0; p < 2; p++) begin
      x     = re[p] * c - im[p] * s;
      im[p] = re[p] * s + im[p] * c;
      re[p] = x;
    end
  endtask

  initial begin
    real re[2], im[2];
    real rate;
    // One draw per symbol. The simulator gave both rails and both polarizations the same value
    // when each took its own draw, which made I and Q identical.
    logic [31:0] draw;
    if (!$value$plusargs("ppm=%f", ppm)) ppm = 0.0;
    if (!$value$plusargs("tau=%f", tau0)) tau0 = 0.3;
    if (!$value$plusargs("beta=%f", beta)) beta = 0.2;
    if (!$value$plusargs("beats=%d", beats)) beats = 4000;
    if (!$value$plusargs("kp=%d", kp)) kp = -1;
    if (!$value$plusargs("ki=%d", ki)) ki = -1;
    if (!$value$plusargs("noise=%f", noise)) noise = 0.0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pll_lag=%f", lag)) lag = 0.0;
    if (!$value$plusargs("carrier=%f", carrier)) carrier = 0.0;
    if (!$value$plusargs("points=%d", points)) points = 4;
    if (!$value$plusargs("step=%f", step)) step = 0.0;
    if (!$value$plusargs("step_beat=%d", step_beat)) step_beat = -1;
    follow = lag > 0.0 ? 1.0 - $exp(-1.0 / lag) : 1.0;
    rate_word = 0.0;
    void'($urandom(seed));
    rms = 40.0;
    if (!$value$plusargs("log=%s", path_log)) path_log = "loop.txt";
    fout = $fopen(path_log, "w");
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < NSYM; k++) begin
        draw = $urandom;
        if (points == 16) begin
          sym_re[p][k] = ($itor(draw[1:0]) * 2.0 - 3.0) / $sqrt(10.0);
          sym_im[p][k] = ($itor(draw[3:2]) * 2.0 - 3.0) / $sqrt(10.0);
        end else begin
          sym_re[p][k] = draw[0] ? 0.7071 : -0.7071;
          sym_im[p][k] = draw[1] ? 0.7071 : -0.7071;
        end
      end
    end
    icfg = '0;
    icfg.dc_leak_shift = LOOP_RESET[3:0];
    icfg.iq_step_shift = LOOP_RESET[11:8];
    icfg.agc_step_shift = LOOP_RESET[19:16];
    icfg.agc_target = AGC_RESET[15:0];
    icfg.los_threshold = LOS_RESET[15:0];
    icfg.los_window_shift = LOS_RESET[19:16];
    icfg.los_set_windows = LOS_RESET[23:20];
    icfg.los_clear_windows = LOS_RESET[27:24];
    tcfg.kp_shift = LANES == 4 ? 4'd4 : LANES == 16 ? 4'd7 : 4'd11;
    tcfg.ki_shift = LANES == 4 ? 5'd13 : LANES == 16 ? 5'd15 : 5'd19;
    if (kp >= 0) tcfg.kp_shift = 4'(kp);
    if (ki >= 0) tcfg.ki_shift = 5'(ki);
    tcfg.lock_error_limit = 16'd2048;
    tcfg.lock_drift_limit = LANES == 4 ? 16'd16384 : LANES == 16 ? 16'd8192 : 16'd2048;
    tcfg.lock_window = LANES == 4 ? 16'd1024 : LANES == 16 ? 16'd512 : 16'd256;
    cmd = '0;
    for (int k = 0; k <= PLL_DELAY; k++) word_hist[k] = '0;
    t_now = 100.0 + tau0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    for (int b = 0; b < beats; b++) begin
      @(negedge clk);
      // the word sampled at the edge eight clocks back sets this beat's rate, through the lag
      rate_word += follow * ($itor(word_hist[PLL_DELAY-1]) - rate_word);
      rate   = (1.0 + ppm * 1e-6) / (1.0 + rate_word * (2.0 ** -32));
      if (b == step_beat) t_now += step;
      valid  = 1;
      enable = b >= 200;
      // strobe offset of ADC sample 0 of this beat against the nearest symbol
      $fwrite(fout, "%0d %f %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", b, t_now - $floor(t_now + 0.5),
              word, tstatus.locked, istatus.los, u_ted.u_loop.integ_q, u_ted.u_loop.filter_q,
              u_ted.u_loop.contrast_q, u_ingress.g_pol[0].u_loops.cross_acc_q,
              u_ingress.g_pol[0].u_loops.balance_acc_q, u_ingress.g_pol[0].u_loops.gain_acc_q);
      for (int j = 0; j < SAMPLES; j++) begin
        sample_at(t_now, re, im);
        if (carrier != 0.0) rotate(t_now, re, im);
        xi[j] = ADC_W'(adc(rms * re[0] + noise * gauss()));
        xq[j] = ADC_W'(adc(rms * im[0] + noise * gauss()));
        yi[j] = ADC_W'(adc(rms * re[1] + noise * gauss()));
        yq[j] = ADC_W'(adc(rms * im[1] + noise * gauss()));
        t_now += 0.5 * rate;
      end
    end
    $fclose(fout);
    $finish;
  end

  // word history as the PLL samples it
  always @(posedge clk) begin
    for (int k = PLL_DELAY; k > 0; k--) word_hist[k] <= word_hist[k-1];
    word_hist[0] <= word;
  end
endmodule
