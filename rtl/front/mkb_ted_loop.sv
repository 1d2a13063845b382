`include "mkb_assert.svh"

module mkb_ted_loop
  import mkb_pkg::*;
#(
    localparam int unsigned LEVELS   = $clog2(SAMPLES),
    localparam int unsigned ERROR_W  = 2 * SAMPLE_W + 2 + LEVELS,
    localparam int unsigned CONTRAST_W = 2 * SAMPLE_W + 3 + LEVELS,
    localparam int unsigned INTEG_W  = 32,
    localparam int unsigned INTEG_FRAC = 8,
    localparam int unsigned PROP_SHIFT = 8,
    localparam int unsigned INC_SHIFT  = 16,
    localparam int unsigned PROP_W   = FREQ_W + 3,
    localparam int unsigned INC_W    = INTEG_W + 2,
    localparam int unsigned FILTER_W = 32,
    localparam int unsigned FILTER_LEAK = 11 - LEVELS,
    localparam int unsigned DRIFT_UNIT = 12,
    localparam int unsigned WINDOW_COUNT_W  = 16,
    localparam int unsigned ACQUIRE_BEATS = 1024,
    localparam int unsigned ACQUIRE_COUNT_W = $clog2(ACQUIRE_BEATS + 1),
    localparam int unsigned PROP_BOOST = 1,
    localparam int unsigned INC_BOOST = 2,
    localparam int unsigned KICK_SHIFT = 23,
    localparam int unsigned HANG_BEATS = 16,
    localparam int unsigned HANG_COUNT_W = $clog2(HANG_BEATS),
    localparam int unsigned PULSE_SHIFT = 22,
    localparam int unsigned PULSE_BEATS = 1 << (32 - PULSE_SHIFT - LEVELS),
    localparam int unsigned PULSE_COUNT_W = $clog2(PULSE_BEATS + 1)
) (
    input  logic                         clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         srst_i,
    input  logic                         enable_i,
    input  logic                         valid_i,
    input  logic                         restart_i,
    input  logic signed [   ERROR_W-1:0] error_i,
    input  logic signed [CONTRAST_W-1:0] contrast_i,
    input  ted_cfg_t                     cfg_i,
    output logic signed [    FREQ_W-1:0] freq_word_o,
    output logic                         locked_o
);

  localparam int unsigned PROP_FULL_W = ERROR_W + PROP_SHIFT + PROP_BOOST;
  localparam int unsigned INC_FULL_W = ERROR_W + INC_SHIFT + INC_BOOST;
  localparam logic signed [PROP_FULL_W-1:0] PROP_LIMIT = PROP_FULL_W'(64'sd1 <<< (FREQ_W + 1));
  localparam logic signed [INC_FULL_W-1:0] INC_LIMIT = INC_FULL_W'(64'sd1 <<< INTEG_W);
  localparam logic signed [INTEG_W-1:0] INTEG_MAX = {1'b0, {(INTEG_W - 1) {1'b1}}};
  localparam logic signed [INTEG_W-1:0] INTEG_MIN = {1'b1, {(INTEG_W - 1) {1'b0}}};
  localparam logic signed [FREQ_W-1:0] WORD_MAX = {1'b0, {(FREQ_W - 1) {1'b1}}};
  localparam logic signed [FREQ_W-1:0] WORD_MIN = {1'b1, {(FREQ_W - 1) {1'b0}}};

  localparam logic signed [FILTER_W-1:0] TERM_LIMIT = 1 <<< (2 * SAMPLE_W + 1);
  localparam logic signed [INTEG_W-1:0] KICK = INTEG_W'(64'sd1 <<< KICK_SHIFT);
  localparam logic signed [FREQ_W-1:0] PULSE = FREQ_W'(64'sd1 <<< PULSE_SHIFT);

  typedef struct packed {
    logic valid;
    logic restart;
    logic window_end;
    logic bad;
    logic opening;
  } window_token_t;

  typedef struct packed {
    logic valid;
    logic restart;
    logic window_end;
    logic bad;
    logic opening;
  } window_result_t;

  // acquisition state
  logic           [ACQUIRE_COUNT_W-1:0] acquire_count_q;
  logic                                 acquiring;
  logic                                 filter_negative_q;
  logic                                 slip_late;
  logic                                 slip_early;
  logic                                 kick_up_q;
  logic                                 kick_down_q;
  logic signed    [        INTEG_W-1:0] kick;
  logic                                 sign_known_q;

  // hang-up state
  logic           [   HANG_COUNT_W-1:0] hang_count_q;
  logic           [  PULSE_COUNT_W-1:0] pulse_count_q;
  logic                                 pulse_down_q;
  logic                                 hold_q;
  logic signed    [         FILTER_W:0] edge_sum;
  logic signed    [         FILTER_W:0] edge_diff;
  logic                                 near_edge;
  logic                                 hang_beat;
  logic                                 pulse_start;
  logic                                 hold_next;
  logic                                 hold_release;
  logic signed    [         FREQ_W-1:0] pulse;

  // stage valid and restart, p1 to p3
  logic           [                3:1] valid_q;
  logic           [                3:1] restart_q;

  // p1
  logic signed    [    PROP_FULL_W-1:0] prop_full;
  logic signed    [     INC_FULL_W-1:0] inc_full;
  logic signed    [         PROP_W-1:0] prop_q;
  logic signed    [          INC_W-1:0] inc_q;
  logic signed    [       FILTER_W-1:0] term_mean_q;
  logic signed    [       FILTER_W-1:0] contrast_mean_q;

  // p2
  logic signed    [         PROP_W-1:0] prop_s2;
  logic signed    [        INTEG_W-1:0] integ_q;
  logic signed    [        INTEG_W-1:0] integ_base;
  logic signed    [        INTEG_W+2:0] integ_next;
  logic signed    [       FILTER_W-1:0] filter_q;
  logic signed    [       FILTER_W-1:0] filter_base;
  logic signed    [       FILTER_W-1:0] contrast_q;
  logic signed    [       FILTER_W-1:0] contrast_base;

  // p3
  logic signed    [         PROP_W+1:0] word_next;
  logic signed    [        INTEG_W-1:0] integ_s3;
  logic                                 over_s3;
  logic signed    [       FILTER_W-1:0] error_limit;
  logic signed    [       FILTER_W-1:0] contrast_floor;

  // p4 window state
  logic           [ WINDOW_COUNT_W-1:0] count_q;
  logic signed    [        INTEG_W-1:0] start_q;
  logic                                 first;
  logic           [   WINDOW_COUNT_W:0] beats;
  logic           [   WINDOW_COUNT_W:0] window_len;
  logic signed    [        INTEG_W-1:0] start_value;
  logic                                 window_end;
  logic signed    [          INTEG_W:0] drift;
  logic signed    [          INTEG_W:0] drift_limit;
  logic                                 drift_over;
  logic                                 out_of_limits;
  logic                                 opening_q;
  logic                                 opening;
  window_token_t                        token_s4;

  // p5
  window_result_t                       result_s5;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      restart_q <= '0;
    end else if (srst_i) begin
      valid_q   <= '0;
      restart_q <= '0;
    end else begin
      valid_q   <= {valid_q[2:1], valid_i};
      restart_q <= {restart_q[2:1], restart_i};
    end
  end

  // The loop runs with twice the proportional and four times the integral gain
  // while it is unlocked during the first ACQUIRE_BEATS beats after the enable
  // or a restart. The count stops there, so a lock lost later in tracking
  // never brings the wide gains back.
  assign acquiring = !locked_o && acquire_count_q != ACQUIRE_COUNT_W'(ACQUIRE_BEATS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquire_count_q <= '0;
    end else if (srst_i || !enable_i) begin
      acquire_count_q <= '0;
    end else if (valid_i) begin
      if (restart_i) begin
        acquire_count_q <= ACQUIRE_COUNT_W'(1);
      end else if (acquire_count_q != ACQUIRE_COUNT_W'(ACQUIRE_BEATS)) begin
        acquire_count_q <= acquire_count_q + 1'b1;
      end
    end
  end

  // the error filter averages about 2,048 gardner terms in every build
  // p1: proportional term, integrator step and per-term error
  assign prop_full = (PROP_FULL_W'(error_i) <<< (acquiring ? PROP_SHIFT + PROP_BOOST : PROP_SHIFT))
      >>> cfg_i.kp_shift;
  assign inc_full = (INC_FULL_W'(error_i) <<< (acquiring ? INC_SHIFT + INC_BOOST : INC_SHIFT))
      >>> cfg_i.ki_shift;

  always_ff @(posedge clk_i) begin
    if (prop_full > PROP_LIMIT) begin
      prop_q <= PROP_W'(PROP_LIMIT);
    end else if (prop_full < -PROP_LIMIT) begin
      prop_q <= -PROP_W'(PROP_LIMIT);
    end else begin
      prop_q <= PROP_W'(prop_full);
    end
    if (inc_full > INC_LIMIT) begin
      inc_q <= INC_W'(INC_LIMIT);
    end else if (inc_full < -INC_LIMIT) begin
      inc_q <= -INC_W'(INC_LIMIT);
    end else begin
      inc_q <= INC_W'(inc_full);
    end
    term_mean_q <= FILTER_W'(error_i >>> LEVELS);
    contrast_mean_q <= FILTER_W'(contrast_i >>> LEVELS);
  end

  // p2: integrator and filtered error
  assign integ_base = restart_q[1] ? '0 : integ_q;
  assign kick = restart_q[1] ? '0 : kick_up_q ? KICK : kick_down_q ? -KICK : '0;
  assign integ_next = (INTEG_W + 3)'(integ_base) + (INTEG_W + 3)'(inc_q) + (INTEG_W + 3)'(kick);
  assign filter_base = restart_q[1] ? '0 : filter_q;
  assign contrast_base = restart_q[1] ? '0 : contrast_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integ_q    <= '0;
      filter_q   <= '0;
      contrast_q <= '0;
    end else if (srst_i || !enable_i) begin
      integ_q    <= '0;
      filter_q   <= '0;
      contrast_q <= '0;
    end else if (valid_q[1]) begin
      if (integ_next > (INTEG_W + 3)'(INTEG_MAX)) begin
        integ_q <= INTEG_MAX;
      end else if (integ_next < (INTEG_W + 3)'(INTEG_MIN)) begin
        integ_q <= INTEG_MIN;
      end else begin
        integ_q <= INTEG_W'(integ_next);
      end
      filter_q   <= filter_base - (filter_base >>> FILTER_LEAK) + term_mean_q;
      contrast_q <= contrast_base - (contrast_base >>> FILTER_LEAK) + contrast_mean_q;
    end
  end

  always_ff @(posedge clk_i) begin
    prop_s2 <= prop_q;
  end

  // A sign change of F while C is negative is a slip past the eye edge. While
  // acquiring, each slip steps the integrator by KICK towards the clock
  // offset that caused it, at the next integrator update, which pulls in
  // offsets that the loop alone would only reach after many slips. The first
  // beat after the enable is skipped, because F then leaves zero and has no
  // earlier sign, and so is every beat from a hang-up pulse until C is
  // positive again.
  assign slip_late = valid_q[2] && !restart_q[2] && acquiring && sign_known_q && !hold_q &&
      !pulse_start && contrast_q[FILTER_W-1] && !filter_negative_q && filter_q[FILTER_W-1];
  assign slip_early = valid_q[2] && !restart_q[2] && acquiring && sign_known_q && !hold_q &&
      !pulse_start && contrast_q[FILTER_W-1] && filter_negative_q && !filter_q[FILTER_W-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_negative_q <= 1'b0;
      sign_known_q      <= 1'b0;
      kick_up_q         <= 1'b0;
      kick_down_q       <= 1'b0;
    end else if (srst_i || !enable_i) begin
      filter_negative_q <= 1'b0;
      sign_known_q      <= 1'b0;
      kick_up_q         <= 1'b0;
      kick_down_q       <= 1'b0;
    end else if (valid_q[2]) begin
      filter_negative_q <= filter_q[FILTER_W-1];
      sign_known_q      <= 1'b1;
      kick_up_q         <= slip_late;
      kick_down_q       <= slip_early;
    end else if (valid_q[1]) begin
      kick_up_q   <= 1'b0;
      kick_down_q <= 1'b0;
    end
  end

  // Strobes held near the eye edge, where the detector has little gain, are moved by about
  // half a symbol with a pulse on the word. The pulse bypasses the integrator, so the slow climb
  // out of the edge does not wind it up. Lock and slips wait until C is positive again.
  assign edge_sum = (FILTER_W + 1)'(contrast_q) + (FILTER_W + 1)'(filter_q);
  assign edge_diff = (FILTER_W + 1)'(contrast_q) - (FILTER_W + 1)'(filter_q);
  assign near_edge = contrast_q <= contrast_floor && edge_sum[FILTER_W] && edge_diff[FILTER_W];
  assign hang_beat = acquiring && !hold_q && near_edge;
  assign pulse_start = valid_q[2] && !restart_q[2] && hang_beat &&
      hang_count_q == HANG_COUNT_W'(HANG_BEATS - 1);
  assign hold_release = pulse_count_q == '0 && !contrast_q[FILTER_W-1] && contrast_q != '0;
  assign hold_next = !restart_q[2] && (pulse_start || hold_q && !hold_release);
  assign pulse = restart_q[2] || pulse_count_q == '0 ? '0 : pulse_down_q ? -PULSE : PULSE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hang_count_q  <= '0;
      pulse_count_q <= '0;
      pulse_down_q  <= 1'b0;
      hold_q        <= 1'b0;
    end else if (srst_i || !enable_i) begin
      hang_count_q  <= '0;
      pulse_count_q <= '0;
      pulse_down_q  <= 1'b0;
      hold_q        <= 1'b0;
    end else if (valid_q[2]) begin
      hold_q <= hold_next;
      if (restart_q[2] || !hang_beat || pulse_start) begin
        hang_count_q <= '0;
      end else begin
        hang_count_q <= hang_count_q + 1'b1;
      end
      if (restart_q[2]) begin
        pulse_count_q <= '0;
      end else if (pulse_start) begin
        pulse_count_q <= PULSE_COUNT_W'(PULSE_BEATS);
        pulse_down_q  <= filter_q[FILTER_W-1];
      end else if (pulse_count_q != '0) begin
        pulse_count_q <= pulse_count_q - 1'b1;
      end
    end
  end

  // p3: frequency word and error limit check
  assign word_next = (PROP_W + 2)'(prop_s2) + (PROP_W + 2)'(integ_q >>> INTEG_FRAC) +
      (PROP_W + 2)'(pulse);
  assign error_limit = FILTER_W'({cfg_i.lock_error_limit, {FILTER_LEAK{1'b0}}});
  assign contrast_floor = -(error_limit >>> 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_word_o <= '0;
    end else if (srst_i || !enable_i) begin
      freq_word_o <= '0;
    end else if (valid_q[2]) begin
      if (word_next > (PROP_W + 2)'(WORD_MAX)) begin
        freq_word_o <= WORD_MAX;
      end else if (word_next < (PROP_W + 2)'(WORD_MIN)) begin
        freq_word_o <= WORD_MIN;
      end else begin
        freq_word_o <= FREQ_W'(word_next);
      end
    end
  end

  // a slip drives the contrast towards its negative peak, while noise on a fast i/q loop can take
  // it a little below zero in lock, so the floor sits at a quarter of the error limit
  always_ff @(posedge clk_i) begin
    over_s3  <= filter_q >= error_limit || filter_q <= -error_limit ||
        contrast_q <= contrast_floor || hold_next;
    integ_s3 <= integ_q;
  end

  // p4: lock windows
  // A beat out of limits ends its window at once, so lock comes one window
  // after the last such beat rather than at the end of the next full window.
  // The integrator is checked against the window start at every beat, because
  // a loop that rings can leave and come back to it within one window.
  assign first = restart_q[3] || count_q == '0;
  assign beats = first ? (WINDOW_COUNT_W + 1)'(1) : (WINDOW_COUNT_W + 1)'(count_q) + 1'b1;
  assign window_len = cfg_i.lock_window == '0 ? (WINDOW_COUNT_W + 1)'(1) : (WINDOW_COUNT_W + 1)'(cfg_i.lock_window);
  assign start_value = restart_q[3] ? '0 : start_q;
  assign drift = (INTEG_W + 1)'(integ_s3) - (INTEG_W + 1)'(start_value);
  assign drift_limit = (INTEG_W + 1)'({cfg_i.lock_drift_limit, {DRIFT_UNIT{1'b0}}});
  assign drift_over = drift >= drift_limit || drift <= -drift_limit;
  assign out_of_limits = over_s3 || drift_over;
  assign window_end = out_of_limits || beats >= window_len;

  // The window that opens at the enable or a restart never sets lock, because
  // the loop can pass through the limits slowly while it still settles.
  assign opening = restart_q[3] || opening_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      start_q   <= '0;
      opening_q <= 1'b1;
      token_s4  <= '0;
    end else if (srst_i || !enable_i) begin
      count_q   <= '0;
      start_q   <= '0;
      opening_q <= 1'b1;
      token_s4  <= '0;
    end else begin
      token_s4 <= '0;
      if (valid_q[3]) begin
        token_s4.valid   <= 1'b1;
        token_s4.restart <= restart_q[3];
        token_s4.bad     <= out_of_limits;
        token_s4.opening <= opening;
        if (window_end) begin
          token_s4.window_end <= 1'b1;
          count_q <= '0;
          start_q <= integ_s3;
          opening_q <= 1'b0;
        end else begin
          count_q   <= WINDOW_COUNT_W'(beats);
          start_q   <= start_value;
          opening_q <= opening;
        end
      end
    end
  end

  // p5: kept so the lock flag follows its window at the stated latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_s5 <= '0;
    end else if (srst_i || !enable_i) begin
      result_s5 <= '0;
    end else begin
      result_s5.valid      <= token_s4.valid;
      result_s5.restart    <= token_s4.restart;
      result_s5.window_end <= token_s4.window_end;
      result_s5.bad        <= token_s4.bad;
      result_s5.opening    <= token_s4.opening;
    end
  end

  // p6: lock flag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_o <= 1'b0;
    end else if (srst_i || !enable_i) begin
      locked_o <= 1'b0;
    end else if (result_s5.valid) begin
      if (result_s5.window_end) begin
        locked_o <= !result_s5.bad && !result_s5.opening;
      end else if (result_s5.restart) begin
        locked_o <= 1'b0;
      end
    end
  end

  `MKB_ASSERT(a_count_below_window, count_q == '0 || (WINDOW_COUNT_W + 1)'(count_q) < window_len,
              clk_i, rst_ni)
  `MKB_ASSERT(a_disabled_clear, !enable_i |=> integ_q == '0 && freq_word_o == '0 && !locked_o,
              clk_i, rst_ni)
  `MKB_ASSERT(a_filter_range, !valid_q[1] || term_mean_q < TERM_LIMIT && term_mean_q > -TERM_LIMIT,
              clk_i, rst_ni)
  `MKB_ASSERT(a_contrast_range,
              !valid_q[1] || contrast_mean_q < TERM_LIMIT && contrast_mean_q > -TERM_LIMIT, clk_i,
              rst_ni)
  `MKB_ASSERT(a_bad_beat_ends_window, !token_s4.bad || token_s4.window_end, clk_i, rst_ni)
  `MKB_ASSERT(a_bad_beat_unlocks, result_s5.valid && result_s5.bad |=> !locked_o, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(a_kick_both_ways, kick_up_q && kick_down_q, clk_i, rst_ni)
  `MKB_ASSERT(a_kick_only_acquiring, valid_q[2] && !acquiring |=> !kick_up_q && !kick_down_q,
              clk_i, rst_ni)
  `MKB_ASSERT(a_acquire_count_range, acquire_count_q <= ACQUIRE_COUNT_W'(ACQUIRE_BEATS), clk_i,
              rst_ni)
  `MKB_ASSERT(a_pulse_held, pulse_count_q == '0 || hold_q, clk_i, rst_ni)
  `MKB_ASSERT(a_pulse_range, pulse_count_q <= PULSE_COUNT_W'(PULSE_BEATS), clk_i, rst_ni)
  `MKB_ASSERT_NEVER(a_slip_while_held, hold_q && (slip_late || slip_early), clk_i, rst_ni)
  `MKB_COVER(c_window_end, result_s5.valid && result_s5.window_end, clk_i, rst_ni)
  `MKB_COVER(c_kick, kick_up_q || kick_down_q, clk_i, rst_ni)
  `MKB_COVER(c_acquire_done, acquire_count_q == ACQUIRE_COUNT_W'(ACQUIRE_BEATS), clk_i, rst_ni)
  `MKB_COVER(c_locked, locked_o, clk_i, rst_ni)
  `MKB_COVER(c_pulse, pulse_start, clk_i, rst_ni)

endmodule
