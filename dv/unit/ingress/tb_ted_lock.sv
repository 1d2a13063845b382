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

  // The spike reaches the lock flag six clocks after it is on the input (p1
  // to p6), so the flag must be low two clocks after that.
  localparam int unsigned DROP_BEAT = SPIKE_BEAT + 8;

  // The last beat out of limits is at most SPIKE_BEAT + 180, so a full
  // window of clean beats ends by beat 196 of the next window, and the flag
  // follows six clocks later. The window that was open at the spike would
  // only have ended at beat WINDOW.
  localparam int unsigned RELOCK_BEAT = 256;

  // Strobes held at the eye edge after a restart: C/2^f settles at -30, below
  // the floor of -25 (a quarter of the limit), and F/2^f at -10, so |F| < -C
  // all along. C passes the floor after about 2^f * ln 6 beats, and sixteen
  // beats later one pulse of 2^22 word steps starts, negative because F is,
  // on the next 2^(10 - n) beats. The proportional and integral terms stay
  // within a few word steps with the slow gains below.
  localparam longint EDGE_ERROR = -(longint'(10) << LEVELS);
  localparam longint EDGE_CONTRAST = -(longint'(30) << LEVELS);
  localparam int PULSE = 1 << 22;
  localparam int unsigned PULSE_BEATS = 1 << (10 - LEVELS);
  localparam int unsigned EDGE_BEATS = (4 << FILTER_SHIFT) + 256;

  // Then C/2^f settles at -10 and is back above the floor within 2^f / 2
  // beats, so only the hold keeps lock off for two windows. At +100 it
  // passes zero within 2^f / 8 beats, which ends the hold, and lock follows
  // one window later.
  localparam longint SHALLOW_CONTRAST = -(longint'(10) << LEVELS);
  localparam longint OPEN_CONTRAST = longint'(100) << LEVELS;
  localparam int unsigned SHALLOW_BEATS = 2 * WINDOW + (1 << FILTER_SHIFT);
  localparam int unsigned OPEN_BEATS = WINDOW + (1 << FILTER_SHIFT) / 8 + 32;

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

  // one window of valid beats, with an optional spike at SPIKE_BEAT, and the
  // lock flag checked at probe_beat
  task automatic window(bit spike, int probe_beat = -1, bit probe_locked = 1'b0, string what = "");
    for (int beat = 0; beat < WINDOW; beat++) begin
      valid   <= 1'b1;
      restart <= 1'b0;
      error   <= spike && beat == SPIKE_BEAT ? ERROR_W'(SPIKE) : '0;
      @(posedge clk);
      if (beat == probe_beat) check(locked == probe_locked, what);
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
    check(!locked, "quiet window opened by a restart: not locked");

    window(1'b0);
    check(locked, "quiet window after it: locked");

    window(1'b0);
    check(locked, "next quiet window: locked");

    // a beat out of limits clears lock at once and ends its window
    window(1'b1, DROP_BEAT, 1'b0, "beat out of limits: lock cleared at once");
    check(!locked, "window with one beat out of limits: not locked");

    // lock returns one window after the last beat out of limits
    window(1'b0, RELOCK_BEAT, 1'b1, "one window after the last beat out of limits: locked");
    check(locked, "quiet window after it: locked again");

    // hang-up pulse after a restart
    begin
      int unsigned pulse_beats = 0;
      int unsigned wrong_beats = 0;
      int unsigned locked_beats = 0;
      valid    <= 1'b1;
      restart  <= 1'b1;
      error    <= ERROR_W'(EDGE_ERROR);
      contrast <= CONTRAST_W'(EDGE_CONTRAST);
      @(posedge clk);
      restart <= 1'b0;
      for (int beat = 1; beat < EDGE_BEATS; beat++) begin
        @(posedge clk);
        if (freq_word < -(PULSE / 2)) pulse_beats++;
        if (freq_word > PULSE / 2) wrong_beats++;
        if (beat > 16 && locked) locked_beats++;
      end
      check(pulse_beats == PULSE_BEATS, $sformatf(
            "one negative pulse of %0d beats at the edge, got %0d", PULSE_BEATS, pulse_beats));
      check(wrong_beats == 0, "no positive pulse at the edge");
      check(locked_beats == 0, "no lock at the edge");

      contrast <= CONTRAST_W'(SHALLOW_CONTRAST);
      for (int beat = 0; beat < SHALLOW_BEATS; beat++) begin
        @(posedge clk);
        if (locked) locked_beats++;
      end
      check(locked_beats == 0, "no lock while the hold is set and C is above the floor");

      contrast <= CONTRAST_W'(OPEN_CONTRAST);
      for (int beat = 0; beat < OPEN_BEATS; beat++) begin
        @(posedge clk);
        if (beat == WINDOW / 2) check(!locked, "no lock half a window after the hold ends");
      end
      check(locked, "lock one window after the hold ends");
      valid <= 1'b0;
      repeat (16) @(posedge clk);
    end

    if (errors == 0) $display("PASS tb_ted_lock: %0d checks", checks);
    else $display("FAIL tb_ted_lock: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
