// lock windows of the timing loop with a directed error input
module tb_ted_lock;

  import mkb_pkg::*;

  localparam int unsigned LEVELS = $clog2(SAMPLES);
  localparam int unsigned FILTER_SHIFT = 11 - LEVELS;
  localparam int unsigned ERROR_W = 2 * SAMPLE_W + 2 + LEVELS;
  localparam int unsigned CONTRAST_W = 2 * SAMPLE_W + 3 + LEVELS;
  localparam int unsigned WINDOW = 512;
  localparam int unsigned ERROR_LIMIT = 100;

  // One beat with e >> n at twice the limit takes |F| to twice its threshold.
  // F then decays by 1 - 2^-f per beat and is back under the threshold after
  // about 0.7·2^f beats, at most 180, well inside the rest of the window.
  localparam longint SPIKE = longint'(2 * ERROR_LIMIT) << (FILTER_SHIFT + LEVELS);
  localparam int unsigned SPIKE_BEAT = 16;

  logic clk;
  logic rst_n;
  logic valid;
  logic restart;
  logic signed [ERROR_W-1:0] error;
  logic signed [CONTRAST_W-1:0] contrast;
  ted_cfg_t cfg;
  logic signed [FREQ_W-1:0] freq_word;
  logic locked;

  initial clk = 1'b0;
  always #5 clk = !clk;

  mkb_ted_loop u_loop (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .srst_i     (1'b0),
      .enable_i   (1'b1),
      .valid_i    (valid),
      .restart_i  (restart),
      .error_i    (error),
      .contrast_i (contrast),
      .cfg_i      (cfg),
      .freq_word_o(freq_word),
      .locked_o   (locked)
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

  // one window of valid beats, with an optional spike at SPIKE_BEAT
  task automatic window(bit spike);
    for (int beat = 0; beat < WINDOW; beat++) begin
      valid   <= 1'b1;
      restart <= 1'b0;
      error   <= spike && beat == SPIKE_BEAT ? ERROR_W'(SPIKE) : '0;
      @(posedge clk);
    end
    valid <= 1'b0;
    error <= '0;
    // the window's result reaches locked a few clocks after its last beat
    repeat (16) @(posedge clk);
  endtask

  initial begin
    rst_n = 1'b0;
    valid = 1'b0;
    restart = 1'b0;
    error = '0;
    contrast = '0;
    cfg = '0;
    // slow gains and a wide drift limit, so only the error filter decides
    cfg.kp_shift = 4'd15;
    cfg.ki_shift = 5'd31;
    cfg.lock_error_limit = 16'(ERROR_LIMIT);
    cfg.lock_drift_limit = 16'hFFFF;
    cfg.lock_window = 16'(WINDOW);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // first window starts at a restart beat
    valid   <= 1'b1;
    restart <= 1'b1;
    @(posedge clk);
    restart <= 1'b0;
    for (int beat = 1; beat < WINDOW; beat++) @(posedge clk);
    valid <= 1'b0;
    repeat (16) @(posedge clk);
    check(locked, "quiet first window: locked");

    window(1'b0);
    check(locked, "quiet window: locked");

    // a beat out of limits early in the window clears lock at its end, though
    // the filter is back within limits by then
    window(1'b1);
    check(!locked, "window with one beat out of limits: not locked");

    window(1'b0);
    check(locked, "quiet window after it: locked again");

    if (errors == 0) $display("PASS tb_ted_lock: %0d checks", checks);
    else $display("FAIL tb_ted_lock: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
