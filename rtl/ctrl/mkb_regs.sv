`include "mkb_assert.svh"

module mkb_regs
  import mkb_pkg::*;
  import mkb_regs_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             psel_i,
    input  logic                             penable_i,
    input  logic                             pwrite_i,
    input  logic            [APB_ADDR_W-1:0] paddr_i,
    input  logic            [APB_DATA_W-1:0] pwdata_i,
    input  logic            [           3:0] pstrb_i,
    input  logic            [           2:0] pprot_i,
    output logic            [APB_DATA_W-1:0] prdata_o,
    output logic                             pready_o,
    output logic                             pslverr_o,
    output logic                             irq_o,
    output srst_t                            srst_o,
    input  logic                             boundary_i,
    output cfg_t                             cfg_o,
    output capture_cfg_t                     capture_cfg_o,
    output logic                             capture_arm_o,
    output logic                             capture_trigger_o,
    output logic                             capture_read_o,
    output logic            [          11:0] capture_read_addr_o,
    input  logic            [          31:0] capture_read_data_i,
    input  logic                             capture_armed_i,
    input  logic                             capture_filling_i,
    input  logic                             capture_done_i,
    input  ingress_status_t                  ingress_status_i,
    input  ted_status_t                      ted_status_i,
    input  adapt_status_t                    adapt_status_i,
    input  foe_status_t                      foe_status_i,
    input  cpr_status_t                      cpr_status_i,
    input  frame_status_t                    frame_status_i,
    input  slip_status_t                     slip_status_i,
    input  output_status_t                   output_status_i,
    input  monitor_status_t                  monitor_status_i,
    input  acq_status_t                      acq_status_i
);

  localparam int unsigned BYTES = APB_DATA_W / 8;

  function automatic word_t strobe_merge(word_t old_value, word_t new_value, logic [3:0] strobe);
    word_t merged;
    for (int lane = 0; lane < BYTES; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

  function automatic word_t strobe_mask(logic [3:0] strobe);
    word_t mask;
    for (int lane = 0; lane < BYTES; lane++) begin
      mask[8*lane+:8] = {8{strobe[lane]}};
    end
    return mask;
  endfunction

  word_t setting_q[SETTINGS];
  word_t active_q[SETTINGS];
  logic shadow_pending_q;
  logic commit_pending_q;
  logic [CAPTURE_ADDR_W-1:0] capture_addr_q;
  logic [STATUS_BITS-1:0] sticky;
  count_t [COUNTERS-1:0] count;

  // apb request, decoded and answered in the setup phase
  logic held_q;
  logic take;
  logic complete;
  logic write_q;
  logic error_q;
  logic data_read_q;
  word_t rdata_q;
  logic [SETTINGS-1:0] setting_hit_q;
  logic [COUNTERS-1:0] counter_hit_q;
  logic status_hit_q;
  logic command_hit_q;
  logic capture_addr_hit_q;

  logic aligned;
  logic [SETTINGS-1:0] setting_hit;
  logic [COUNTERS-1:0] counter_hit;
  logic status_hit;
  logic command_hit;
  logic capture_addr_hit;
  logic data_hit;
  logic readonly_hit;
  logic illegal;
  word_t read_word;

  assign take = psel_i && !held_q;
  assign complete = psel_i && penable_i && held_q;
  assign aligned = paddr_i[1:0] == 2'b00;

  always_comb begin
    for (int index = 0; index < SETTINGS; index++) begin
      setting_hit[index] = aligned && paddr_i == setting_desc(index).addr;
    end
    for (int index = 0; index < COUNTERS; index++) begin
      counter_hit[index] = aligned && paddr_i == ADDR_COUNTER_BASE + addr_t'(4 * index);
    end
  end

  assign status_hit = paddr_i == ADDR_STATUS;
  assign command_hit = paddr_i == ADDR_CAPTURE_CMD;
  assign capture_addr_hit = paddr_i == ADDR_CAPTURE_ADDR;
  assign data_hit = paddr_i == ADDR_CAPTURE_DATA;

  always_comb begin
    case (paddr_i)
      ADDR_ID, ADDR_STATE, ADDR_TED_FREQ, ADDR_FOE_STEP_STATUS, ADDR_INGRESS_POWER,
      ADDR_ADAPT_ERROR, ADDR_MON_EVM, ADDR_MON_SNR, ADDR_MON_NOISE_VAR, ADDR_MON_PHASE_VAR,
      ADDR_MON_OFFSET, ADDR_MON_LLR_SCALE, ADDR_MON_SIGMA_P, ADDR_MON_SIGMA_N, ADDR_MON_IMPLIED_L,
      ADDR_MON_IMPLIED_ALPHA, ADDR_CAPTURE_STATUS, ADDR_CAPTURE_DATA:
      readonly_hit = 1'b1;
      default: readonly_hit = 1'b0;
    endcase
  end

  // read value and error of the request
  // The selects are one-hot, so the settings and counters are ORed in rather
  // than chained behind the fixed addresses. A priority chain over every
  // register would be the latest path from paddr_i in the whole block.
  word_t fixed_word;
  word_t setting_word;
  word_t counter_word;
  logic  setting_illegal;

  always_comb begin
    fixed_word = '0;
    case (paddr_i)
      ADDR_ID: fixed_word = {8'(GRAD_LANES), 8'(NTAPS), 8'(LANES), VERSION};
      ADDR_STATUS: fixed_word = word_t'(sticky);
      ADDR_STATE: begin
        fixed_word[3:0] = acq_status_i.state;
        fixed_word[4]   = ted_status_i.locked;
        fixed_word[5]   = frame_status_i.locked;
        fixed_word[6]   = ingress_status_i.los;
        fixed_word[7]   = cpr_status_i.pending;
        fixed_word[8]   = cpr_status_i.joint_active;
        fixed_word[9]   = cpr_status_i.floor_hold;
        fixed_word[10]  = frame_status_i.swap_detected;
        fixed_word[11]  = shadow_pending_q;
        fixed_word[12]  = capture_armed_i;
        fixed_word[13]  = capture_filling_i;
        fixed_word[14]  = capture_done_i;
        fixed_word[15]  = commit_pending_q;
      end
      ADDR_TED_FREQ: fixed_word = word_t'(ted_status_i.freq_word);
      ADDR_FOE_STEP_STATUS: fixed_word = word_t'(foe_status_i.step);
      ADDR_INGRESS_POWER: fixed_word = {ingress_status_i.power_y, ingress_status_i.power_x};
      ADDR_ADAPT_ERROR: fixed_word = word_t'(adapt_status_i.error_power);
      ADDR_MON_EVM: fixed_word = {monitor_status_i.evm_y, monitor_status_i.evm_x};
      ADDR_MON_SNR: fixed_word = {monitor_status_i.snr_y, monitor_status_i.snr_x};
      ADDR_MON_NOISE_VAR: fixed_word = {monitor_status_i.noise_var_y, monitor_status_i.noise_var_x};
      ADDR_MON_PHASE_VAR: fixed_word = {monitor_status_i.phase_var_y, monitor_status_i.phase_var_x};
      ADDR_MON_OFFSET: fixed_word = word_t'(monitor_status_i.residual_offset);
      ADDR_MON_LLR_SCALE: fixed_word = {monitor_status_i.llr_scale_y, monitor_status_i.llr_scale_x};
      ADDR_MON_SIGMA_P: fixed_word = {monitor_status_i.sigma_p_y, monitor_status_i.sigma_p_x};
      ADDR_MON_SIGMA_N: fixed_word = {monitor_status_i.sigma_n_y, monitor_status_i.sigma_n_x};
      ADDR_MON_IMPLIED_L: begin
        fixed_word[5:0]   = monitor_status_i.length_x;
        fixed_word[21:16] = monitor_status_i.length_y;
      end
      ADDR_MON_IMPLIED_ALPHA: fixed_word = {monitor_status_i.alpha_y, monitor_status_i.alpha_x};
      ADDR_CAPTURE_STATUS: fixed_word = {29'b0, capture_done_i, capture_filling_i, capture_armed_i};
      ADDR_CAPTURE_ADDR: fixed_word = word_t'(capture_addr_q);
      default: fixed_word = '0;
    endcase
  end

  always_comb begin
    setting_word = '0;
    setting_illegal = 1'b0;
    for (int index = 0; index < SETTINGS; index++) begin
      setting_word = setting_word | ({APB_DATA_W{setting_hit[index]}} & setting_q[index]);
      setting_illegal = setting_illegal |
          (setting_hit[index] && !setting_legal(
           index, strobe_merge(setting_q[index], pwdata_i, pstrb_i) & setting_desc(index).mask));
    end
    counter_word = '0;
    for (int index = 0; index < COUNTERS; index++) begin
      counter_word = counter_word | ({APB_DATA_W{counter_hit[index]}} & count[index]);
    end
  end

  assign read_word = fixed_word | setting_word | counter_word;

  always_comb begin
    illegal = pwrite_i && setting_illegal;
    if (!aligned || !(|setting_hit || |counter_hit || status_hit || command_hit ||
                      capture_addr_hit || readonly_hit)) begin
      illegal = 1'b1;
    end
    if (pwrite_i && readonly_hit) begin
      illegal = 1'b1;
    end
    if (!pwrite_i && data_hit && capture_filling_i) begin
      illegal = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      write_q <= 1'b0;
      error_q <= 1'b0;
      data_read_q <= 1'b0;
      rdata_q <= '0;
      setting_hit_q <= '0;
      counter_hit_q <= '0;
      status_hit_q <= 1'b0;
      command_hit_q <= 1'b0;
      capture_addr_hit_q <= 1'b0;
    end else if (take) begin
      held_q <= 1'b1;
      write_q <= pwrite_i;
      error_q <= illegal;
      data_read_q <= !pwrite_i && data_hit && !illegal;
      rdata_q <= illegal ? '0 : read_word;
      setting_hit_q <= setting_hit;
      counter_hit_q <= counter_hit;
      status_hit_q <= status_hit && aligned;
      command_hit_q <= command_hit && aligned;
      capture_addr_hit_q <= capture_addr_hit && aligned;
    end else if (complete) begin
      held_q <= 1'b0;
      data_read_q <= 1'b0;
    end
  end

  assign pready_o = held_q;
  assign pslverr_o = held_q && error_q;
  assign prdata_o = data_read_q ? capture_read_data_i : rdata_q;

  // the capture ram is read in the setup phase and answers in the access phase
  assign capture_read_o = take && !pwrite_i && data_hit && aligned && !capture_filling_i;
  assign capture_read_addr_o = capture_addr_q;

  logic write_ok;
  assign write_ok = complete && write_q && !error_q;

  // shadow copies move to the active set together
  logic apply;
  logic application;
  logic hold;
  logic shadow_write;
  logic commit_write;
  logic quiet;

  assign quiet = active_q[SET_CTRL][CTRL_SRST] ||
      acq_status_i.state == ACQ_LOS || acq_status_i.state == ACQ_TIMING;
  assign application = quiet || (frame_status_i.locked ? boundary_i : adapt_status_i.bank_swap);
  assign hold = active_q[SET_CTRL][CTRL_HOLD];
  assign apply = shadow_pending_q && application && (!hold || commit_pending_q);
  assign commit_write = write_ok && setting_hit_q[SET_CTRL] && pstrb_i[0] && pwdata_i[CTRL_COMMIT];

  always_comb begin
    shadow_write = 1'b0;
    for (int index = 0; index < SETTINGS; index++) begin
      if (setting_desc(index).shadowed && setting_hit_q[index] && write_ok) begin
        shadow_write = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_pending_q <= 1'b0;
    end else if (shadow_write) begin
      shadow_pending_q <= 1'b1;
    end else if (apply) begin
      shadow_pending_q <= 1'b0;
    end
  end

  // a commit waits for the next application event, pending copies or not
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q <= 1'b0;
    end else if (commit_write) begin
      commit_pending_q <= 1'b1;
    end else if (application) begin
      commit_pending_q <= 1'b0;
    end
  end

  for (genvar index = 0; index < SETTINGS; index++) begin : g_setting
    localparam setting_desc_t DESC = setting_desc(index);
    localparam word_t RESET = setting_reset(index);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        setting_q[index] <= RESET;
      end else if (write_ok && setting_hit_q[index]) begin
        setting_q[index] <= strobe_merge(setting_q[index], pwdata_i, pstrb_i) & DESC.mask;
      end
    end

    if (DESC.shadowed) begin : g_shadow
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          active_q[index] <= RESET;
        end else if (apply) begin
          active_q[index] <= setting_q[index];
        end
      end
    end else begin : g_direct
      assign active_q[index] = setting_q[index];
    end

    `MKB_ASSERT_INIT(reset_within_mask, (RESET & ~DESC.mask) == '0)
    `MKB_ASSERT_INIT(reset_legal, setting_legal(index, RESET))
  end

  // capture address, incremented by every data read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_addr_q <= '0;
    end else if (write_ok && capture_addr_hit_q) begin
      capture_addr_q <= CAPTURE_ADDR_W'(strobe_merge(word_t'(capture_addr_q), pwdata_i, pstrb_i));
    end else if (complete && data_read_q) begin
      capture_addr_q <= capture_addr_q + 1'b1;
    end
  end

  // capture commands
  logic arm_q;
  logic trigger_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q <= 1'b0;
      trigger_q <= 1'b0;
    end else begin
      arm_q <= write_ok && command_hit_q && pstrb_i[0] && pwdata_i[CMD_ARM];
      trigger_q <= write_ok && command_hit_q && pstrb_i[0] && pwdata_i[CMD_TRIGGER];
    end
  end

  assign capture_arm_o = arm_q;
  assign capture_trigger_o = trigger_q;

  // events, registered once
  logic [STATUS_BITS-1:0] event_d;
  logic [STATUS_BITS-1:0] event_q;
  logic [COUNTERS-1:0][COUNT_STEP_W-1:0] step_d;
  logic [COUNTERS-1:0][COUNT_STEP_W-1:0] step_q;
  logic done_q;
  logic locked_q;
  logic locked;

  assign locked = acq_status_i.state == ACQ_LOCKED;

  always_comb begin
    event_d = '0;
    event_d[ST_OVERFLOW] = output_status_i.overflow_event;
    event_d[ST_ABORT] = output_status_i.abort_event;
    event_d[ST_SLIP_X] = slip_status_i.slip_event[0];
    event_d[ST_SLIP_Y] = slip_status_i.slip_event[1];
    event_d[ST_PREAMBLE_MISS] = frame_status_i.preamble_miss;
    event_d[ST_LOCK_LOST] = acq_status_i.lock_lost;
    event_d[ST_RELOCK] = acq_status_i.relock;
    event_d[ST_SINGULAR] = adapt_status_i.singular_event;
    event_d[ST_TIMEOUT] = acq_status_i.timeout;
    event_d[ST_CAPTURE_DONE] = capture_done_i && !done_q;
    event_d[ST_LOS] = ingress_status_i.los;
    event_d[ST_LOCKED] = locked && !locked_q;
    event_d[ST_MONITOR] = monitor_status_i.update;
    event_d[ST_SF_DROPPED] = output_status_i.sf_dropped;
    event_d[ST_SNR_LOW] = monitor_status_i.snr_low;
    event_d[ST_PHASE_VAR_HIGH] = monitor_status_i.phase_var_high;
    event_d[ST_GUARD_LIMIT] = acq_status_i.guard_limit;
    event_d[ST_RETURN_LIMIT] = acq_status_i.return_limit;

    step_d = '0;
    step_d[CNT_SLIP_X] = COUNT_STEP_W'(slip_status_i.slip_event[0]);
    step_d[CNT_SLIP_Y] = COUNT_STEP_W'(slip_status_i.slip_event[1]);
    step_d[CNT_PILOT_ERRORS_X] = slip_status_i.pilot_seen[0] ? slip_status_i.pilot_bit_errors[0] : '0;
    step_d[CNT_PILOT_ERRORS_Y] = slip_status_i.pilot_seen[1] ? slip_status_i.pilot_bit_errors[1] : '0;
    step_d[CNT_DROPPED_SF] = COUNT_STEP_W'(output_status_i.sf_dropped);
    step_d[CNT_ABORTS] = COUNT_STEP_W'(output_status_i.abort_event);
    step_d[CNT_OVERFLOWS] = COUNT_STEP_W'(output_status_i.overflow_event);
    step_d[CNT_PREAMBLE_MISSES] = COUNT_STEP_W'(frame_status_i.preamble_miss);
    step_d[CNT_LOCK_LOSSES] = COUNT_STEP_W'(acq_status_i.lock_lost);
    step_d[CNT_RELOCKS] = COUNT_STEP_W'(acq_status_i.relock);
    step_d[CNT_TIMEOUTS] = COUNT_STEP_W'(acq_status_i.timeout);
    step_d[CNT_SINGULAR] = COUNT_STEP_W'(adapt_status_i.singular_event);
    step_d[CNT_GUARD_LIMIT] = COUNT_STEP_W'(acq_status_i.guard_limit);
    step_d[CNT_RETURN_LIMIT] = COUNT_STEP_W'(acq_status_i.return_limit);
    step_d[CNT_EARLY_LOSSES] = COUNT_STEP_W'(acq_status_i.early_loss);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q  <= '0;
      step_q   <= '0;
      done_q   <= 1'b0;
      locked_q <= 1'b0;
    end else begin
      event_q  <= event_d;
      step_q   <= step_d;
      done_q   <= capture_done_i;
      locked_q <= locked;
    end
  end

  mkb_regs_status u_status (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .event_i      (event_q),
      .clear_i      (write_ok && status_hit_q),
      .clear_mask_i (STATUS_BITS'(pwdata_i & strobe_mask(pstrb_i))),
      .count_step_i (step_q),
      .count_clear_i(write_ok && |pstrb_i ? counter_hit_q : '0),
      .sticky_o     (sticky),
      .count_o      (count)
  );

  assign irq_o = |(sticky & active_q[SET_IRQ_ENABLE][STATUS_BITS-1:0]);

  // software reset copies
  // Each unit reads its own copy, loaded in the same clock as the CTRL bit, so
  // that no single register drives the reset of the whole datapath. The keep
  // attribute stops synthesis from merging the equal copies.
  localparam word_t CTRL_RESET = setting_reset(SET_CTRL);

  word_t ctrl_write;
  (* keep *)srst_t srst_q;

  assign ctrl_write = strobe_merge(setting_q[SET_CTRL], pwdata_i, pstrb_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srst_q <= {$bits(srst_t) {CTRL_RESET[CTRL_SRST]}};
    end else if (write_ok && setting_hit_q[SET_CTRL]) begin
      srst_q <= {$bits(srst_t) {ctrl_write[CTRL_SRST]}};
    end
  end

  assign srst_o = srst_q;

  // settings to the units
  always_comb begin
    cfg_o = '0;
    cfg_o.modulation = modulation_e'(active_q[SET_MODULATION][0]);

    cfg_o.ingress.int_delay_xi = active_q[SET_INGRESS_DELAY][4:0];
    cfg_o.ingress.int_delay_xq = active_q[SET_INGRESS_DELAY][12:8];
    cfg_o.ingress.int_delay_yi = active_q[SET_INGRESS_DELAY][20:16];
    cfg_o.ingress.int_delay_yq = active_q[SET_INGRESS_DELAY][28:24];
    cfg_o.ingress.frac_xi = active_q[SET_INGRESS_FRAC][7:0];
    cfg_o.ingress.frac_xq = active_q[SET_INGRESS_FRAC][15:8];
    cfg_o.ingress.frac_yi = active_q[SET_INGRESS_FRAC][23:16];
    cfg_o.ingress.frac_yq = active_q[SET_INGRESS_FRAC][31:24];
    cfg_o.ingress.dc_leak_shift = active_q[SET_INGRESS_LOOP][3:0];
    cfg_o.ingress.iq_step_shift = active_q[SET_INGRESS_LOOP][11:8];
    cfg_o.ingress.agc_step_shift = active_q[SET_INGRESS_LOOP][19:16];
    cfg_o.ingress.agc_target = active_q[SET_INGRESS_AGC][15:0];
    cfg_o.ingress.los_threshold = active_q[SET_INGRESS_LOS][15:0];
    cfg_o.ingress.los_window_shift = active_q[SET_INGRESS_LOS][LOS_WINDOW_SHIFT_LSB+:SHIFT_FIELD_W];
    cfg_o.ingress.los_set_windows = active_q[SET_INGRESS_LOS][LOS_SET_WINDOWS_LSB+:LOS_COUNT_W];
    cfg_o.ingress.los_clear_windows = active_q[SET_INGRESS_LOS][LOS_CLEAR_WINDOWS_LSB+:LOS_COUNT_W];

    cfg_o.ted.kp_shift = active_q[SET_TED_GAIN][3:0];
    cfg_o.ted.ki_shift = active_q[SET_TED_GAIN][12:8];
    cfg_o.ted.lock_error_limit = active_q[SET_TED_LOCK_ERROR][15:0];
    cfg_o.ted.lock_drift_limit = active_q[SET_TED_LOCK_DRIFT][15:0];
    cfg_o.ted.lock_window = active_q[SET_TED_LOCK_WINDOW][15:0];

    cfg_o.adapt.mu = active_q[SET_ADAPT_MU][15:0];
    cfg_o.adapt.mu_dd = active_q[SET_ADAPT_MU][31:16];
    cfg_o.adapt.leak_shift = active_q[SET_ADAPT_LEAK][4:0];
    cfg_o.adapt.bypass = active_q[SET_ADAPT_BYPASS][0];
    cfg_o.adapt.cma_radius = active_q[SET_ADAPT_CMA_RADIUS][15:0];
    cfg_o.adapt.rde_radius_inner = active_q[SET_ADAPT_RDE_INNER][15:0];
    cfg_o.adapt.rde_radius_middle = active_q[SET_ADAPT_RDE_MIDDLE][15:0];
    cfg_o.adapt.rde_radius_outer = active_q[SET_ADAPT_RDE_OUTER][15:0];
    cfg_o.adapt.singular_threshold = active_q[SET_ADAPT_SINGULAR][15:0];
    cfg_o.adapt.singular_enable = active_q[SET_ADAPT_SINGULAR][SINGULAR_ENABLE_BIT];

    cfg_o.foe.leak_shift = active_q[SET_FOE_LEAK][3:0];
    cfg_o.foe.ring_inner_low = active_q[SET_FOE_RING_INNER][15:0];
    cfg_o.foe.ring_inner_high = active_q[SET_FOE_RING_INNER][31:16];
    cfg_o.foe.ring_outer_low = active_q[SET_FOE_RING_OUTER][15:0];
    cfg_o.foe.ring_outer_high = active_q[SET_FOE_RING_OUTER][31:16];
    cfg_o.foe.step_value = active_q[SET_FOE_STEP][NCO_W-1:0];
    cfg_o.foe.step_override = active_q[SET_FOE_STEP][31];

    cfg_o.cpr.alpha = active_q[SET_CPR_ALPHA][ALPHA_W-1:0];
    cfg_o.cpr.window = active_q[SET_CPR_WINDOW][WINDOW_W-1:0];
    cfg_o.cpr.joint = active_q[SET_CPR_WINDOW][CPR_JOINT_BIT];
    cfg_o.cpr.magnitude_floor = active_q[SET_CPR_FLOOR][15:0];
    cfg_o.cpr.relative_leak_shift = active_q[SET_CPR_RELATIVE_LEAK][3:0];

    cfg_o.frame.detect_threshold = active_q[SET_FRAME_THRESHOLD][6:0];
    cfg_o.frame.check_threshold = active_q[SET_FRAME_THRESHOLD][14:8];
    cfg_o.frame.miss_limit = active_q[SET_FRAME_THRESHOLD][19:16];

    cfg_o.slip.enable = active_q[SET_SLIP_ENABLE][0];

    cfg_o.demap.scale_override = active_q[SET_DEMAP_CTRL][0];
    cfg_o.demap.scale_x = active_q[SET_DEMAP_SCALE][15:0];
    cfg_o.demap.scale_y = active_q[SET_DEMAP_SCALE][31:16];

    cfg_o.monitor.window_log2 = active_q[SET_MONITOR_WINDOW][3:0];
    cfg_o.monitor.snr_low = active_q[SET_MONITOR_LIMITS][15:0];
    cfg_o.monitor.phase_var_high = active_q[SET_MONITOR_LIMITS][31:16];

    cfg_o.acq.manual = active_q[SET_ACQ_CTRL][0];
    cfg_o.acq.manual_state = acq_state_e'(active_q[SET_ACQ_CTRL][ACQ_STATE_LSB+:ACQ_STATE_W]);
    cfg_o.acq.guard_restarts = active_q[SET_ACQ_GUARD][7:0];
    cfg_o.acq.frame_returns = active_q[SET_ACQ_RETURNS][7:0];
    cfg_o.acq.timeout_timing = active_q[SET_ACQ_TIMEOUT_TIMING][19:0];
    cfg_o.acq.timeout_cma = active_q[SET_ACQ_TIMEOUT_CMA][19:0];
    cfg_o.acq.timeout_foe = active_q[SET_ACQ_TIMEOUT_FOE][19:0];
    cfg_o.acq.timeout_rde = active_q[SET_ACQ_TIMEOUT_RDE][19:0];
    cfg_o.acq.timeout_frame = active_q[SET_ACQ_TIMEOUT_FRAME][19:0];
    cfg_o.acq.timeout_dd = active_q[SET_ACQ_TIMEOUT_DD][19:0];
    cfg_o.acq.cma_blocks = active_q[SET_ACQ_CMA_BLOCKS][15:0];
    cfg_o.acq.foe_settle_blocks = active_q[SET_ACQ_FOE_BLOCKS][15:0];
    cfg_o.acq.rde_blocks = active_q[SET_ACQ_RDE_BLOCKS][15:0];
    cfg_o.acq.dd_blocks = active_q[SET_ACQ_DD_BLOCKS][15:0];
    cfg_o.acq.pilot_error_limit = active_q[SET_ACQ_PILOT_LIMIT][15:0];
    cfg_o.acq.pilot_window_log2 = active_q[SET_ACQ_PILOT_WINDOW][3:0];

    capture_cfg_o = '0;
    capture_cfg_o.arm = active_q[SET_CAPTURE_CTRL][0];
    capture_cfg_o.source_cpr = active_q[SET_CAPTURE_CTRL][CAP_SOURCE_CPR];
    capture_cfg_o.trigger_software = active_q[SET_CAPTURE_CTRL][CAP_TRIGGER_SOFTWARE];
    capture_cfg_o.trigger_slip = active_q[SET_CAPTURE_CTRL][CAP_TRIGGER_SLIP];
    capture_cfg_o.trigger_lock_loss = active_q[SET_CAPTURE_CTRL][CAP_TRIGGER_LOCK_LOSS];
  end

  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, frame_status_i.sf_boundary, frame_status_i.quadrant,
                          slip_status_i.pilot_count};

  // apb protocol
  `MKB_ASSERT(access_after_setup, held_q |-> psel_i && penable_i, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(take_and_complete, take && complete, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(error_without_ready, pslverr_o && !pready_o, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(read_while_filling, capture_read_o && capture_filling_i, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(apply_during_write, apply && shadow_write && !shadow_pending_q, clk_i, rst_ni)

  // shadow hold and commit
  `MKB_ASSERT_NEVER(apply_held, apply && hold && !commit_pending_q, clk_i, rst_ni)
  `MKB_ASSERT(commit_taken, application && !commit_write |=> !commit_pending_q, clk_i, rst_ni)
  `MKB_ASSERT(commit_kept, commit_write |=> commit_pending_q, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(ready_known, pready_o, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(irq_known, irq_o, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(srst_known, srst_o, clk_i, rst_ni)
  `MKB_ASSERT(srst_copies_equal, srst_q == {$bits(srst_t) {active_q[SET_CTRL][CTRL_SRST]}}, clk_i,
              rst_ni)
  `MKB_ASSERT_INIT(ctrl_not_shadowed, !setting_desc(SET_CTRL).shadowed)

endmodule
