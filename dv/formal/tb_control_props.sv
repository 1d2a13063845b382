module tb_control_props;

  import mkb_pkg::*;
  import mkb_regs_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned SWAP_HOLD = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = !clk;

  // apb
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  addr_t paddr = '0;
  word_t pwdata = '0;
  logic [3:0] pstrb = '0;
  word_t prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // unit status, driven by the stimulus
  srst_t srst;
  logic ted_locked;
  logic los;
  logic singular_event;
  logic bank_swap_q;
  logic frame_locked;
  logic sf_boundary;
  logic swap_detected;
  logic [POLS-1:0] slip_event;
  logic pilot_seen;
  logic [POLS-1:0][2:0] pilot_bit_errors;

  ingress_status_t ingress_status;
  ted_status_t ted_status;
  adapt_status_t adapt_status;
  frame_status_t frame_status;
  slip_status_t slip_status;

  always_comb begin
    ingress_status = '0;
    ingress_status.los = los;
    ted_status = '0;
    ted_status.locked = ted_locked;
    adapt_status = '0;
    adapt_status.singular_event = singular_event;
    adapt_status.bank_swap = bank_swap_q;
    frame_status = '0;
    frame_status.locked = frame_locked;
    frame_status.sf_boundary = sf_boundary;
    frame_status.swap_detected = swap_detected;
    slip_status = '0;
    slip_status.slip_event = slip_event;
    slip_status.pilot_seen = {POLS{pilot_seen}};
    slip_status.pilot_count = PILOTS_PER_BEAT_W'(pilot_seen);
    slip_status.pilot_bit_errors = pilot_bit_errors;
  end

  // register file
  cfg_t cfg;
  capture_cfg_t capture_cfg;
  logic capture_arm;
  logic capture_trigger;
  logic capture_read;
  logic [11:0] capture_read_addr;
  logic [31:0] capture_read_data;
  logic capture_armed;
  logic capture_filling;
  logic capture_done;
  acq_cmd_t acq_cmd;
  acq_status_t acq_status;

  mkb_regs u_regs (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .psel_i             (psel),
      .penable_i          (penable),
      .pwrite_i           (pwrite),
      .paddr_i            (paddr),
      .pwdata_i           (pwdata),
      .pstrb_i            (pstrb),
      .pprot_i            (3'b000),
      .prdata_o           (prdata),
      .pready_o           (pready),
      .pslverr_o          (pslverr),
      .irq_o              (irq),
      .srst_o             (srst),
      .boundary_i         (sf_boundary),
      .cfg_o              (cfg),
      .capture_cfg_o      (capture_cfg),
      .capture_arm_o      (capture_arm),
      .capture_trigger_o  (capture_trigger),
      .capture_read_o     (capture_read),
      .capture_read_addr_o(capture_read_addr),
      .capture_read_data_i(capture_read_data),
      .capture_armed_i    (capture_armed),
      .capture_filling_i  (capture_filling),
      .capture_done_i     (capture_done),
      .ingress_status_i   (ingress_status),
      .ted_status_i       (ted_status),
      .adapt_status_i     (adapt_status),
      .foe_status_i       ('0),
      .cpr_status_i       ('0),
      .frame_status_i     (frame_status),
      .slip_status_i      (slip_status),
      .output_status_i    ('0),
      .monitor_status_i   ('0),
      .acq_status_i       (acq_status)
  );

  // equalizer
  meta_t eq_in_meta;
  sample_beat_t eq_in_sample;
  logic coef_load;
  coef_bank_t coef;
  logic eq_bank_swap;
  logic eq_block;
  meta_t eq_meta;
  sym_beat_t eq_sym;

  mkb_mimo_eq u_eq (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .srst_i     (srst.mimo_eq),
      .meta_i     (eq_in_meta),
      .sample_i   (eq_in_sample),
      .coef_load_i(coef_load),
      .coef_i     (coef),
      .bank_swap_o(eq_bank_swap),
      .block_o    (eq_block),
      .meta_o     (eq_meta),
      .sym_o      (eq_sym)
  );

  // the adaptation registers the swap flag before it reaches the register file
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_swap_q <= 1'b0;
    end else begin
      bank_swap_q <= eq_bank_swap;
    end
  end

  // acquisition control
  // The bounds are drawn from 0 to 4 and 0 to 3 here, in place of the
  // register values, because only small bounds are used up within the short
  // attempts.
  acq_cfg_t acq_cfg;
  logic [7:0] guard_bound;
  logic [7:0] return_bound;

  always_comb begin
    acq_cfg = cfg.acq;
    acq_cfg.guard_restarts = guard_bound;
    acq_cfg.frame_returns = return_bound;
  end

  mkb_acq #(
      .SWAP_HOLD(SWAP_HOLD)
  ) u_acq (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .srst_i          (srst.acq),
      .cfg_i           (acq_cfg),
      .modulation_i    (cfg.modulation),
      .block_i         (eq_block),
      .ingress_status_i(ingress_status),
      .ted_status_i    (ted_status),
      .adapt_status_i  (adapt_status),
      .foe_status_i    ('0),
      .cpr_status_i    ('0),
      .frame_status_i  (frame_status),
      .slip_status_i   (slip_status),
      .cmd_o           (acq_cmd),
      .status_o        (acq_status)
  );

  // capture buffer
  meta_t cpr_meta;
  sym_beat_t cpr_z;

  mkb_capture u_capture (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .srst_i             (srst.capture),
      .cfg_i              (capture_cfg),
      .arm_i              (capture_arm),
      .trigger_software_i (capture_trigger),
      .trigger_slip_i     (|slip_event),
      .trigger_lock_loss_i(acq_status.lock_lost),
      .eq_meta_i          (eq_meta),
      .eq_sym_i           (eq_sym),
      .cpr_meta_i         (cpr_meta),
      .cpr_z_i            (cpr_z),
      .read_i             (capture_read),
      .read_addr_i        (capture_read_addr),
      .read_data_o        (capture_read_data),
      .armed_o            (capture_armed),
      .filling_o          (capture_filling),
      .done_o             (capture_done)
  );

  // properties
  logic [11:0] watched;

  apb_contract #(
      .ASSUME(1'b0)
  ) u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .paddr_i  (paddr),
      .pwdata_i (pwdata),
      .pstrb_i  (pstrb),
      .pready_i (pready)
  );

  eq_bank_props u_eq_props (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .srst_i     (srst.mimo_eq),
      .valid_i    (eq_in_meta.valid),
      .restart_i  (eq_in_meta.restart),
      .coef_load_i(coef_load),
      .coef_i     (coef),
      .bank_i     (u_eq.active_q),
      .bank_swap_i(eq_bank_swap),
      .block_i    (eq_block),
      .out_valid_i(eq_meta.valid)
  );

  shadow_props u_shadow_props (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .prdata_i      (prdata),
      .pready_i      (pready),
      .pslverr_i     (pslverr),
      .srst_i        (srst.acq),
      .acq_state_i   (acq_status.state),
      .frame_locked_i(frame_locked),
      .boundary_i    (sf_boundary),
      .bank_swap_i   (bank_swap_q),
      .cfg_i         (cfg)
  );

  capture_props u_capture_props (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .prdata_i        (prdata),
      .pready_i        (pready),
      .pslverr_i       (pslverr),
      .filling_i       (capture_filling),
      .ram_read_i      (capture_read),
      .ram_write_i     (u_capture.write),
      .ram_write_addr_i(u_capture.write_addr_q),
      .ram_write_data_i(u_capture.slice_q),
      .watched_i       (watched)
  );

  acq_props u_acq_props (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .srst_i          (srst.acq),
      .cfg_i           (acq_cfg),
      .los_i           (los),
      .singular_event_i(singular_event),
      .frame_locked_i  (frame_locked),
      .state_i         (acq_status.state),
      .timeout_i       (acq_status.timeout),
      .guard_limit_i   (acq_status.guard_limit),
      .return_limit_i  (acq_status.return_limit)
  );

  // datapath and status stimulus
  tag_t tag_q;
  int unsigned los_clocks;
  int unsigned guard_burst_clocks;
  int unsigned swap_clocks;

  function automatic sym_beat_t random_symbols();
    sym_beat_t beat;
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        beat[pol][lane].re = SYM_W'($urandom);
        beat[pol][lane].im = SYM_W'($urandom);
      end
    end
    return beat;
  endfunction

  always @(negedge clk) begin
    logic valid;
    valid = rst_n && ($urandom_range(99) < 85);
    eq_in_meta <= META_IDLE;
    if (valid) begin
      meta_t meta;
      meta = META_IDLE;
      meta.valid = 1'b1;
      meta.restart = !eq_in_meta.valid || ($urandom_range(199) == 0);
      meta.tag = meta.restart ? tag_t'($urandom) : tag_q + tag_t'(LANES);
      tag_q <= meta.tag;
      eq_in_meta <= meta;
    end
    for (int pol = 0; pol < POLS; pol++) begin
      for (int index = 0; index < SAMPLES; index++) begin
        eq_in_sample[pol][index].re <= SAMPLE_W'($urandom);
        eq_in_sample[pol][index].im <= SAMPLE_W'($urandom);
      end
    end
    coef_load <= rst_n && ($urandom_range(39) == 0);
    for (int filter = 0; filter < 4; filter++) begin
      for (int tap = 0; tap < NTAPS; tap++) begin
        coef[filter][tap].re <= COEF_W'($urandom);
        coef[filter][tap].im <= COEF_W'($urandom);
      end
    end

    cpr_meta <= META_IDLE;
    cpr_meta.valid <= ($urandom_range(99) < 70);
    cpr_z <= random_symbols();

    if (ted_locked ? ($urandom_range(999) == 0) : ($urandom_range(99) == 0))
      ted_locked <= !ted_locked;
    if (frame_locked ? ($urandom_range(1999) == 0) : ($urandom_range(299) == 0)) begin
      frame_locked <= !frame_locked;
    end
    sf_boundary <= ($urandom_range(63) == 0);
    if (guard_burst_clocks != 0) begin
      guard_burst_clocks <= guard_burst_clocks - 1;
      singular_event <= ($urandom_range(29) == 0);
    end else begin
      singular_event <= ($urandom_range(4999) == 0);
      if ($urandom_range(3999) == 0) guard_burst_clocks <= $urandom_range(600, 50);
    end
    slip_event <= ($urandom_range(3999) == 0) ? POLS'($urandom_range(3)) : '0;
    pilot_seen <= ($urandom_range(7) == 0);
    pilot_bit_errors <= {3'($urandom_range(7)), 3'($urandom_range(7))};

    if (los_clocks != 0) begin
      los_clocks <= los_clocks - 1;
      los <= 1'b1;
    end else begin
      los <= 1'b0;
      if ($urandom_range(14999) == 0) los_clocks <= $urandom_range(40, 1);
    end
    if (swap_clocks != 0) begin
      swap_clocks   <= swap_clocks - 1;
      swap_detected <= 1'b1;
    end else begin
      swap_detected <= 1'b0;
      if ($urandom_range(2999) == 0) swap_clocks <= $urandom_range(8, 1);
    end
  end

  // APB transfers, one access phase each. A transfer leaves the bus in its
  // access phase, so the next one follows back to back unless idle() comes
  // between, and no signal gets two assignments in one clock.
  task automatic transfer(input logic write, input addr_t address, input word_t data,
                          input logic [3:0] strobe);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= data;
    pstrb <= strobe;
    @(negedge clk);
    penable <= 1'b1;
    @(negedge clk);
  endtask

  task automatic idle(input int unsigned clocks);
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    repeat (clocks) @(negedge clk);
  endtask

  task automatic write_setting(input int unsigned index, input word_t data);
    transfer(1'b1, setting_desc(index).addr, data, 4'hF);
  endtask

  function automatic logic [3:0] random_strobe();
    return ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
  endfunction

  // a legal value of each shadowed setting
  function automatic word_t shadowed_value(int unsigned index);
    case (index)
      SET_CPR_ALPHA: return word_t'($urandom_range(int'(ALPHA_ONE), int'(ALPHA_MIN)));
      SET_CPR_WINDOW:
      return word_t'($urandom_range(WINDOW_MAX, 1)) | (word_t'($urandom_range(1)) << 8);
      default: return $urandom & setting_desc(index).mask;
    endcase
  endfunction

  localparam int unsigned SHADOWED[8] = '{
      SET_MODULATION,
      SET_ADAPT_MU,
      SET_ADAPT_LEAK,
      SET_CPR_ALPHA,
      SET_CPR_WINDOW,
      SET_FRAME_THRESHOLD,
      SET_DEMAP_CTRL,
      SET_DEMAP_SCALE
  };

  localparam int unsigned TIMEOUTS[6] = '{
      SET_ACQ_TIMEOUT_TIMING,
      SET_ACQ_TIMEOUT_CMA,
      SET_ACQ_TIMEOUT_FOE,
      SET_ACQ_TIMEOUT_RDE,
      SET_ACQ_TIMEOUT_FRAME,
      SET_ACQ_TIMEOUT_DD
  };

  localparam int unsigned BLOCK_COUNTS[4] = '{
      SET_ACQ_CMA_BLOCKS,
      SET_ACQ_FOE_BLOCKS,
      SET_ACQ_RDE_BLOCKS,
      SET_ACQ_DD_BLOCKS
  };

  task automatic short_acquisition();
    foreach (TIMEOUTS[index]) begin
      write_setting(TIMEOUTS[index], ($urandom_range(9) == 0) ? '0 : $urandom_range(400, 8));
    end
    foreach (BLOCK_COUNTS[index]) begin
      write_setting(BLOCK_COUNTS[index], $urandom_range(4));
    end
    guard_bound  = 8'($urandom_range(4));
    return_bound = 8'($urandom_range(3));
  endtask

  task automatic random_transfer();
    int unsigned choice;
    choice = $urandom_range(99);
    if (choice < 30) begin
      int unsigned index;
      index = SHADOWED[$urandom_range(7)];
      transfer(1'b1, setting_desc(index).addr, shadowed_value(index), random_strobe());
    end else if (choice < 33) begin
      short_acquisition();
    end else if (choice < 35) begin
      write_setting(SET_ACQ_CTRL, {20'b0, 4'($urandom_range(int'(ACQ_LOCKED))), 7'b0, 1'b1});
      idle($urandom_range(200, 1));
      write_setting(SET_ACQ_CTRL, '0);
    end else if (choice < 36) begin
      write_setting(SET_CTRL, word_t'(1));
      idle($urandom_range(5, 1));
      write_setting(SET_CTRL, '0);
    end else if (choice < 44) begin
      transfer(1'b1, ADDR_CAPTURE_CMD, word_t'($urandom_range(1, 3)), 4'hF);
    end else if (choice < 46) begin
      write_setting(SET_CAPTURE_CTRL, {
                    21'b0, 3'($urandom), 3'b0, 1'($urandom), 3'b0, 1'($urandom_range(7) != 0)});
    end else if (choice < 80) begin
      // a burst of data reads, most near the watched symbol
      logic [11:0] start;
      start = ($urandom_range(1) == 0) ? watched - 12'($urandom_range(3)) : 12'($urandom);
      transfer(1'b1, ADDR_CAPTURE_ADDR, word_t'(start), random_strobe());
      repeat ($urandom_range(8, 1)) transfer(1'b0, ADDR_CAPTURE_DATA, '0, 4'h0);
    end else if (choice < 86) begin
      transfer(1'b0, ADDR_STATE, '0, 4'h0);
    end else if (choice < 90) begin
      // hold on about half the time, a commit in most writes
      word_t control;
      control = '0;
      control[CTRL_HOLD] = $urandom_range(1);
      control[CTRL_COMMIT] = $urandom_range(3) != 0;
      transfer(1'b1, ADDR_CTRL, control, random_strobe());
    end else if (choice < 95) begin
      transfer(1'b0, ADDR_CAPTURE_STATUS, '0, 4'h0);
    end else begin
      idle($urandom_range(20, 1));
    end
    if ($urandom_range(1) == 0) idle(1);
  endtask

  // cases that must be reached
  int unsigned bank_swaps = 0;
  int unsigned boundary_applications = 0;
  int unsigned tick_applications = 0;
  int unsigned commit_applications = 0;
  int unsigned held_events = 0;
  int unsigned refused_reads = 0;
  int unsigned watched_reads = 0;
  int unsigned finished_reads = 0;
  int unsigned fills = 0;
  int unsigned timeouts = 0;
  int unsigned guard_restarts = 0;
  int unsigned guard_refusals = 0;
  int unsigned guard_limits = 0;
  int unsigned frame_returns = 0;
  int unsigned return_limits = 0;
  int unsigned bounded_attempts = 0;
  int unsigned locks = 0;
  int unsigned ignored_events = 0;
  int unsigned joint_withdrawals = 0;
  int unsigned joint_errors = 0;
  logic joint_withdrawn_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (eq_bank_swap) bank_swaps++;
      if (u_shadow_props.applied_boundary_q) boundary_applications++;
      if (u_shadow_props.applied_tick_q) tick_applications++;
      if (u_shadow_props.applied_commit_q) commit_applications++;
      if (u_shadow_props.application && u_shadow_props.hold_q && !u_shadow_props.commit_q &&
          u_shadow_props.pending_q)
        held_events++;
      if (u_capture_props.data_complete && u_capture_props.filling_at_setup_q) refused_reads++;
      if (u_capture_props.data_complete && !pslverr && u_capture_props.watched_at_setup_q) begin
        watched_reads++;
        if (capture_done) finished_reads++;
      end
      if (u_capture.last_write) fills++;
      if (u_acq_props.expired_q) timeouts++;
      if (u_acq.guard_restart) guard_restarts++;
      if (u_acq_props.guard_refused) guard_refusals++;
      if (acq_status.guard_limit) guard_limits++;
      if (u_acq_props.return_accepted) frame_returns++;
      if (acq_status.return_limit) return_limits++;
      if (u_acq_props.attempt_start && u_acq_props.bounded_q && u_acq_props.elapsed_q != 0)
        bounded_attempts++;
      if (acq_status.state == ACQ_LOCKED && u_acq_props.previous_state_q != ACQ_LOCKED) locks++;

      // guard events outside CMA to LOCKED, and joint mode after one in LOCKED
      if (singular_event && !acq_cfg.manual && !los &&
          (acq_status.state == ACQ_LOS || acq_status.state == ACQ_TIMING))
        ignored_events++;
      if (!srst.acq && acq_cmd.cpr_joint_allowed !=
          (acq_status.state == ACQ_LOCKED && !joint_withdrawn_q))
        joint_errors++;
      if (singular_event && acq_status.state == ACQ_LOCKED && !joint_withdrawn_q)
        joint_withdrawals++;
    end
    joint_withdrawn_q <= rst_n && !srst.acq && acq_status.state == ACQ_LOCKED &&
        (joint_withdrawn_q || singular_event);
  end

  initial begin
    int unsigned seed;
    // the falling edge at time 0 resets every flop before the first clock
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    watched = 12'($urandom);
    tag_q = '0;
    los_clocks = 0;
    guard_burst_clocks = 0;
    guard_bound = 8'd0;
    return_bound = 8'd0;
    swap_clocks = 0;
    ted_locked = 1'b0;
    frame_locked = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    short_acquisition();
    while (int'($time / 2) < CYCLES) begin
      if ($urandom_range(1999) == 0) begin
        idle(1);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        short_acquisition();
      end
      random_transfer();
    end
    if (bank_swaps == 0 || boundary_applications == 0 || tick_applications == 0 ||
        commit_applications == 0 || held_events == 0 || refused_reads == 0 ||
        watched_reads == 0 || finished_reads == 0 || fills == 0 || timeouts == 0 ||
        guard_restarts == 0 || guard_refusals == 0 || guard_limits == 0 || frame_returns == 0 ||
        return_limits == 0 || bounded_attempts == 0 || locks == 0 || ignored_events == 0 ||
        joint_withdrawals == 0 || joint_errors != 0) begin
      $display(
          "FAIL tb_control_props: a case was not reached or joint mode differed (%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d)",
          bank_swaps, boundary_applications, tick_applications, commit_applications, held_events,
          refused_reads, watched_reads, finished_reads, fills, timeouts, guard_restarts,
          guard_refusals, guard_limits, frame_returns, return_limits, bounded_attempts, locks,
          ignored_events, joint_withdrawals, joint_errors);
      $fatal(1);
    end
    $display(
        "PASS tb_control_props seed %0d: %0d bank swaps, %0d settings applied at a boundary and %0d at a block tick, %0d applied by a commit under hold, %0d events held, %0d refused data reads, %0d watched reads (%0d of a finished fill), %0d fills, %0d timeouts, %0d guard restarts, %0d refused guard events, %0d guard_limit pulses, %0d returns to FRAME, %0d return_limit pulses, %0d attempts ended under the time bound, %0d locks, %0d guard events ignored in LOS or TIMING, %0d joint withdrawals",
        seed, bank_swaps, boundary_applications, tick_applications, commit_applications,
        held_events, refused_reads, watched_reads, finished_reads, fills, timeouts, guard_restarts,
        guard_refusals, guard_limits, frame_returns, return_limits, bounded_attempts, locks,
        ignored_events, joint_withdrawals);
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
