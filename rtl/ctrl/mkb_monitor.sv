`include "mkb_assert.svh"

module mkb_monitor
  import mkb_pkg::*;
  import mkb_frame_pkg::FRAME_LATENCY;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           srst_i,
    input  monitor_cfg_t                   cfg_i,
    input  logic            [WINDOW_W-1:0] cpr_window_i,
    input  meta_t                          cpr_meta_i,
    input  phasor_beat_t                   cpr_phasor_i,
    input  meta_t                          frame_meta_i,
    input  sym_beat_t                      frame_z_i,
    input  decision_beat_t                 frame_decision_i,
    input  meta_t                          slip_meta_i,
    input  sym_beat_t                      slip_z_i,
    input  decision_beat_t                 slip_decision_i,
    input  slip_status_t                   slip_status_i,
    output monitor_status_t                status_o
);

  localparam int unsigned ACC_W = 40;
  localparam int unsigned OPERAND_W = 48;
  localparam int unsigned RATIO_W = 32;
  localparam int unsigned RESULT_W = 16;
  localparam int unsigned BITS_W = $clog2(RATIO_W + 1);
  localparam int unsigned SCALE_SHIFT = 8;
  localparam int unsigned WINDOW_LOG2_W = $bits(cfg_i.window_log2);
  localparam int unsigned BEATS_W = 16;
  localparam logic [RESULT_W-1:0] LLR_SCALE_RESET = 16'h0A00;
  localparam logic [RESULT_W-1:0] LLR_SCALE_MIN = 16'h0001;

  // The beats are taken at the frame unit output, where the pilot and
  // preamble marks are set, so the phasor of the carrier recovery output is
  // delayed by the frame unit latency to meet them. The slip status lags the
  // frame unit output by the slip unit latency.
  localparam int unsigned SLIP_DELAY = 3;

  // The modulation of a beat fans out to every lane, so it is taken at the
  // carrier recovery output and meets the beat at the frame unit output from a
  // register of its own.
  modulation_e [FRAME_LATENCY-1:0] modulation_q;
  modulation_e modulation;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      modulation_q <= {FRAME_LATENCY{MOD_QPSK}};
    end else begin
      modulation_q <= {modulation_q[FRAME_LATENCY-2:0], cpr_meta_i.modulation};
    end
  end

  assign modulation = modulation_q[FRAME_LATENCY-1];

  // window of 2^K symbols, K not below log2(LANES)
  logic [WINDOW_LOG2_W-1:0] window_log2;
  logic [BEATS_W-1:0] window_beats;
  logic [BEATS_W-1:0] beat_count_q;
  logic [BEATS_W-1:0] beat_count_d;
  logic [BEATS_W-1:0] beat_next;
  logic window_first;
  logic window_last;

  assign window_log2 = (cfg_i.window_log2 < WINDOW_LOG2_W'(LANE_W)) ? WINDOW_LOG2_W'(LANE_W) :
      cfg_i.window_log2;
  assign window_beats = BEATS_W'(1) << (window_log2 - WINDOW_LOG2_W'(LANE_W));

  always_comb begin
    window_first = frame_meta_i.restart || beat_count_q == '0;
    beat_next    = (window_first ? '0 : beat_count_q) + 1'b1;
    window_last  = beat_next >= window_beats;
    beat_count_d = beat_count_q;
    if (frame_meta_i.valid) begin
      beat_count_d = window_last ? '0 : beat_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
    end else if (srst_i) begin
      beat_count_q <= '0;
    end else begin
      beat_count_q <= beat_count_d;
    end
  end

  // A window is measured only if the results of the previous measured window
  // are out when its last beat arrives, so that every update holds the
  // results of one window. Its last flag then travels with the beat to the
  // sums and to the phase units.
  logic pending_q;
  logic update_d;
  logic measured_last;

  assign measured_last = frame_meta_i.valid && window_last && !pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (srst_i) begin
      pending_q <= 1'b0;
    end else if (measured_last) begin
      pending_q <= 1'b1;
    end else if (update_d) begin
      pending_q <= 1'b0;
    end
  end

  // error and reference power per polarization
  logic [POLS-1:0] window_done;
  logic [POLS-1:0][ACC_W-1:0] error_sum;
  logic [POLS-1:0][ACC_W-1:0] reference_sum;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    mkb_monitor_accum #(
        .ACC_W(ACC_W)
    ) u_accum (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .srst_i         (srst_i),
        .valid_i        (frame_meta_i.valid),
        .first_i        (window_first),
        .last_i         (measured_last),
        .modulation_i   (modulation),
        .z_i            (frame_z_i[pol]),
        .decision_i     (frame_decision_i[pol]),
        .done_o         (window_done[pol]),
        .error_sum_o    (error_sum[pol]),
        .reference_sum_o(reference_sum[pol])
    );
  end

  // phasor of lanes 0 and 1, brought to the frame unit output
  phasor_t [POLS-1:0][1:0] phasor_q[FRAME_LATENCY];
  phasor_t [POLS-1:0][1:0] phasor;

  always_ff @(posedge clk_i) begin
    for (int pol = 0; pol < POLS; pol++) begin
      phasor_q[0][pol] <= cpr_phasor_i[pol][1:0];
    end
    for (int stage = 1; stage < FRAME_LATENCY; stage++) begin
      phasor_q[stage] <= phasor_q[stage-1];
    end
  end

  assign phasor = phasor_q[FRAME_LATENCY-1];

  // phase statistics per polarization
  logic [POLS-1:0] phase_busy;
  logic [POLS-1:0] phase_update;
  logic [POLS-1:0] phase_ready_q;
  logic [POLS-1:0][RESULT_W-1:0] phase_var;
  logic [POLS-1:0][RESULT_W-1:0] sigma_p;
  logic [POLS-1:0][RESULT_W-1:0] sigma_n;
  logic signed [POLS-1:0][RESULT_W-1:0] drift;
  logic [POLS-1:0][5:0] implied_length;
  logic [POLS-1:0][ALPHA_W-1:0] implied_alpha;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_phase
    mkb_monitor_phase #(
        .SLIP_DELAY(SLIP_DELAY)
    ) u_phase (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .srst_i      (srst_i),
        .valid_i     (frame_meta_i.valid),
        .restart_i   (frame_meta_i.restart),
        .first_i     (window_first),
        .last_i      (measured_last),
        .reference_i (frame_meta_i.pilot[1:0] | frame_meta_i.preamble[1:0]),
        .slip_i      (slip_status_i.slip_event[pol]),
        .modulation_i(modulation),
        .length_i    (cpr_window_i),
        .z_i         (frame_z_i[pol][1:0]),
        .decision_i  (frame_decision_i[pol][1:0]),
        .phasor_i    (phasor[pol]),
        .busy_o      (phase_busy[pol]),
        .update_o    (phase_update[pol]),
        .phase_var_o (phase_var[pol]),
        .sigma_p_o   (sigma_p[pol]),
        .sigma_n_o   (sigma_n[pol]),
        .drift_o     (drift[pol]),
        .length_o    (implied_length[pol]),
        .alpha_o     (implied_alpha[pol])
    );
  end

  // result sequence, X then Y
  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_NOISE,
    SEQ_EVM,
    SEQ_SCALE,
    SEQ_WRITE
  } sequence_e;

  sequence_e step_q;
  sequence_e step_d;
  logic pol_q;
  logic pol_d;
  logic issued_q;
  logic issued_d;
  logic update_q;
  logic [POLS-1:0] phase_ready_d;
  (* keep *) logic write_ready_q;
  (* keep *) logic write_ready_copy_q;
  logic [POLS-1:0][ACC_W-1:0] error_hold_q;
  logic [POLS-1:0][ACC_W-1:0] reference_hold_q;
  logic [POLS-1:0][RATIO_W-1:0] ratio_q;
  logic [POLS-1:0][RATIO_W-1:0] ratio_d;
  logic [POLS-1:0][RESULT_W-1:0] evm_next_q;
  logic [POLS-1:0][RESULT_W-1:0] evm_next_d;
  logic [POLS-1:0][RESULT_W-1:0] snr_next_q;
  logic [POLS-1:0][RESULT_W-1:0] snr_next_d;
  logic [POLS-1:0][RESULT_W-1:0] evm_q;
  logic [POLS-1:0][RESULT_W-1:0] snr_q;
  logic [POLS-1:0][RESULT_W-1:0] noise_q;
  logic [POLS-1:0][RESULT_W-1:0] scale_q;
  logic load_window;

  // serial unit
  logic divide_start;
  logic divide_sqrt;
  logic [BITS_W-1:0] divide_bits;
  logic [OPERAND_W-1:0] divide_dividend;
  logic [OPERAND_W-1:0] divide_divisor;
  logic divide_busy;
  logic divide_done;
  logic [RATIO_W-1:0] divide_result;

  assign load_window = window_done[0] && step_q == SEQ_IDLE;

  always_comb begin
    divide_sqrt     = 1'b0;
    divide_bits     = BITS_W'(RATIO_W);
    divide_dividend = OPERAND_W'(error_hold_q[pol_q]);
    divide_divisor  = OPERAND_W'(reference_hold_q[pol_q]);
    case (step_q)
      SEQ_EVM: begin
        divide_sqrt     = 1'b1;
        divide_dividend = OPERAND_W'(ratio_q[pol_q]);
      end
      SEQ_SCALE: begin
        divide_bits     = BITS_W'(RESULT_W);
        divide_dividend = OPERAND_W'(reference_hold_q[pol_q]);
        divide_divisor  = OPERAND_W'(error_hold_q[pol_q]) << SCALE_SHIFT;
      end
      default: ;
    endcase
  end

  always_comb begin
    step_d       = step_q;
    pol_d        = pol_q;
    issued_d     = issued_q;
    update_d     = 1'b0;
    ratio_d      = ratio_q;
    evm_next_d   = evm_next_q;
    snr_next_d   = snr_next_q;
    divide_start = 1'b0;

    case (step_q)
      SEQ_IDLE: begin
        if (load_window) begin
          step_d   = SEQ_NOISE;
          pol_d    = 1'b0;
          issued_d = 1'b0;
        end
      end

      // the phase results of the same window are published with these
      SEQ_WRITE: begin
        if (write_ready_q) begin
          update_d = 1'b1;
          step_d   = SEQ_IDLE;
        end
      end

      default: begin
        if (!issued_q) begin
          divide_start = 1'b1;
          issued_d     = 1'b1;
        end else if (divide_done) begin
          issued_d = 1'b0;
          case (step_q)
            SEQ_NOISE: begin
              ratio_d[pol_q] = divide_result;
              step_d = SEQ_EVM;
            end
            SEQ_EVM: begin
              evm_next_d[pol_q] = RESULT_W'(divide_result);
              step_d = SEQ_SCALE;
            end
            default: begin
              snr_next_d[pol_q] = RESULT_W'(divide_result);
              step_d = pol_q ? SEQ_WRITE : SEQ_NOISE;
              pol_d = 1'b1;
            end
          endcase
        end
      end
    endcase

    if (srst_i) begin
      step_d       = SEQ_IDLE;
      update_d     = 1'b0;
      divide_start = 1'b0;
    end
  end

  assign phase_ready_d = srst_i || update_d ? '0 : phase_ready_q | phase_update;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q        <= SEQ_IDLE;
      pol_q         <= 1'b0;
      issued_q      <= 1'b0;
      phase_ready_q <= '0;
    end else begin
      step_q        <= step_d;
      pol_q         <= pol_d;
      issued_q      <= issued_d;
      phase_ready_q <= phase_ready_d;
    end
  end

  // The write step is decided a clock ahead, and the update flag of the port
  // takes a copy of its own. Its input is then not the enable of the
  // published results, whose late net would otherwise delay the clock of the
  // flag in layout. keep stops synthesis from joining the copies.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ready_q      <= 1'b0;
      write_ready_copy_q <= 1'b0;
      update_q           <= 1'b0;
    end else begin
      write_ready_q      <= step_d == SEQ_WRITE && phase_ready_d == '1;
      write_ready_copy_q <= step_d == SEQ_WRITE && phase_ready_d == '1;
      update_q           <= write_ready_copy_q && !srst_i;
    end
  end

  // operands and pending results, read only inside a sequence
  always_ff @(posedge clk_i) begin
    if (load_window) begin
      error_hold_q     <= error_sum;
      reference_hold_q <= reference_sum;
    end
    ratio_q    <= ratio_d;
    evm_next_q <= evm_next_d;
    snr_next_q <= snr_next_d;
  end

  // published results, kept over a software reset
  logic [POLS-1:0][RESULT_W-1:0] phase_var_q;
  logic [POLS-1:0][RESULT_W-1:0] sigma_p_q;
  logic [POLS-1:0][RESULT_W-1:0] sigma_n_q;
  logic [POLS-1:0][5:0] length_q;
  logic [POLS-1:0][ALPHA_W-1:0] alpha_q;
  logic signed [RESULT_W-1:0] offset_q;
  logic signed [RESULT_W:0] drift_sum;

  // the elements of a packed array are unsigned, so each drift is sign-extended here
  assign drift_sum = (RESULT_W + 1)'(signed'(drift[0])) + (RESULT_W + 1)'(signed'(drift[1]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evm_q       <= '0;
      snr_q       <= '0;
      noise_q     <= '0;
      scale_q     <= {POLS{LLR_SCALE_RESET}};
      phase_var_q <= '0;
      sigma_p_q   <= '0;
      sigma_n_q   <= '0;
      length_q    <= '0;
      alpha_q     <= '0;
      offset_q    <= '0;
    end else if (update_d) begin
      for (int pol = 0; pol < POLS; pol++) begin
        evm_q[pol]   <= evm_next_q[pol];
        snr_q[pol]   <= snr_next_q[pol];
        noise_q[pol] <= ratio_q[pol][RATIO_W-1-:RESULT_W];
        scale_q[pol] <= (snr_next_q[pol] < LLR_SCALE_MIN) ? LLR_SCALE_MIN : snr_next_q[pol];
      end
      phase_var_q <= phase_var;
      sigma_p_q   <= sigma_p;
      sigma_n_q   <= sigma_n;
      length_q    <= implied_length;
      alpha_q     <= implied_alpha;
      offset_q    <= RESULT_W'(drift_sum >>> 1);
    end
  end

  // threshold events, one per update
  logic snr_low_q;
  logic phase_var_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snr_low_q        <= 1'b0;
      phase_var_high_q <= 1'b0;
    end else begin
      snr_low_q <= update_q && (snr_q[0] < cfg_i.snr_low || snr_q[1] < cfg_i.snr_low);
      phase_var_high_q <= update_q && (phase_var_q[0] > cfg_i.phase_var_high ||
                                       phase_var_q[1] > cfg_i.phase_var_high);
    end
  end

  mkb_serial_divide #(
      .OPERAND_W(OPERAND_W),
      .RESULT_W (RATIO_W)
  ) u_divide (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .abort_i   (srst_i),
      .start_i   (divide_start),
      .sqrt_i    (divide_sqrt),
      .bits_i    (divide_bits),
      .dividend_i(divide_dividend),
      .divisor_i (divide_divisor),
      .busy_o    (divide_busy),
      .done_o    (divide_done),
      .result_o  (divide_result)
  );

  always_comb begin
    status_o                 = '0;
    status_o.evm_x           = evm_q[0];
    status_o.evm_y           = evm_q[1];
    status_o.snr_x           = snr_q[0];
    status_o.snr_y           = snr_q[1];
    status_o.noise_var_x     = noise_q[0];
    status_o.noise_var_y     = noise_q[1];
    status_o.phase_var_x     = phase_var_q[0];
    status_o.phase_var_y     = phase_var_q[1];
    status_o.residual_offset = offset_q;
    status_o.llr_scale_x     = scale_q[0];
    status_o.llr_scale_y     = scale_q[1];
    status_o.sigma_p_x       = sigma_p_q[0];
    status_o.sigma_p_y       = sigma_p_q[1];
    status_o.sigma_n_x       = sigma_n_q[0];
    status_o.sigma_n_y       = sigma_n_q[1];
    status_o.length_x        = length_q[0];
    status_o.length_y        = length_q[1];
    status_o.alpha_x         = alpha_q[0];
    status_o.alpha_y         = alpha_q[1];
    status_o.update          = update_q;
    status_o.snr_low         = snr_low_q;
    status_o.phase_var_high  = phase_var_high_q;
  end

  // slip inputs are used by the register file
  logic unused_inputs;
  assign unused_inputs = ^{cpr_meta_i, cpr_phasor_i, slip_meta_i, slip_z_i, slip_decision_i,
                           slip_status_i, frame_meta_i.stop, frame_meta_i.tag,
                           frame_meta_i.nco_phase, frame_meta_i.nco_step, frame_meta_i.quadrant,
                           frame_meta_i.framed, frame_meta_i.lock_lost, frame_meta_i.sf_pos,
                           frame_meta_i.sf_start, frame_meta_i.preamble, frame_meta_i.pilot,
                           divide_busy};

  `MKB_ASSERT(a_windows_aligned, window_done[0] == window_done[1], clk_i, rst_ni)
  `MKB_ASSERT(a_window_when_idle, window_done[0] |-> step_q == SEQ_IDLE, clk_i, rst_ni)
  `MKB_ASSERT(a_phase_idle, measured_last |-> phase_busy == '0, clk_i, rst_ni)
  `MKB_ASSERT(a_frame_aligned, frame_meta_i.valid |-> $past(cpr_meta_i.valid, FRAME_LATENCY)
                               && frame_meta_i.tag == $past(cpr_meta_i.tag, FRAME_LATENCY), clk_i,
              rst_ni)
  `MKB_ASSERT(a_modulation_aligned, frame_meta_i.valid |-> modulation == frame_meta_i.modulation,
              clk_i, rst_ni)
  `MKB_ASSERT(a_marks_framed,
              !frame_meta_i.framed |-> (frame_meta_i.pilot | frame_meta_i.preamble) == '0, clk_i,
              rst_ni)
  `MKB_ASSERT(a_slip_delay, slip_meta_i.valid |-> slip_meta_i.tag == $past(frame_meta_i.tag,
                                                                           SLIP_DELAY), clk_i,
              rst_ni)
  `MKB_ASSERT(a_start_when_idle, divide_start |-> !divide_busy, clk_i, rst_ni)
  `MKB_ASSERT(a_done_when_issued,
              divide_done |-> issued_q && step_q inside {SEQ_NOISE, SEQ_EVM, SEQ_SCALE}, clk_i,
              rst_ni)
  `MKB_ASSERT(a_start_in_step, divide_start |-> step_q inside {SEQ_NOISE, SEQ_EVM, SEQ_SCALE},
              clk_i, rst_ni)
  `MKB_ASSERT(a_update_after_write, update_q |-> $past(step_q) == SEQ_WRITE, clk_i, rst_ni)
  `MKB_ASSERT(a_write_ready, write_ready_q == (step_q == SEQ_WRITE && phase_ready_q == '1), clk_i,
              rst_ni)
  `MKB_ASSERT(a_step_order,
              step_q != $past(step_q) && !$past(srst_i) |-> (step_q == SEQ_NOISE && $past(step_q)
              inside {SEQ_IDLE, SEQ_SCALE}) || (step_q == SEQ_EVM && $past(step_q)
              == SEQ_NOISE) || (step_q == SEQ_SCALE && $past(step_q)
              == SEQ_EVM) || (step_q == SEQ_WRITE && $past(step_q) == SEQ_SCALE && $past(pol_q)
              ) || (step_q == SEQ_IDLE && $past(step_q) == SEQ_WRITE), clk_i, rst_ni)
  `MKB_ASSERT_NEVER(a_scale_zero, scale_q[0] == '0 || scale_q[1] == '0, clk_i, rst_ni)
  `MKB_COVER(c_window_dropped, frame_meta_i.valid && window_last && pending_q, clk_i, rst_ni)
  `MKB_COVER(c_write_waits, step_q == SEQ_WRITE && phase_ready_q != '1, clk_i, rst_ni)

endmodule
