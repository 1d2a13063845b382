module tb_regs;

  import mkb_pkg::*;

  // register table of the test build, typed from the register map chapter
  typedef struct {
    string name;
    int unsigned addr;
    int unsigned reset;
    int unsigned mask;
    bit shadowed;
  } reg_entry_t;

  localparam int unsigned SETTING_COUNT = 50;
  reg_entry_t settings[SETTING_COUNT] = '{
      '{"CTRL", 'h004, 'h0, 'h1, 0},
      '{"IRQ_ENABLE", 'h00C, 'h0, 'h3FFFF, 0},
      '{"MODULATION", 'h100, 'h0, 'h1, 1},
      '{"INGRESS_DELAY", 'h110, 'h0, 'h1F1F1F1F, 0},
      '{"INGRESS_FRAC", 'h114, 'h0, 'hFFFFFFFF, 0},
      '{"INGRESS_LOOP", 'h118, 'h0008090A, 'h000F0F0F, 0},
      '{"INGRESS_AGC_TARGET", 'h11C, 32768, 'hFFFF, 0},
      '{"INGRESS_LOS_THRESHOLD", 'h120, 'h0246_0040, 'h0FFF_FFFF, 0},
      '{"TED_GAIN", 'h130, 'h0D04, 'h1F0F, 0},
      '{"TED_LOCK_ERROR", 'h134, 2048, 'hFFFF, 0},
      '{"TED_LOCK_DRIFT", 'h138, 16384, 'hFFFF, 0},
      '{"TED_LOCK_WINDOW", 'h13C, 1024, 'hFFFF, 0},
      '{"ADAPT_MU", 'h140, 'h0400_0400, 'hFFFFFFFF, 1},
      '{"ADAPT_LEAK", 'h144, 0, 'h1F, 1},
      '{"ADAPT_BYPASS", 'h148, 0, 'h1, 0},
      '{"ADAPT_CMA_RADIUS", 'h14C, 256, 'hFFFF, 0},
      '{"ADAPT_RDE_INNER", 'h150, 51, 'hFFFF, 0},
      '{"ADAPT_RDE_MIDDLE", 'h154, 256, 'hFFFF, 0},
      '{"ADAPT_RDE_OUTER", 'h158, 461, 'hFFFF, 0},
      '{"ADAPT_SINGULAR", 'h15C, 'h0001_0400, 'h1_FFFF, 0},
      '{"FOE_LEAK", 'h160, 12, 'hF, 0},
      '{"FOE_RING_INNER", 'h164, 'h08610000, 'hFFFFFFFF, 0},
      '{"FOE_RING_OUTER", 'h168, 'hFFFF15EF, 'hFFFFFFFF, 0},
      '{"FOE_STEP", 'h16C, 0, 'h800FFFFF, 0},
      '{"CPR_ALPHA", 'h180, 'h7333, 'hFFFF, 1},
      '{"CPR_WINDOW", 'h184, 10, 'h13F, 1},
      '{"CPR_FLOOR", 'h188, 0, 'hFFFF, 0},
      '{"CPR_RELATIVE_LEAK", 'h18C, 4, 'hF, 0},
      '{"FRAME_THRESHOLD", 'h1A0, 'h00022130, 'h000F7F7F, 1},
      '{"SLIP_ENABLE", 'h1B0, 1, 'h1, 0},
      '{"DEMAP_CTRL", 'h1C0, 1, 'h1, 1},
      '{"DEMAP_SCALE", 'h1C4, 'h0A000A00, 'hFFFFFFFF, 1},
      '{"MONITOR_WINDOW", 'h1D0, 12, 'hF, 0},
      '{"MONITOR_LIMITS", 'h1D4, 'hFFFF0000, 'hFFFFFFFF, 0},
      '{"ACQ_CTRL", 'h200, 0, 'hF01, 0},
      '{"ACQ_TIMEOUT_TIMING", 'h204, 8192, 'hFFFFF, 0},
      '{"ACQ_TIMEOUT_CMA", 'h208, 2048, 'hFFFFF, 0},
      '{"ACQ_TIMEOUT_FOE", 'h20C, 12288, 'hFFFFF, 0},
      '{"ACQ_TIMEOUT_RDE", 'h210, 2048, 'hFFFFF, 0},
      '{"ACQ_TIMEOUT_FRAME", 'h214, 6240, 'hFFFFF, 0},
      '{"ACQ_TIMEOUT_DD", 'h218, 2400, 'hFFFFF, 0},
      '{"ACQ_CMA_BLOCKS", 'h220, 64, 'hFFFF, 0},
      '{"ACQ_FOE_BLOCKS", 'h224, 384, 'hFFFF, 0},
      '{"ACQ_RDE_BLOCKS", 'h228, 64, 'hFFFF, 0},
      '{"ACQ_DD_BLOCKS", 'h22C, 64, 'hFFFF, 0},
      '{"ACQ_PILOT_LIMIT", 'h230, 100, 'hFFFF, 0},
      '{"ACQ_PILOT_WINDOW", 'h234, 8, 'hF, 0},
      '{"ACQ_GUARD", 'h238, 8, 'hFF, 0},
      '{"ACQ_RETURNS", 'h23C, 4, 'hFF, 0},
      '{"CAPTURE_CTRL", 'h300, 'h101, 'h711, 0}
  };

  localparam int unsigned ADDR_ID = 'h000;
  localparam int unsigned ADDR_INGRESS_DELAY = 'h110;
  localparam int unsigned ADDR_INGRESS_LOOP = 'h118;
  localparam int unsigned ADDR_INGRESS_AGC_TARGET = 'h11C;
  localparam int unsigned ADDR_INGRESS_LOS_THRESHOLD = 'h120;
  localparam int unsigned ADDR_CPR_ALPHA = 'h180;
  localparam int unsigned ADDR_CPR_WINDOW = 'h184;
  localparam int unsigned ADDR_MONITOR_WINDOW = 'h1D0;
  localparam int unsigned ADDR_ACQ_CTRL = 'h200;
  localparam int unsigned ADDR_ACQ_GUARD = 'h238;
  localparam int unsigned ADDR_CNT_GUARD_LIMIT = 'h070;
  localparam int unsigned ADDR_ACQ_RETURNS = 'h23C;
  localparam int unsigned ADDR_CNT_RETURN_LIMIT = 'h074;
  localparam int unsigned ADDR_CNT_EARLY_LOSSES = 'h078;
  localparam int unsigned ADDR_STATUS = 'h008;
  localparam int unsigned ADDR_STATE = 'h010;
  localparam int unsigned ADDR_SLIP_X = 'h040;
  localparam int unsigned ADDR_SLIP_Y = 'h044;
  localparam int unsigned ADDR_PILOT_X = 'h048;
  localparam int unsigned ADDR_CAPTURE_CMD = 'h304;
  localparam int unsigned ADDR_CAPTURE_STATUS = 'h308;
  localparam int unsigned ADDR_CAPTURE_ADDR = 'h30C;
  localparam int unsigned ADDR_CAPTURE_DATA = 'h310;
  localparam int unsigned ID_TEST_BUILD = 'h040F_0401;
  localparam int unsigned STATE_PENDING = 11;
  localparam int unsigned STATE_COMMIT = 15;
  localparam int unsigned ADDR_CTRL = 'h004;
  localparam int unsigned ADDR_ADAPT_LEAK = 'h144;
  localparam int unsigned CTRL_SRST = 'h1;
  localparam int unsigned CTRL_HOLD = 'h2;
  localparam int unsigned CTRL_COMMIT = 'h4;
  localparam int unsigned BIT_SLIP_X = 2;
  localparam int unsigned BIT_LOCK_LOST = 5;
  localparam int unsigned BIT_CAPTURE_DONE = 9;
  localparam int unsigned BIT_GUARD_LIMIT = 16;
  localparam int unsigned BIT_RETURN_LIMIT = 17;
  localparam int unsigned STATUS_ALL = 'h3FFFF;
  localparam int unsigned COUNTER_COUNT = 14;
  localparam int unsigned CAPTURE_SYMBOLS = 4096;

  logic clk;
  initial clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // apb
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  srst_t srst;

  // status inputs
  logic boundary = 1'b0;
  ingress_status_t ingress_status = '0;
  ted_status_t ted_status = '0;
  adapt_status_t adapt_status = '0;
  foe_status_t foe_status = '0;
  cpr_status_t cpr_status = '0;
  frame_status_t frame_status = '0;
  slip_status_t slip_status = '0;
  output_status_t output_status = '0;
  monitor_status_t monitor_status = '0;
  acq_status_t acq_status = '0;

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
  logic trigger_slip = 1'b0;

  meta_t eq_meta = '0;
  sym_beat_t eq_sym = '0;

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
      .boundary_i         (boundary),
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
      .foe_status_i       (foe_status),
      .cpr_status_i       (cpr_status),
      .frame_status_i     (frame_status),
      .slip_status_i      (slip_status),
      .output_status_i    (output_status),
      .monitor_status_i   (monitor_status),
      .acq_status_i       (acq_status)
  );

  mkb_capture u_capture (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .srst_i             (srst.capture),
      .cfg_i              (capture_cfg),
      .arm_i              (capture_arm),
      .trigger_software_i (capture_trigger),
      .trigger_slip_i     (trigger_slip),
      .trigger_lock_loss_i(1'b0),
      .eq_meta_i          (eq_meta),
      .eq_sym_i           (eq_sym),
      .cpr_meta_i         (META_IDLE),
      .cpr_z_i            ('0),
      .read_i             (capture_read),
      .read_addr_i        (capture_read_addr),
      .read_data_o        (capture_read_data),
      .armed_o            (capture_armed),
      .filling_o          (capture_filling),
      .done_o             (capture_done)
  );

  int errors = 0;
  int checks = 0;
  int waits;

  // events present at the edge that completes a write
  bit write_edge_boundary;
  bit write_edge_bank_swap;
  bit write_edge_event;
  bit irq_dropped;
  bit watch_irq = 1'b0;
  int unsigned edge_count = 0;
  int unsigned lock_lost_edge = 0;
  int unsigned guard_limit_edge = 0;
  bit write_edge_guard_limit;

  // by the registering rule, an event sampled at one edge sets its bit at the next
  int unsigned slip_edge = 0;
  int unsigned command_edge = 0;
  int unsigned data_setup_edge = 0;
  int unsigned srst_edge = 0;

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (acq_status.lock_lost) lock_lost_edge <= edge_count;
    if (acq_status.guard_limit) guard_limit_edge <= edge_count;
    if (trigger_slip) slip_edge <= edge_count;
    if (psel && penable && pready && pwrite && paddr == 12'(ADDR_CAPTURE_CMD))
      command_edge <= edge_count;
    if (psel && penable && pready && pwrite && paddr == 12'h004) srst_edge <= edge_count;
    if (psel && !penable && !pwrite && paddr == 12'(ADDR_CAPTURE_DATA))
      data_setup_edge <= edge_count;
    if (psel && penable && pready && pwrite) begin
      write_edge_boundary <= boundary;
      write_edge_bank_swap <= adapt_status.bank_swap;
      write_edge_event <= acq_status.lock_lost === 1'b0 && lock_lost_edge + 1 == edge_count;
      write_edge_guard_limit <= acq_status.guard_limit === 1'b0 &&
          guard_limit_edge + 1 == edge_count;
    end
    if (watch_irq && !irq) irq_dropped <= 1'b1;
  end

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("error: %s", what);
    end
  endtask

  // one transfer, driven at the falling edge and sampled in the access phase
  task automatic apb(input bit write, input int unsigned addr, input int unsigned data,
                     input logic [3:0] strobe, output int unsigned rdata, output bit error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = 12'(addr);
    pwdata = data;
    pstrb = write ? strobe : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    #1;
    while (!pready) begin
      waits++;
      @(negedge clk);
      #1;
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(int unsigned addr, int unsigned data, logic [3:0] strobe = 4'hF,
                           bit expect_error = 0);
    int unsigned rdata;
    bit error;
    apb(1, addr, data, strobe, rdata, error);
    check(error == expect_error, $sformatf("write 0x%03x = 0x%08x pslverr %0d", addr, data, error));
  endtask

  task automatic read_reg(int unsigned addr, output int unsigned data, input bit expect_error = 0);
    bit error;
    apb(0, addr, 0, 4'h0, data, error);
    check(error == expect_error, $sformatf("read 0x%03x pslverr %0d", addr, error));
  endtask

  task automatic expect_reg(int unsigned addr, int unsigned expected, string what);
    int unsigned data;
    read_reg(addr, data);
    check(data == expected, $sformatf(
          "%s at 0x%03x reads 0x%08x, expected 0x%08x", what, addr, data, expected));
  endtask

  // A write at the edge of a range is taken and reads back, and the write
  // just beyond it is refused and leaves that value.
  task automatic range_edge(string what, int unsigned addr, int unsigned limit, int unsigned beyond,
                            int unsigned mask);
    write_reg(addr, limit);
    expect_reg(addr, limit & mask, $sformatf("%s at the edge", what));
    write_reg(addr, beyond, 4'hF, 1);
    expect_reg(addr, limit & mask, $sformatf("%s after a write beyond the edge", what));
  endtask

  // an edge that is also the largest value of its field
  task automatic range_top(string what, int unsigned addr, int unsigned limit, int unsigned mask);
    write_reg(addr, limit);
    expect_reg(addr, limit & mask, $sformatf("%s at the edge", what));
  endtask

  // A shadowed write whose access phase is the clock of an application
  // event, driven by the boundary or by the block tick.
  task automatic write_at_event(int unsigned addr, int unsigned data, bit block_tick,
                                int unsigned lead = 0);
    fork
      write_reg(addr, data);
      begin
        @(negedge clk);
        @(negedge clk);
        repeat (lead) @(negedge clk);
        if (block_tick) adapt_status.bank_swap = 1'b1;
        else boundary = 1'b1;
        @(negedge clk);
        adapt_status.bank_swap = 1'b0;
        boundary = 1'b0;
      end
    join
  endtask

  task automatic pulse_boundary();
    @(negedge clk);
    boundary = 1'b1;
    @(negedge clk);
    boundary = 1'b0;
  endtask

  task automatic expect_pending(bit expected, string what);
    int unsigned data;
    read_reg(ADDR_STATE, data);
    check(data[STATE_PENDING] == expected, $sformatf(
          "%s: STATE pending %0d", what, data[STATE_PENDING]));
  endtask

  task automatic expect_commit(bit expected, string what);
    int unsigned data;
    read_reg(ADDR_STATE, data);
    check(data[STATE_COMMIT] == expected, $sformatf(
          "%s: STATE commit pending %0d", what, data[STATE_COMMIT]));
  endtask

  // clocks in which any shadowed field of cfg_o changed
  logic [63:0] shadow_view;
  logic [63:0] shadow_view_q;
  int unsigned shadow_changes = 0;

  assign shadow_view = {
    cfg.modulation,
    cfg.adapt.leak_shift,
    cfg.cpr.alpha,
    cfg.cpr.window,
    cfg.cpr.joint,
    cfg.frame.detect_threshold,
    cfg.demap.scale_x
  };

  always @(negedge clk) begin
    shadow_view_q <= shadow_view;
    if (rst_n && shadow_view !== shadow_view_q) shadow_changes <= shadow_changes + 1;
  end

  // capture stimulus: component c of symbol time s
  function automatic logic signed [SYM_W-1:0] component(int unsigned s, int unsigned c);
    return SYM_W'(((s * 37 + c * 1013) % 4096) - 2048);
  endfunction

  function automatic int unsigned sliced(logic signed [SYM_W-1:0] value);
    int rounded;
    rounded = (int'(value) + 2) >>> 2;
    if (rounded > 127) rounded = 127;
    if (rounded < -128) rounded = -128;
    return 32'(rounded) & 'hFF;
  endfunction

  function automatic int unsigned expected_slot(int unsigned s, int unsigned offset);
    int unsigned word = 0;
    for (int c = 0; c < 4; c++) word |= sliced(component(s + offset, c)) << (8 * c);
    return word;
  endfunction

  int unsigned beat_count;
  initial beat_count = 0;
  bit stream_on = 1'b0;
  int unsigned stream_offset = 0;

  // continuous beats at the equalizer tap
  always @(negedge clk) begin
    if (stream_on) begin
      eq_meta.valid <= 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        eq_sym[0][lane].re <= component(beat_count * LANES + lane + stream_offset, 0);
        eq_sym[0][lane].im <= component(beat_count * LANES + lane + stream_offset, 1);
        eq_sym[1][lane].re <= component(beat_count * LANES + lane + stream_offset, 2);
        eq_sym[1][lane].im <= component(beat_count * LANES + lane + stream_offset, 3);
      end
      beat_count <= beat_count + 1;
    end else begin
      eq_meta.valid <= 1'b0;
    end
  end

  // requests that meet a change in the same clock
  localparam int unsigned ADDR_CAPTURE_CTRL = 'h300;
  localparam int unsigned ADDR_MON_SIGMA_P = 'h098;
  localparam int unsigned CAPTURE_CTRL_ENABLED = 'h301;
  localparam int unsigned CAPTURE_CTRL_CLEARED = 'h300;
  localparam int unsigned CMD_ARM = 'h1;
  localparam int unsigned CMD_TRIGGER = 'h2;
  localparam int unsigned CAPTURE_ARMED = 'h1;
  localparam int unsigned CAPTURE_FILLING = 'h2;
  localparam int unsigned CAPTURE_DONE = 'h4;
  localparam int unsigned STATE_ACQ_MASK = 'hF;
  localparam int unsigned STATE_TED_LOCKED = 4;
  localparam int unsigned FILL_CLOCKS = CAPTURE_SYMBOLS / LANES;

  int unsigned read_setup_edge;
  int unsigned slip_event_edge;
  int unsigned arm_edge;
  bit arm_in_srst;
  int unsigned capture_ctrl_edge;
  int unsigned enable_fall_edge;
  logic enable_q;
  int unsigned done_rise_edge;
  logic done_q;
  int unsigned fill_count;
  logic filling_q;

  always @(posedge clk) begin
    enable_q  <= capture_cfg.arm;
    done_q    <= capture_done;
    filling_q <= capture_filling;
    if (psel && !penable && !pwrite) read_setup_edge <= edge_count;
    if (slip_status.slip_event[0]) slip_event_edge <= edge_count;
    if (capture_arm) begin
      arm_edge <= edge_count;
      arm_in_srst <= srst.capture;
    end
    if (psel && penable && pready && pwrite && paddr == 12'(ADDR_CAPTURE_CTRL))
      capture_ctrl_edge <= edge_count;
    if (enable_q && !capture_cfg.arm) enable_fall_edge <= edge_count;
    if (capture_done && !done_q) done_rise_edge <= edge_count - 1;
    if (capture_filling && !filling_q) fill_count <= fill_count + 1;
  end

  task automatic pulse_trigger_slip();
    @(negedge clk);
    trigger_slip = 1'b1;
    @(negedge clk);
    trigger_slip = 1'b0;
  endtask

  // ARM and triggers that reach the buffer while SRST is 1
  task automatic arm_in_software_reset();
    int unsigned fills;
    write_reg(ADDR_CAPTURE_CTRL, CAPTURE_CTRL_ENABLED);
    fills = fill_count;
    write_reg(ADDR_CTRL, CTRL_SRST);
    fork
      write_reg(ADDR_CAPTURE_CMD, CMD_ARM | CMD_TRIGGER);
      begin
        repeat (3) @(negedge clk);
        trigger_slip = 1'b1;
        @(negedge clk);
        trigger_slip = 1'b0;
      end
    join
    check(arm_in_srst && arm_edge == command_edge + 1 && slip_edge == arm_edge,
          "ARM, TRIGGER and slip trigger reach the buffer in the software reset");
    @(negedge clk);
    expect_reg(ADDR_CAPTURE_STATUS, 0, "ARM and triggers in the software reset are ignored");

    // the last ARM that can reach the buffer before the write that clears SRST
    write_reg(ADDR_CAPTURE_CMD, CMD_ARM);
    write_reg(ADDR_CTRL, 0);
    check(arm_in_srst && arm_edge + 1 == srst_edge,
          "ARM reaches the buffer in the clock before SRST clears");
    expect_reg(ADDR_CAPTURE_STATUS, 0, "ARM in the software reset leaves the buffer unarmed");
    pulse_trigger_slip();
    repeat (2) @(negedge clk);
    expect_reg(ADDR_CAPTURE_STATUS, 0, "trigger after the software reset starts nothing");
    check(fill_count == fills, "no fill from the software reset on");

    // the same ARM after the software reset
    write_reg(ADDR_CAPTURE_CMD, CMD_ARM);
    repeat (2) @(negedge clk);
    check(!arm_in_srst, "ARM after the software reset");
    expect_reg(ADDR_CAPTURE_STATUS, CAPTURE_ARMED, "ARM after the software reset arms");
  endtask

  // ARM that reaches the buffer during a fill
  task automatic arm_during_fill();
    int unsigned trigger_edge;
    write_reg(ADDR_CAPTURE_CMD, CMD_ARM);
    @(negedge clk);
    expect_reg(ADDR_CAPTURE_STATUS, CAPTURE_ARMED, "armed before the fill");
    pulse_trigger_slip();
    trigger_edge = slip_edge;

    // early in the fill
    write_reg(ADDR_CAPTURE_CMD, CMD_ARM);
    repeat (2) @(negedge clk);
    check(arm_edge > trigger_edge && arm_edge < trigger_edge + FILL_CLOCKS,
          "ARM early in the fill");
    expect_reg(ADDR_CAPTURE_STATUS, CAPTURE_FILLING, "ARM early in the fill is ignored");

    // in the clock of the last write
    wait (edge_count == trigger_edge + FILL_CLOCKS - 1);
    write_reg(ADDR_CAPTURE_CMD, CMD_ARM);
    repeat (2) @(negedge clk);
    check(arm_edge == trigger_edge + 1 + FILL_CLOCKS, "ARM in the clock of the last write");
    expect_reg(ADDR_CAPTURE_STATUS, CAPTURE_DONE, "ARM in the clock of the last write is ignored");
    check(
        done_rise_edge == trigger_edge + 1 + FILL_CLOCKS, $sformatf(
        "done rises with the last write, %0d edges after the trigger", done_rise_edge - trigger_edge
        ));
    pulse_trigger_slip();
    repeat (2) @(negedge clk);
    expect_reg(ADDR_CAPTURE_STATUS, CAPTURE_DONE, "trigger after the ignored ARM starts nothing");

    // in the clock after the last write
    write_reg(ADDR_CAPTURE_CMD, CMD_ARM);
    @(negedge clk);
    expect_reg(ADDR_CAPTURE_STATUS, CAPTURE_ARMED, "armed for the second fill");
    pulse_trigger_slip();
    trigger_edge = slip_edge;
    wait (edge_count == trigger_edge + FILL_CLOCKS);
    write_reg(ADDR_CAPTURE_CMD, CMD_ARM);
    repeat (2) @(negedge clk);
    check(arm_edge == trigger_edge + 2 + FILL_CLOCKS, "ARM in the clock after the last write");
    expect_reg(ADDR_CAPTURE_STATUS, CAPTURE_ARMED, "ARM in the clock after the last write arms");
  endtask

  // enabled trigger in the clock in which a cleared enable reaches the buffer
  task automatic enable_clear_at_trigger();
    int unsigned fills;
    int unsigned lag;
    write_reg(ADDR_CAPTURE_CTRL, CAPTURE_CTRL_ENABLED);
    write_reg(ADDR_CAPTURE_CMD, CMD_ARM);
    @(negedge clk);
    expect_reg(ADDR_CAPTURE_STATUS, CAPTURE_ARMED, "armed before the enable is cleared");
    fills = fill_count;
    fork
      write_reg(ADDR_CAPTURE_CTRL, CAPTURE_CTRL_CLEARED);
      begin
        @(negedge clk);
        for (int clocks = 0; clocks < 8 && capture_cfg.arm; clocks++) @(negedge clk);
        trigger_slip = 1'b1;
        @(negedge clk);
        trigger_slip = 1'b0;
      end
    join
    repeat (2) @(negedge clk);
    lag = enable_fall_edge - capture_ctrl_edge;
    check(slip_edge == enable_fall_edge && capture_cfg.trigger_slip,
          "enabled slip trigger in the clock the cleared enable reaches the buffer");
    repeat (2) @(negedge clk);
    expect_reg(ADDR_CAPTURE_STATUS, 0, "the cleared enable wins over the trigger");
    check(fill_count == fills, "no fill from a trigger that meets the cleared enable");
    write_reg(ADDR_CAPTURE_CTRL, CAPTURE_CTRL_ENABLED);
    pulse_trigger_slip();
    repeat (2) @(negedge clk);
    expect_reg(ADDR_CAPTURE_STATUS, 0, "the cleared enable disarmed the buffer");
    check(fill_count == fills, "no fill after the enable is set again");

    // one clock earlier the trigger finds the enable set and its fill runs to the end
    write_reg(ADDR_CAPTURE_CMD, CMD_ARM);
    @(negedge clk);
    expect_reg(ADDR_CAPTURE_STATUS, CAPTURE_ARMED, "armed before the second clear");
    fork
      write_reg(ADDR_CAPTURE_CTRL, CAPTURE_CTRL_CLEARED);
      begin
        repeat (lag + 1) @(negedge clk);
        trigger_slip = 1'b1;
        @(negedge clk);
        trigger_slip = 1'b0;
      end
    join
    repeat (2) @(negedge clk);
    check(slip_edge + 1 == enable_fall_edge,
          "slip trigger in the clock before the cleared enable reaches the buffer");
    wait (capture_done);
    @(negedge clk);
    check(fill_count == fills + 1, "the trigger ahead of the clear starts one fill");
    expect_reg(ADDR_CAPTURE_STATUS, CAPTURE_DONE, "the fill ahead of the clear finishes");
    write_reg(ADDR_CAPTURE_CTRL, CAPTURE_CTRL_ENABLED);
  endtask

  // a read whose setup phase ends lead edges after a slip event on X is sampled
  task automatic read_after_slip_event(int unsigned addr, int unsigned lead,
                                       output int unsigned data);
    fork
      begin
        repeat (lead) @(negedge clk);
        read_reg(addr, data);
      end
      begin
        @(negedge clk);
        slip_status.slip_event = 2'b01;
        @(negedge clk);
        slip_status.slip_event = 2'b00;
      end
    join
    check(slip_event_edge + lead == read_setup_edge, $sformatf(
          "read of 0x%03x set up %0d clocks after the slip event", addr, lead));
  endtask

  task automatic read_at_change();
    int unsigned data;
    int unsigned old_value;
    int unsigned new_value;
    int unsigned change_edge;

    // STATUS, whose bit is set at the edge that ends the setup phase
    write_reg(ADDR_STATUS, STATUS_ALL);
    read_reg(ADDR_STATUS, old_value);
    read_after_slip_event(ADDR_STATUS, 1, data);
    check(data == old_value, $sformatf("STATUS read in the clock of the set returns 0x%08x", data));
    expect_reg(ADDR_STATUS, old_value | 1 << BIT_SLIP_X, "the next STATUS read shows SLIP_X");
    write_reg(ADDR_STATUS, STATUS_ALL);
    read_after_slip_event(ADDR_STATUS, 2, data);
    check(data == 1 << BIT_SLIP_X, $sformatf(
          "STATUS read in the clock after the set returns 0x%08x", data));
    write_reg(ADDR_STATUS, STATUS_ALL);

    // a counter, counted at the same edge
    read_reg(ADDR_SLIP_X, old_value);
    read_after_slip_event(ADDR_SLIP_X, 1, data);
    check(data == old_value, $sformatf(
          "CNT_SLIP_X read in the clock of the count returns %0d, expected %0d", data, old_value));
    expect_reg(ADDR_SLIP_X, old_value + 1, "the next CNT_SLIP_X read shows the count");
    read_after_slip_event(ADDR_SLIP_X, 2, data);
    check(data == old_value + 2, $sformatf(
          "CNT_SLIP_X read in the clock after the count returns %0d, expected %0d",
          data,
          old_value + 2
          ));
    write_reg(ADDR_STATUS, STATUS_ALL);

    // STATE, from status inputs that change just after the edge that ends the setup phase
    read_reg(ADDR_STATE, old_value);
    check((old_value & STATE_ACQ_MASK) == int'(ACQ_CMA) && !old_value[STATE_TED_LOCKED],
          "STATE before the change");
    fork
      read_reg(ADDR_STATE, data);
      begin
        @(negedge clk);
        @(posedge clk);
        change_edge = edge_count;
        #1;
        acq_status.state  = ACQ_FOE;
        ted_status.locked = 1'b1;
      end
    join
    check(change_edge == read_setup_edge, "STATE read set up in the clock of the change");
    check(data == old_value, $sformatf(
          "STATE read in the clock of the change returns 0x%08x, expected 0x%08x", data, old_value
          ));
    new_value = old_value & ~(STATE_ACQ_MASK | 1 << STATE_TED_LOCKED);
    new_value |= int'(ACQ_FOE) | 1 << STATE_TED_LOCKED;
    expect_reg(ADDR_STATE, new_value, "the next STATE read shows the change");
    acq_status.state  = ACQ_CMA;
    ted_status.locked = 1'b0;

    // a monitor word
    read_reg(ADDR_MON_SIGMA_P, old_value);
    fork
      read_reg(ADDR_MON_SIGMA_P, data);
      begin
        @(negedge clk);
        @(posedge clk);
        change_edge = edge_count;
        #1;
        monitor_status.sigma_p_x = 16'h2468;
        monitor_status.sigma_p_y = 16'h1357;
      end
    join
    check(change_edge == read_setup_edge, "MON_SIGMA_P read set up in the clock of the change");
    check(data == old_value, $sformatf(
          "MON_SIGMA_P read in the clock of the change returns 0x%08x, expected 0x%08x",
          data,
          old_value
          ));
    expect_reg(ADDR_MON_SIGMA_P, 'h1357_2468, "the next MON_SIGMA_P read shows the change");
    monitor_status = '0;
  endtask

  initial begin
    int unsigned data;
    int unsigned value;
    int unsigned first_symbol;
    int unsigned previous_symbol;

    // an access whose setup phase is the first cycle after reset
    repeat (4) @(negedge clk);
    rst_n  = 1'b1;
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = 12'(ADDR_ID);
    pstrb  = '0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready == 1'b1, "first access after reset has no wait state");
    check(prdata == ID_TEST_BUILD, $sformatf("ID reads 0x%08x", prdata));
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;

    // reset values
    foreach (settings[index]) begin
      expect_reg(settings[index].addr, settings[index].reset, settings[index].name);
    end
    expect_reg(ADDR_STATUS, 0, "STATUS");
    expect_reg(ADDR_STATE, 0, "STATE");
    for (int counter = 0; counter < COUNTER_COUNT; counter++) begin
      expect_reg('h040 + 4 * counter, 0, "counter");
    end
    expect_reg(ADDR_CAPTURE_ADDR, 0, "CAPTURE_ADDR");
    expect_reg(ADDR_CAPTURE_STATUS, 0, "CAPTURE_STATUS");
    check(
        cfg.cpr.alpha == 16'h7333 && cfg.cpr.window == 10 && cfg.ted.ki_shift == 13 &&
          cfg.frame.detect_threshold == 48 && cfg.slip.enable && cfg.adapt.mu == 1024 &&
          cfg.adapt.mu_dd == 1024 && cfg.acq.guard_restarts == 8 && cfg.acq.frame_returns == 4,
        "cfg_o reset values");
    check(waits == 0, "no wait states");

    // read and write every field, outside LOS so shadowed settings wait
    acq_status.state = ACQ_CMA;
    foreach (settings[index]) begin
      if (settings[index].name == "CTRL") continue;
      case (settings[index].name)
        "INGRESS_DELAY": value = 'h10_0F_01_10;
        "INGRESS_LOOP": value = 'h0009_0705;
        "INGRESS_AGC_TARGET": value = 'h0000_9C41;
        "INGRESS_LOS_THRESHOLD": value = 'hFA5C_1234;
        "CPR_ALPHA": value = 'h4000;
        "CPR_WINDOW": value = 'h120;
        "ACQ_CTRL": value = 'h0000_0701;
        "MONITOR_WINDOW": value = 'h5;
        default: value = $urandom();
      endcase
      write_reg(settings[index].addr, value);
      expect_reg(settings[index].addr, value & settings[index].mask, settings[index].name);
    end
    read_reg('h130, data);
    check(cfg.ted.kp_shift == data[3:0] && cfg.ted.ki_shift == data[12:8], "ted gain reaches cfg");
    check(cfg.cpr.alpha == 16'h7333 && cfg.cpr.window == 10, "shadowed cpr waits");
    read_reg(ADDR_STATE, data);
    check(data[STATE_PENDING] == 1'b1, "shadow pending shown");

    // shadow: frame-locked units wait for the superframe boundary
    frame_status.locked = 1'b1;
    @(negedge clk);
    adapt_status.bank_swap = 1'b1;
    @(negedge clk);
    adapt_status.bank_swap = 1'b0;
    check(cfg.cpr.alpha == 16'h7333, "block tick ignored while frame-locked");
    boundary = 1'b1;
    @(negedge clk);
    boundary = 1'b0;
    check(cfg.cpr.alpha == 16'h4000 && cfg.cpr.window == 32 && cfg.cpr.joint == 1'b1,
          "cpr applied at the boundary");
    read_reg(ADDR_STATE, data);
    check(data[STATE_PENDING] == 1'b0, "shadow no longer pending");

    // not frame-locked: the block tick applies
    frame_status.locked = 1'b0;
    write_reg('h180, 'h8000);
    pulse_boundary();
    @(negedge clk);
    check(cfg.cpr.alpha == 16'h4000, "boundary ignored while not frame-locked");
    adapt_status.bank_swap = 1'b1;
    @(negedge clk);
    adapt_status.bank_swap = 1'b0;
    check(cfg.cpr.alpha == 16'h8000, "applied at the block tick");

    // in LOS a shadowed write applies at once
    acq_status.state = ACQ_LOS;
    write_reg('h180, 'h2000);
    @(negedge clk);
    @(negedge clk);
    check(cfg.cpr.alpha == 16'h2000, "applied at once in LOS");
    acq_status.state = ACQ_CMA;

    // shadowed write in the clock of a boundary: the boundary applies what
    // was written before it, and the new value waits for the next one
    frame_status.locked = 1'b1;
    write_reg(ADDR_CPR_WINDOW, 'h00C);
    write_at_event(ADDR_CPR_ALPHA, 'h5000, 0);
    check(write_edge_boundary, "write completed in the boundary clock");
    check(cfg.cpr.alpha == 16'h2000 && cfg.cpr.window == 12,
          "boundary in the write clock applies the earlier window, not the new alpha");
    expect_reg(ADDR_CPR_ALPHA, 'h5000, "CPR_ALPHA reads the new copy");
    expect_pending(1, "write in the boundary clock");
    @(negedge clk);
    adapt_status.bank_swap = 1'b1;
    @(negedge clk);
    adapt_status.bank_swap = 1'b0;
    @(negedge clk);
    check(cfg.cpr.alpha == 16'h2000, "block tick ignored while frame-locked");
    pulse_boundary();
    check(cfg.cpr.alpha == 16'h5000 && cfg.cpr.window == 12, "new alpha at the next boundary");
    expect_pending(0, "after the next boundary");

    write_reg(ADDR_CPR_ALPHA, 'h6000);
    write_at_event(ADDR_CPR_ALPHA, 'h7000, 0);
    check(write_edge_boundary, "second write completed in the boundary clock");
    check(cfg.cpr.alpha == 16'h6000, "boundary applies the pending value, not the colliding one");
    expect_pending(1, "colliding write after a pending one");
    pulse_boundary();
    check(cfg.cpr.alpha == 16'h7000, "colliding value at the following boundary");

    // a write one clock ahead of the boundary is applied by it
    write_at_event(ADDR_CPR_ALPHA, 'h4000, 0, 1);
    check(!write_edge_boundary, "write completed ahead of the boundary");
    check(cfg.cpr.alpha == 16'h4000, "write one clock ahead applied at the boundary");
    expect_pending(0, "write one clock ahead");

    // the same at a block tick while not frame-locked
    frame_status.locked = 1'b0;
    write_at_event(ADDR_CPR_ALPHA, 'h3000, 1);
    check(write_edge_bank_swap, "write completed in the block tick clock");
    check(cfg.cpr.alpha == 16'h4000, "block tick in the write clock keeps the applied alpha");
    expect_pending(1, "write in the block tick clock");
    @(negedge clk);
    adapt_status.bank_swap = 1'b1;
    @(negedge clk);
    adapt_status.bank_swap = 1'b0;
    check(cfg.cpr.alpha == 16'h3000, "applied at the next block tick");
    write_reg(ADDR_CPR_ALPHA, 'h2000);
    write_reg(ADDR_CPR_WINDOW, 'h020);
    @(negedge clk);
    adapt_status.bank_swap = 1'b1;
    @(negedge clk);
    adapt_status.bank_swap = 1'b0;
    check(cfg.cpr.alpha == 16'h2000 && cfg.cpr.window == 32, "settings restored");

    // hold: separate writes collect and wait for a commit
    frame_status.locked = 1'b1;
    write_reg(ADDR_ADAPT_LEAK, 3);
    pulse_boundary();
    check(cfg.adapt.leak_shift == 3, "ADAPT_LEAK applied with HOLD 0");
    write_reg(ADDR_CTRL, CTRL_HOLD);
    expect_reg(ADDR_CTRL, CTRL_HOLD, "CTRL with HOLD");
    check(!srst, "HOLD leaves srst_o low");
    write_reg(ADDR_CPR_ALPHA, 'h5000);
    pulse_boundary();
    write_reg(ADDR_CPR_WINDOW, 'h00C);
    pulse_boundary();
    check(cfg.cpr.alpha == 16'h2000 && cfg.cpr.window == 32,
          "boundaries without a commit apply nothing under HOLD");
    frame_status.locked = 1'b0;
    @(negedge clk);
    adapt_status.bank_swap = 1'b1;
    @(negedge clk);
    adapt_status.bank_swap = 1'b0;
    acq_status.state = ACQ_LOS;
    repeat (3) @(negedge clk);
    acq_status.state = ACQ_CMA;
    frame_status.locked = 1'b1;
    @(negedge clk);
    check(cfg.cpr.alpha == 16'h2000 && cfg.cpr.window == 32,
          "block tick and LOS without a commit apply nothing under HOLD");
    expect_pending(1, "copies held");
    expect_commit(0, "no commit written");

    // the commit waits for its event, and a later write joins it
    write_reg(ADDR_CTRL, CTRL_HOLD | CTRL_COMMIT);
    expect_reg(ADDR_CTRL, CTRL_HOLD, "COMMIT reads 0");
    expect_commit(1, "commit written");
    write_reg(ADDR_ADAPT_LEAK, 9);
    repeat (3) @(negedge clk);
    check(cfg.cpr.alpha == 16'h2000 && cfg.cpr.window == 32 && cfg.adapt.leak_shift == 3,
          "commit without an event applies nothing");
    value = shadow_changes;
    pulse_boundary();
    @(negedge clk);
    check(cfg.cpr.alpha == 16'h5000 && cfg.cpr.window == 12 && cfg.adapt.leak_shift == 9,
          "commit applies the held copies and the joining write");
    check(shadow_changes == value + 1, $sformatf(
          "the commit changes cfg_o in one clock, %0d clocks seen", shadow_changes - value));
    expect_pending(0, "after the commit");
    expect_commit(0, "after the event of the commit");

    // the commit is used up, so the next write waits again
    write_reg(ADDR_CPR_ALPHA, 'h6000);
    pulse_boundary();
    check(cfg.cpr.alpha == 16'h5000, "a write after the commit event waits for a new commit");

    // a shadowed write in the clock of the event of a commit stays held
    write_reg(ADDR_CTRL, CTRL_HOLD | CTRL_COMMIT);
    write_at_event(ADDR_CPR_WINDOW, 'h010, 0);
    check(write_edge_boundary, "window write completed in the boundary clock of the commit");
    check(cfg.cpr.alpha == 16'h6000 && cfg.cpr.window == 12,
          "commit event applies the copies as they were before the colliding write");
    expect_pending(1, "colliding write under HOLD");
    expect_commit(0, "commit ended by its event");
    pulse_boundary();
    check(cfg.cpr.window == 12, "colliding write waits for the next commit");
    write_reg(ADDR_CTRL, CTRL_HOLD | CTRL_COMMIT);
    pulse_boundary();
    check(cfg.cpr.window == 16, "colliding write applied by the next commit");

    // a commit written in the clock of an event waits for the next event
    write_reg(ADDR_CPR_ALPHA, 'h7000);
    write_at_event(ADDR_CTRL, CTRL_HOLD | CTRL_COMMIT, 0);
    check(write_edge_boundary, "commit write completed in the boundary clock");
    check(cfg.cpr.alpha == 16'h6000, "boundary in the clock of the commit write applies nothing");
    expect_commit(1, "commit written in the boundary clock");
    pulse_boundary();
    check(cfg.cpr.alpha == 16'h7000, "commit applied by the following boundary");
    expect_commit(0, "after the following boundary");

    // HOLD cleared in the clock of an event: the event still holds, the next applies
    write_reg(ADDR_CPR_ALPHA, 'h4000);
    write_at_event(ADDR_CTRL, 0, 0);
    check(write_edge_boundary, "HOLD cleared in the boundary clock");
    check(cfg.cpr.alpha == 16'h7000, "boundary in the clock of the HOLD write keeps the copy held");
    pulse_boundary();
    check(cfg.cpr.alpha == 16'h4000, "copy applied by the next boundary after HOLD cleared");

    // HOLD cleared with copies pending: they apply at the next event
    write_reg(ADDR_CTRL, CTRL_HOLD);
    write_reg(ADDR_CPR_ALPHA, 'h3000);
    write_reg(ADDR_CPR_WINDOW, 'h014);
    write_reg(ADDR_CTRL, 0);
    repeat (3) @(negedge clk);
    check(cfg.cpr.alpha == 16'h4000 && cfg.cpr.window == 16,
          "clearing HOLD applies nothing at once");
    expect_pending(1, "copies pending after HOLD cleared");
    pulse_boundary();
    check(cfg.cpr.alpha == 16'h3000 && cfg.cpr.window == 20,
          "copies applied by the next boundary after HOLD cleared");

    // HOLD set in the clock of an event: that event applies
    write_reg(ADDR_CPR_ALPHA, 'h3800);
    write_at_event(ADDR_CTRL, CTRL_HOLD, 0);
    check(write_edge_boundary, "HOLD set in the boundary clock");
    check(cfg.cpr.alpha == 16'h3800, "boundary in the clock of the HOLD write applies");

    // software reset with a commit pending: its first clock applies the commit
    write_reg(ADDR_CPR_ALPHA, 'h2800);
    write_reg(ADDR_CTRL, CTRL_HOLD | CTRL_COMMIT);
    write_reg(ADDR_CTRL, CTRL_HOLD | CTRL_SRST);
    check(srst && cfg.cpr.alpha == 16'h3800, "commit not applied before the first clock of SRST");
    @(posedge clk);
    #1;
    check(cfg.cpr.alpha == 16'h2800, "commit applied in the first clock of SRST");
    expect_commit(0, "commit ended by the software reset");
    expect_reg(ADDR_CTRL, CTRL_HOLD | CTRL_SRST, "software reset keeps HOLD");

    // in software reset with HOLD and no commit the copies stay pending
    write_reg(ADDR_CPR_ALPHA, 'h2400);
    repeat (4) @(negedge clk);
    check(cfg.cpr.alpha == 16'h2800, "software reset without a commit applies nothing under HOLD");
    expect_pending(1, "copy held through the software reset");
    write_reg(ADDR_CTRL, CTRL_HOLD | CTRL_SRST | CTRL_COMMIT);
    @(posedge clk);
    #1;
    check(cfg.cpr.alpha == 16'h2400, "commit in the software reset applied in the next clock");
    write_reg(ADDR_CTRL, 0);
    check(!srst, "software reset and HOLD released");
    write_reg(ADDR_CPR_ALPHA, 'h2000);
    write_reg(ADDR_CPR_WINDOW, 'h020);
    pulse_boundary();
    check(cfg.cpr.alpha == 16'h2000 && cfg.cpr.window == 32, "settings restored after HOLD");
    frame_status.locked = 1'b0;

    // byte strobes
    write_reg('h114, 'h1122_3344);
    write_reg('h114, 'hAABB_CCDD, 4'b0010);
    expect_reg('h114, 'h1122_CC44, "strobed INGRESS_FRAC");
    write_reg('h114, 'hFFFF_FFFF, 4'b0000);
    expect_reg('h114, 'h1122_CC44, "INGRESS_FRAC without strobes");

    // error responses leave the register unchanged
    write_reg('h180, 'h1FFF, 4'hF, 1);
    write_reg('h180, 'h8001, 4'hF, 1);
    expect_reg('h180, 'h2000, "CPR_ALPHA after illegal writes");
    write_reg('h184, 'h000, 4'hF, 1);
    write_reg('h184, 'h021, 4'hF, 1);
    write_reg('h184, 'h001);
    write_reg('h184, 'h020);
    expect_reg('h184, 'h020, "CPR_WINDOW");
    write_reg('h110, 'h0000_1100, 4'hF, 1);
    write_reg('h110, 'h0000_1000, 4'b1101);
    expect_reg('h110, 'h0000_0100, "INGRESS_DELAY keeps its unstrobed byte");
    write_reg('h200, 'h0000_0800, 4'hF, 1);
    write_reg('h200, 'h0000_0800, 4'b0001);
    expect_reg('h1D0, 'h5, "MONITOR_WINDOW");
    write_reg('h1D0, 'h1, 4'hF, 1);
    write_reg(ADDR_ID, 0, 4'hF, 1);
    write_reg(ADDR_STATE, 0, 4'hF, 1);
    write_reg(ADDR_CAPTURE_DATA, 0, 4'hF, 1);
    read_reg('h024, data, 1);
    read_reg('hFFC, data, 1);
    read_reg('h104, data, 1);
    read_reg('h101, data, 1);
    write_reg('h3FC, 0, 4'hF, 1);
    expect_reg(ADDR_ID, ID_TEST_BUILD, "ID");

    // ranges of the settings, with every other field of the word at a legal value
    foreach (settings[index]) begin
      if (settings[index].name == "CTRL") continue;
      write_reg(settings[index].addr, settings[index].reset);
    end
    for (int field = 0; field < 4; field++) begin
      range_edge($sformatf("INGRESS_DELAY field %0d", field), ADDR_INGRESS_DELAY, 16 << (8 * field),
                 17 << (8 * field), 'h1F1F1F1F);
      range_top($sformatf("INGRESS_DELAY field %0d", field), ADDR_INGRESS_DELAY, 0, 'h1F1F1F1F);
    end
    range_edge("iq_step_shift", ADDR_INGRESS_LOOP, 'h0008_030A, 'h0008_020A, 'h000F0F0F);
    range_top("iq_step_shift", ADDR_INGRESS_LOOP, 'h0008_0F0A, 'h000F0F0F);
    range_edge("agc_step_shift", ADDR_INGRESS_LOOP, 'h0006_080A, 'h0005_080A, 'h000F0F0F);
    range_top("agc_step_shift", ADDR_INGRESS_LOOP, 'h000F_080A, 'h000F0F0F);
    range_edge("AGC target", ADDR_INGRESS_AGC_TARGET, 36, 35, 'hFFFF);
    write_reg(ADDR_INGRESS_AGC_TARGET, 0, 4'hF, 1);
    expect_reg(ADDR_INGRESS_AGC_TARGET, 36, "AGC target after a write of 0");
    range_top("AGC target", ADDR_INGRESS_AGC_TARGET, 65535, 'hFFFF);

    // the two AGC limits are independent of each other
    write_reg(ADDR_INGRESS_LOOP, 'h0006_080A);
    range_top("AGC target with agc_step_shift 6", ADDR_INGRESS_AGC_TARGET, 65535, 'hFFFF);
    range_edge("agc_step_shift with the target at 65535", ADDR_INGRESS_LOOP, 'h0006_080A,
               'h0005_080A, 'h000F0F0F);
    write_reg(ADDR_INGRESS_AGC_TARGET, 36);
    range_edge("agc_step_shift with the target at 36", ADDR_INGRESS_LOOP, 'h0006_080A, 'h0005_080A,
               'h000F0F0F);
    write_reg(ADDR_INGRESS_AGC_TARGET, 32768);
    write_reg(ADDR_INGRESS_LOOP, 'h0008_090A);
    range_edge("set_windows", ADDR_INGRESS_LOS_THRESHOLD, 'h0216_0040, 'h0206_0040, 'h0FFFFFFF);
    range_top("set_windows", ADDR_INGRESS_LOS_THRESHOLD, 'h02F6_0040, 'h0FFFFFFF);
    range_edge("clear_windows", ADDR_INGRESS_LOS_THRESHOLD, 'h0146_0040, 'h0046_0040, 'h0FFFFFFF);
    range_top("clear_windows", ADDR_INGRESS_LOS_THRESHOLD, 'h0F46_0040, 'h0FFFFFFF);
    write_reg(ADDR_INGRESS_LOS_THRESHOLD, 'h0000_0000, 4'b0100, 1);
    expect_reg(ADDR_INGRESS_LOS_THRESHOLD, 'h0F46_0040, "set_windows 0 in a strobed byte");
    write_reg(ADDR_INGRESS_LOS_THRESHOLD, 'h0000_0000, 4'b0011);
    expect_reg(ADDR_INGRESS_LOS_THRESHOLD, 'h0F46_0000, "threshold 0 with the window fields kept");
    range_edge("CPR_ALPHA low", ADDR_CPR_ALPHA, 'h2000, 'h1FFF, 'hFFFF);
    range_edge("CPR_ALPHA high", ADDR_CPR_ALPHA, 'h8000, 'h8001, 'hFFFF);
    range_edge("CPR_WINDOW low", ADDR_CPR_WINDOW, 'h101, 'h100, 'h13F);
    range_edge("CPR_WINDOW high", ADDR_CPR_WINDOW, 'h020, 'h021, 'h13F);
    range_edge("MONITOR_WINDOW", ADDR_MONITOR_WINDOW, $clog2(LANES), $clog2(LANES) - 1, 'hF);
    range_top("MONITOR_WINDOW", ADDR_MONITOR_WINDOW, 15, 'hF);
    range_top("ACQ_CTRL manual_state", ADDR_ACQ_CTRL, 'h0001, 'hF01);
    range_edge("ACQ_CTRL manual_state", ADDR_ACQ_CTRL, 'h0701, 'h0801, 'hF01);

    // the guard bound takes its whole field, and bits above it are dropped
    range_top("ACQ_GUARD low", ADDR_ACQ_GUARD, 0, 'hFF);
    check(cfg.acq.guard_restarts == 0, "guard_restarts 0 reaches cfg_o");
    range_top("ACQ_GUARD high", ADDR_ACQ_GUARD, 255, 'hFF);
    check(cfg.acq.guard_restarts == 255, "guard_restarts 255 reaches cfg_o");
    write_reg(ADDR_ACQ_GUARD, 256);
    expect_reg(ADDR_ACQ_GUARD, 0, "ACQ_GUARD just beyond the top");
    write_reg(ADDR_ACQ_GUARD, 'hFFFF_FFFF);
    expect_reg(ADDR_ACQ_GUARD, 255, "ACQ_GUARD just below the bottom");
    write_reg(ADDR_ACQ_GUARD, 8);
    check(cfg.acq.guard_restarts == 8, "guard_restarts back at 8");

    // so does the bound on returns from DD to FRAME
    range_top("ACQ_RETURNS low", ADDR_ACQ_RETURNS, 0, 'hFF);
    check(cfg.acq.frame_returns == 0, "frame_returns 0 reaches cfg_o");
    range_top("ACQ_RETURNS high", ADDR_ACQ_RETURNS, 255, 'hFF);
    check(cfg.acq.frame_returns == 255, "frame_returns 255 reaches cfg_o");
    check(cfg.acq.guard_restarts == 8, "frame_returns leaves guard_restarts alone");
    write_reg(ADDR_ACQ_RETURNS, 256);
    expect_reg(ADDR_ACQ_RETURNS, 0, "ACQ_RETURNS just beyond the top");
    write_reg(ADDR_ACQ_RETURNS, 'hFFFF_FFFF);
    expect_reg(ADDR_ACQ_RETURNS, 255, "ACQ_RETURNS just below the bottom");
    write_reg(ADDR_ACQ_RETURNS, 4);
    check(cfg.acq.frame_returns == 4, "frame_returns back at 4");
    write_reg(ADDR_ACQ_CTRL, 0);
    write_reg(ADDR_CPR_WINDOW, 'h020);

    // sticky status, W1C and the interrupt
    write_reg('h00C, 0);
    @(negedge clk);
    slip_status.slip_event = 2'b01;
    acq_status.lock_lost   = 1'b1;
    @(negedge clk);
    slip_status.slip_event = 2'b00;
    acq_status.lock_lost   = 1'b0;
    repeat (2) @(negedge clk);
    read_reg(ADDR_STATUS, data);
    check(data == (1 << BIT_SLIP_X | 1 << BIT_LOCK_LOST), $sformatf("STATUS 0x%08x", data));
    check(!irq, "irq low with nothing enabled");
    write_reg('h00C, 1 << BIT_LOCK_LOST);
    @(negedge clk);
    check(irq, "irq follows an enabled bit");
    write_reg(ADDR_STATUS, 1 << BIT_LOCK_LOST | 1 << 12);
    expect_reg(ADDR_STATUS, 1 << BIT_SLIP_X, "STATUS after W1C");
    check(!irq, "irq falls after W1C");
    write_reg(ADDR_STATUS, 1 << BIT_SLIP_X, 4'b0010);
    expect_reg(ADDR_STATUS, 1 << BIT_SLIP_X, "W1C without the byte strobe");

    // W1C in the cycle the event sets the bit: the event wins and irq_o
    // stays high through it
    write_reg('h00C, 1 << BIT_LOCK_LOST);
    @(negedge clk);
    acq_status.lock_lost = 1'b1;
    @(negedge clk);
    acq_status.lock_lost = 1'b0;
    repeat (2) @(negedge clk);
    check(irq, "irq set by the first event");
    irq_dropped = 1'b0;
    watch_irq   = 1'b1;
    fork
      write_reg(ADDR_STATUS, 1 << BIT_LOCK_LOST);
      begin
        @(negedge clk);
        acq_status.lock_lost = 1'b1;
        @(negedge clk);
        acq_status.lock_lost = 1'b0;
      end
    join
    check(write_edge_event, "clear and registered event at the same edge");
    repeat (2) @(negedge clk);
    watch_irq = 1'b0;
    check(!irq_dropped, "irq stays high when the event meets its clear");
    expect_reg(ADDR_STATUS, 1 << BIT_SLIP_X | 1 << BIT_LOCK_LOST, "set wins over W1C");

    // a clear of one bit while another bit's event arrives
    fork
      write_reg(ADDR_STATUS, 1 << BIT_SLIP_X);
      begin
        @(negedge clk);
        slip_status.slip_event = 2'b10;
        @(negedge clk);
        slip_status.slip_event = 2'b00;
      end
    join
    expect_reg(ADDR_STATUS, 1 << 3 | 1 << BIT_LOCK_LOST, "other bit clears while SLIP_Y sets");
    write_reg(ADDR_SLIP_Y, 0);

    // an event one clock after the clear sets the bit again
    fork
      write_reg(ADDR_STATUS, 1 << BIT_LOCK_LOST);
      begin
        @(negedge clk);
        @(negedge clk);
        acq_status.lock_lost = 1'b1;
        @(negedge clk);
        acq_status.lock_lost = 1'b0;
      end
    join
    check(!irq, "irq low in the clock between the clear and the next event");
    repeat (2) @(negedge clk);
    check(irq, "irq back with the next event");
    expect_reg(ADDR_STATUS, 1 << 3 | 1 << BIT_LOCK_LOST, "event after the clear sets the bit");
    write_reg('h00C, 0);
    write_reg(ADDR_STATUS, 'hFFFF);
    expect_reg(ADDR_STATUS, 0, "STATUS cleared");

    // a counter clear in the clock its event is counted keeps that event
    expect_reg('h060, 4, "CNT_LOCK_LOSSES before the collision");
    fork
      write_reg('h060, 0);
      begin
        @(negedge clk);
        acq_status.lock_lost = 1'b1;
        @(negedge clk);
        acq_status.lock_lost = 1'b0;
      end
    join
    check(write_edge_event, "counter clear and registered event at the same edge");
    expect_reg('h060, 1, "CNT_LOCK_LOSSES keeps the event of the clearing clock");
    write_reg(ADDR_STATUS, 'hFFFF);

    // guard limit: its sticky bit, interrupt and counter
    write_reg('h00C, 1 << BIT_GUARD_LIMIT);
    check(!irq, "irq low before a guard limit");
    for (int pulse = 0; pulse < 3; pulse++) begin
      @(negedge clk);
      acq_status.guard_limit = 1'b1;
      @(negedge clk);
      acq_status.guard_limit = 1'b0;
    end
    repeat (2) @(negedge clk);
    expect_reg(ADDR_STATUS, 1 << BIT_GUARD_LIMIT, "GUARD_LIMIT set");
    check(irq, "irq follows GUARD_LIMIT");
    expect_reg(ADDR_CNT_GUARD_LIMIT, 3, "CNT_GUARD_LIMIT counts the pulses");
    write_reg(ADDR_STATUS, 1 << BIT_GUARD_LIMIT, 4'b1011);
    expect_reg(ADDR_STATUS, 1 << BIT_GUARD_LIMIT, "GUARD_LIMIT W1C without the byte 2 strobe");
    irq_dropped = 1'b0;
    watch_irq   = 1'b1;
    fork
      write_reg(ADDR_STATUS, 1 << BIT_GUARD_LIMIT, 4'b0100);
      begin
        @(negedge clk);
        acq_status.guard_limit = 1'b1;
        @(negedge clk);
        acq_status.guard_limit = 1'b0;
      end
    join
    check(write_edge_guard_limit, "GUARD_LIMIT clear and registered event at the same edge");
    repeat (2) @(negedge clk);
    watch_irq = 1'b0;
    check(!irq_dropped, "irq stays high when the guard limit meets its clear");
    expect_reg(ADDR_STATUS, 1 << BIT_GUARD_LIMIT, "GUARD_LIMIT set wins over W1C");
    expect_reg(ADDR_CNT_GUARD_LIMIT, 4, "CNT_GUARD_LIMIT after the fourth pulse");
    fork
      write_reg(ADDR_CNT_GUARD_LIMIT, 0, 4'b1000);
      begin
        @(negedge clk);
        acq_status.guard_limit = 1'b1;
        @(negedge clk);
        acq_status.guard_limit = 1'b0;
      end
    join
    check(write_edge_guard_limit, "counter clear and guard limit at the same edge");
    expect_reg(ADDR_CNT_GUARD_LIMIT, 1, "CNT_GUARD_LIMIT keeps the pulse of the clearing clock");
    write_reg(ADDR_CNT_GUARD_LIMIT, 0, 4'b0000);
    expect_reg(ADDR_CNT_GUARD_LIMIT, 1, "CNT_GUARD_LIMIT after a write without strobes");
    write_reg(ADDR_CNT_GUARD_LIMIT, 0, 4'b0001);
    expect_reg(ADDR_CNT_GUARD_LIMIT, 0, "CNT_GUARD_LIMIT cleared");
    write_reg(ADDR_STATUS, STATUS_ALL);
    expect_reg(ADDR_STATUS, 0, "GUARD_LIMIT cleared");
    check(!irq, "irq falls after the GUARD_LIMIT clear");
    write_reg('h00C, 0);

    // return limit: its sticky bit, interrupt and counter
    write_reg('h00C, 1 << BIT_RETURN_LIMIT);
    check(!irq, "irq low before a return limit");
    for (int pulse = 0; pulse < 2; pulse++) begin
      @(negedge clk);
      acq_status.return_limit = 1'b1;
      @(negedge clk);
      acq_status.return_limit = 1'b0;
    end
    repeat (2) @(negedge clk);
    expect_reg(ADDR_STATUS, 1 << BIT_RETURN_LIMIT, "RETURN_LIMIT set");
    check(irq, "irq follows RETURN_LIMIT");
    expect_reg(ADDR_CNT_RETURN_LIMIT, 2, "CNT_RETURN_LIMIT counts the pulses");
    expect_reg(ADDR_CNT_GUARD_LIMIT, 0, "CNT_GUARD_LIMIT does not count return limits");
    write_reg(ADDR_STATUS, 1 << BIT_RETURN_LIMIT, 4'b1011);
    expect_reg(ADDR_STATUS, 1 << BIT_RETURN_LIMIT, "RETURN_LIMIT W1C without the byte 2 strobe");
    write_reg(ADDR_STATUS, 1 << BIT_RETURN_LIMIT, 4'b0100);
    expect_reg(ADDR_STATUS, 0, "RETURN_LIMIT cleared");
    check(!irq, "irq falls after the RETURN_LIMIT clear");
    write_reg(ADDR_CNT_RETURN_LIMIT, 0, 4'b0001);
    expect_reg(ADDR_CNT_RETURN_LIMIT, 0, "CNT_RETURN_LIMIT cleared");
    write_reg('h00C, 0);

    // early losses: a counter without a status bit
    expect_reg(ADDR_CNT_EARLY_LOSSES, 0, "CNT_EARLY_LOSSES at reset");
    for (int pulse = 0; pulse < 3; pulse++) begin
      @(negedge clk);
      acq_status.early_loss = 1'b1;
      @(negedge clk);
      acq_status.early_loss = 1'b0;
    end
    repeat (2) @(negedge clk);
    expect_reg(ADDR_CNT_EARLY_LOSSES, 3, "CNT_EARLY_LOSSES counts the pulses");
    expect_reg(ADDR_STATUS, 0, "no status bit for an early loss");
    write_reg(ADDR_CNT_EARLY_LOSSES, 0, 4'b0001);
    expect_reg(ADDR_CNT_EARLY_LOSSES, 0, "CNT_EARLY_LOSSES cleared");

    // monitor estimates and their threshold events
    monitor_status.sigma_p_x = 16'h1234;
    monitor_status.sigma_p_y = 16'h5678;
    monitor_status.sigma_n_x = 16'h0F0E;
    monitor_status.sigma_n_y = 16'h0D0C;
    monitor_status.length_x = 6'd7;
    monitor_status.length_y = 6'd32;
    monitor_status.alpha_x = 16'h5A00;
    monitor_status.alpha_y = 16'h8000;
    monitor_status.residual_offset = -16'sd300;
    expect_reg('h098, 'h5678_1234, "MON_SIGMA_P");
    expect_reg('h09C, 'h0D0C_0F0E, "MON_SIGMA_N");
    expect_reg('h0A0, 'h0020_0007, "MON_IMPLIED_L");
    expect_reg('h0A4, 'h8000_5A00, "MON_IMPLIED_ALPHA");
    expect_reg('h090, 'hFFFF_FED4, "MON_OFFSET sign extended");
    @(negedge clk);
    monitor_status.snr_low = 1'b1;
    @(negedge clk);
    monitor_status.snr_low = 1'b0;
    monitor_status.phase_var_high = 1'b1;
    @(negedge clk);
    monitor_status = '0;
    repeat (2) @(negedge clk);
    expect_reg(ADDR_STATUS, 'hC000, "SNR_LOW and PHASE_VAR_HIGH");
    write_reg(ADDR_STATUS, 'hC000);
    expect_reg(ADDR_STATUS, 0, "monitor events cleared");

    // counters
    for (int event_index = 0; event_index < 5; event_index++) begin
      @(negedge clk);
      slip_status.slip_event = 2'b11;
      slip_status.pilot_seen = 2'b11;
      slip_status.pilot_bit_errors[0] = 3'd3;
      @(negedge clk);
      slip_status = '0;
    end
    repeat (2) @(negedge clk);
    expect_reg(ADDR_SLIP_X, 6, "SLIP_X");
    expect_reg(ADDR_SLIP_Y, 5, "SLIP_Y");
    expect_reg(ADDR_PILOT_X, 15, "PILOT_ERRORS_X");
    write_reg(ADDR_SLIP_X, 0, 4'b0000);
    expect_reg(ADDR_SLIP_X, 6, "SLIP_X after a write without strobes");
    write_reg(ADDR_SLIP_X, 'hFFFF_FFFF, 4'b0001);
    expect_reg(ADDR_SLIP_X, 0, "SLIP_X cleared");
    expect_reg(ADDR_SLIP_Y, 5, "SLIP_Y untouched");

    // software reset: the register file keeps answering
    write_reg('h004, 1);
    check(&srst, "every copy of srst_o follows CTRL");
    expect_reg('h184, 'h020, "register during software reset");
    write_reg('h004, 0);
    check(srst == '0, "every copy of srst_o released");

    // capture: arm, software trigger, fill, read back
    write_reg('h300, 'h101);
    write_reg(ADDR_CAPTURE_CMD, 1 << 1);
    expect_reg(ADDR_CAPTURE_STATUS, 0, "trigger ignored while not armed");
    stream_on = 1'b1;
    write_reg(ADDR_CAPTURE_CMD, 1 << 0);
    @(negedge clk);
    expect_reg(ADDR_CAPTURE_STATUS, 1, "armed");
    fork
      write_reg(ADDR_CAPTURE_CMD, 1 << 1);
      begin
        // the capture sees the trigger two edges after the access phase
        @(posedge clk);
        @(posedge clk);
        @(posedge clk);
        #1;
        first_symbol = beat_count * LANES;
      end
    join
    read_reg(ADDR_CAPTURE_DATA, data, 1);
    wait (capture_done);
    @(negedge clk);
    expect_reg(ADDR_CAPTURE_STATUS, 4, "done");
    read_reg(ADDR_STATUS, data);
    check(data[BIT_CAPTURE_DONE], "capture done status");
    write_reg(ADDR_CAPTURE_ADDR, 0);
    for (int s = 0; s < 40; s++) begin
      expect_reg(ADDR_CAPTURE_DATA, expected_slot(first_symbol, s), $sformatf("capture %0d", s));
    end
    write_reg(ADDR_CAPTURE_ADDR, CAPTURE_SYMBOLS - 3);
    for (int s = CAPTURE_SYMBOLS - 3; s < CAPTURE_SYMBOLS; s++) begin
      expect_reg(ADDR_CAPTURE_DATA, expected_slot(first_symbol, s), $sformatf("capture %0d", s));
    end
    expect_reg(ADDR_CAPTURE_ADDR, 0, "CAPTURE_ADDR wraps");

    // a slip trigger in the setup clock of a data read: the read is taken
    // and returns the old word, and the next read falls in the fill
    write_reg('h300, 'h301);
    write_reg(ADDR_CAPTURE_CMD, 1 << 0);
    write_reg(ADDR_CAPTURE_ADDR, 100);
    expect_reg(ADDR_CAPTURE_DATA, expected_slot(first_symbol, 100), "read-back before the trigger");
    previous_symbol = first_symbol;
    fork
      read_reg(ADDR_CAPTURE_DATA, data);
      begin
        @(negedge clk);
        trigger_slip = 1'b1;
        @(posedge clk);
        #1;
        first_symbol = beat_count * LANES;
        @(negedge clk);
        trigger_slip = 1'b0;
      end
    join
    check(data_setup_edge == slip_edge, "read set up in the trigger clock");
    check(data == expected_slot(previous_symbol, 101), $sformatf(
          "read in the trigger clock returns 0x%08x", data));
    read_reg(ADDR_CAPTURE_DATA, data, 1);
    check(data == 0, "refused read returns 0");
    read_reg(ADDR_CAPTURE_ADDR, data);
    check(data == 102, "refused read leaves CAPTURE_ADDR");

    // a read of the last symbol set up in the clock of the last write
    write_reg(ADDR_CAPTURE_ADDR, CAPTURE_SYMBOLS - 1);
    wait (edge_count == slip_edge + 1 + CAPTURE_SYMBOLS / LANES);
    read_reg(ADDR_CAPTURE_DATA, data, 1);
    check(data_setup_edge == slip_edge + 1 + CAPTURE_SYMBOLS / LANES,
          "read set up in the clock of the last write");
    wait (!capture_filling);
    write_reg(ADDR_CAPTURE_ADDR, 0);
    for (int s = 0; s < 8; s++) begin
      expect_reg(ADDR_CAPTURE_DATA, expected_slot(first_symbol, s), $sformatf(
                 "second capture %0d", s));
    end

    // ARM and TRIGGER in one write: the trigger finds the state before the
    // arm, so it arms an idle buffer and starts a fill of an armed one
    write_reg(ADDR_CAPTURE_CMD, 3);
    @(negedge clk);
    expect_reg(ADDR_CAPTURE_STATUS, 1, "ARM and TRIGGER on an idle buffer");
    write_reg(ADDR_CAPTURE_ADDR, CAPTURE_SYMBOLS - 1);
    write_reg(ADDR_CAPTURE_CMD, 3);
    first_symbol = (beat_count + 1) * LANES;
    @(negedge clk);
    expect_reg(ADDR_CAPTURE_STATUS, 2, "ARM and TRIGGER on an armed buffer");

    // a read of the last symbol set up in the clock after the last write
    wait (edge_count == command_edge + 3 + CAPTURE_SYMBOLS / LANES);
    read_reg(ADDR_CAPTURE_DATA, data);
    check(data_setup_edge == command_edge + 3 + CAPTURE_SYMBOLS / LANES,
          "read set up in the clock after the last write");
    check(data == expected_slot(first_symbol, CAPTURE_SYMBOLS - 1), $sformatf(
          "read after the last write returns 0x%08x", data));
    expect_reg(ADDR_CAPTURE_STATUS, 4, "done after the third capture");

    // software and slip triggers in one clock start one fill
    write_reg(ADDR_CAPTURE_CMD, 1 << 0);
    fork
      write_reg(ADDR_CAPTURE_CMD, 1 << 1);
      begin
        repeat (3) @(negedge clk);
        trigger_slip = 1'b1;
        @(negedge clk);
        trigger_slip = 1'b0;
        first_symbol = beat_count * LANES;
      end
    join
    check(slip_edge == command_edge + 1, "slip trigger in the clock of the software trigger");
    wait (!capture_filling);
    @(negedge clk);
    check(edge_count == slip_edge + 2 + CAPTURE_SYMBOLS / LANES, $sformatf(
          "one fill of %0d beats, filling fell at edge %0d after the trigger",
          CAPTURE_SYMBOLS / LANES,
          edge_count - slip_edge
          ));
    write_reg(ADDR_CAPTURE_ADDR, 0);
    expect_reg(ADDR_CAPTURE_DATA, expected_slot(first_symbol, 0), "two triggers, first symbol");
    write_reg(ADDR_CAPTURE_ADDR, CAPTURE_SYMBOLS - 1);
    expect_reg(ADDR_CAPTURE_DATA, expected_slot(first_symbol, CAPTURE_SYMBOLS - 1),
               "two triggers, last symbol");

    // a trigger in the first clock of the software reset starts nothing
    write_reg(ADDR_CAPTURE_CMD, 1 << 0);
    @(negedge clk);
    expect_reg(ADDR_CAPTURE_STATUS, 1, "armed before the software reset");
    fork
      write_reg('h004, 1);
      begin
        repeat (3) @(negedge clk);
        trigger_slip = 1'b1;
        @(negedge clk);
        trigger_slip = 1'b0;
      end
    join
    check(slip_edge == srst_edge + 1, "slip trigger in the first clock of the software reset");
    expect_reg(ADDR_CAPTURE_STATUS, 0, "trigger ignored in the software reset");
    write_reg('h004, 0);
    repeat (4) @(negedge clk);
    expect_reg(ADDR_CAPTURE_STATUS, 0, "nothing started after the software reset");

    // requests that meet a change in the same clock
    arm_in_software_reset();
    arm_during_fill();
    enable_clear_at_trigger();
    read_at_change();
    stream_on = 1'b0;

    // a setup phase during reset gets one wait state
    @(negedge clk);
    rst_n  = 1'b0;
    psel   = 1'b1;
    paddr  = 12'(ADDR_ID);
    pwrite = 1'b0;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #1;
    check(!pready, "transfer set up in reset waits");
    @(negedge clk);
    #1;
    check(pready && prdata == ID_TEST_BUILD && !pslverr, "transfer set up in reset completes");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    expect_reg('h180, 'h7333, "reset restores CPR_ALPHA");

    // a write in its access phase when the reset falls is held and
    // completes after the release, on the reset values
    write_reg('h184, 'h005);
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'(ADDR_CPR_ALPHA);
    pwdata = 'h4000;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    #1;
    check(!pready, "access phase held in reset");
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check(!pready, "access phase held in the clock of the release");
    @(negedge clk);
    #1;
    check(pready && !pslverr, "access phase completes after the release");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    expect_reg(ADDR_CPR_ALPHA, 'h4000, "write completed after the reset");
    expect_reg(ADDR_CPR_WINDOW, 10, "CPR_WINDOW back at its reset value");

    if (errors == 0) begin
      $display("PASS tb_regs: %0d checks", checks);
      $finish;
    end else begin
      $display("FAIL tb_regs: %0d of %0d checks failed", errors, checks);
      $fatal(1);
    end
  end

  initial begin
    #2000000;
    $display("FAIL tb_regs: timeout");
    $fatal(1);
  end

endmodule
