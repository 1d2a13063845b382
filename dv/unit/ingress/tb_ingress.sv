module tb_ingress;
  import mkb_pkg::*;

  logic clk = 0;
  logic rst_n = 0;
  logic srst, valid, enable;
  adc_rail_t xi, xq, yi, yq;
  ingress_cfg_t icfg;
  ted_cfg_t tcfg;
  acq_cmd_t cmd;
  meta_t meta;
  sample_beat_t sample;
  ingress_status_t istatus;
  logic signed [FREQ_W-1:0] word;
  ted_status_t tstatus;
  int fin, fout, fcfg, r, cycle;
  int v[23];
  string path_in, path_out, path_cfg;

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

  initial begin
    if (!$value$plusargs("in=%s", path_in)) path_in = "stim.txt";
    if (!$value$plusargs("out=%s", path_out)) path_out = "dut.txt";
    if (!$value$plusargs("cfg=%s", path_cfg)) path_cfg = "cfg.txt";
    fcfg = $fopen(path_cfg, "r");
    for (int i = 0; i < 23; i++) r = $fscanf(fcfg, "%d", v[i]);
    icfg.int_delay_xi = 5'(v[0]);
    icfg.int_delay_xq = 5'(v[1]);
    icfg.int_delay_yi = 5'(v[2]);
    icfg.int_delay_yq = 5'(v[3]);
    icfg.frac_xi = 8'(v[4]);
    icfg.frac_xq = 8'(v[5]);
    icfg.frac_yi = 8'(v[6]);
    icfg.frac_yq = 8'(v[7]);
    icfg.dc_leak_shift = 4'(v[8]);
    icfg.iq_step_shift = 4'(v[9]);
    icfg.agc_step_shift = 4'(v[10]);
    icfg.agc_target = 16'(v[11]);
    icfg.los_threshold = 16'(v[12]);
    tcfg.kp_shift = 4'(v[13]);
    tcfg.ki_shift = 5'(v[14]);
    tcfg.lock_error_limit = 16'(v[15]);
    tcfg.lock_drift_limit = 16'(v[16]);
    tcfg.lock_window = 16'(v[17]);
    icfg.los_window_shift = 4'(v[18]);
    icfg.los_set_windows = 4'(v[19]);
    icfg.los_clear_windows = 4'(v[20]);
    cmd = '0;
    srst = 0;
    valid = 0;
    enable = 0;
    xi = '0;
    xq = '0;
    yi = '0;
    yq = '0;
    fin = $fopen(path_in, "r");
    fout = $fopen(path_out, "w");
    repeat (3) @(negedge clk);
    rst_n = 1;
    cycle = 0;
    forever begin
      @(negedge clk);
      $fwrite(fout, "%0d %0d %0d %0d %h %h %0d %0d %0d %0d %0d\n", meta.valid, meta.restart,
              meta.stop, meta.tag, sample[0], sample[1], istatus.los, istatus.power_x,
              istatus.power_y, word, tstatus.locked);
      r = $fscanf(fin, "%d %d %d %d %d %d %d %h %h %h %h", v[0], v[1], v[2], v[3], v[4], v[5], v[6],
                  xi, xq, yi, yq);
      if (r != 11) begin
        $fclose(fout);
        $finish;
      end
      srst = v[0][0];
      valid = v[1][0];
      enable = v[2][0];
      cmd.dc_freeze = v[3][0];
      cmd.iq_freeze = v[4][0];
      cmd.agc_freeze = v[5][0];
      cmd.ingress_restart = v[6][0];
      cycle++;
    end
  end
endmodule
