module shadow_props
  import mkb_pkg::*;
  import mkb_regs_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        psel_i,
    input logic                        penable_i,
    input logic                        pwrite_i,
    input logic       [APB_ADDR_W-1:0] paddr_i,
    input logic       [APB_DATA_W-1:0] pwdata_i,
    input logic       [           3:0] pstrb_i,
    input logic       [APB_DATA_W-1:0] prdata_i,
    input logic                        pready_i,
    input logic                        pslverr_i,
    input logic                        srst_i,
    input acq_state_e                  acq_state_i,
    input logic                        frame_locked_i,
    input logic                        boundary_i,
    input logic                        bank_swap_i,
    input cfg_t                        cfg_i
);

  localparam int unsigned STATE_PENDING_BIT = 11;
  localparam int unsigned STATE_COMMIT_BIT = 15;

  // the shadowed fields as the units see them
  typedef struct packed {
    modulation_e modulation;
    logic [15:0] mu;
    logic [15:0] mu_dd;
    logic [4:0] leak_shift;
    logic [ALPHA_W-1:0] alpha;
    logic [WINDOW_W-1:0] window;
    logic joint;
    logic [6:0] detect_threshold;
    logic [6:0] check_threshold;
    logic [3:0] miss_limit;
    logic scale_override;
    logic [15:0] scale_x;
    logic [15:0] scale_y;
  } view_t;

  typedef word_t [SETTINGS-1:0] words_t;

  function automatic view_t cfg_view(cfg_t cfg);
    view_t view;
    view.modulation = cfg.modulation;
    view.mu = cfg.adapt.mu;
    view.mu_dd = cfg.adapt.mu_dd;
    view.leak_shift = cfg.adapt.leak_shift;
    view.alpha = cfg.cpr.alpha;
    view.window = cfg.cpr.window;
    view.joint = cfg.cpr.joint;
    view.detect_threshold = cfg.frame.detect_threshold;
    view.check_threshold = cfg.frame.check_threshold;
    view.miss_limit = cfg.frame.miss_limit;
    view.scale_override = cfg.demap.scale_override;
    view.scale_x = cfg.demap.scale_x;
    view.scale_y = cfg.demap.scale_y;
    return view;
  endfunction

  function automatic view_t word_view(words_t words);
    view_t view;
    view.modulation = modulation_e'(words[SET_MODULATION][0]);
    view.mu = words[SET_ADAPT_MU][15:0];
    view.mu_dd = words[SET_ADAPT_MU][31:16];
    view.leak_shift = words[SET_ADAPT_LEAK][4:0];
    view.alpha = words[SET_CPR_ALPHA][ALPHA_W-1:0];
    view.window = words[SET_CPR_WINDOW][WINDOW_W-1:0];
    view.joint = words[SET_CPR_WINDOW][8];
    view.detect_threshold = words[SET_FRAME_THRESHOLD][6:0];
    view.check_threshold = words[SET_FRAME_THRESHOLD][14:8];
    view.miss_limit = words[SET_FRAME_THRESHOLD][19:16];
    view.scale_override = words[SET_DEMAP_CTRL][0];
    view.scale_x = words[SET_DEMAP_SCALE][15:0];
    view.scale_y = words[SET_DEMAP_SCALE][31:16];
    return view;
  endfunction

  // software copies of the shadowed settings, written by accepted writes
  logic complete;
  logic write_accepted;
  logic shadow_write;
  word_t copy_q[SETTINGS];
  words_t copies;

  assign complete = psel_i && penable_i && pready_i;
  assign write_accepted = complete && pwrite_i && !pslverr_i;

  always_comb begin
    shadow_write = 1'b0;
    for (int index = 0; index < SETTINGS; index++) begin
      if (setting_desc(
              index
          ).shadowed && write_accepted && paddr_i == setting_desc(
              index
          ).addr) begin
        shadow_write = 1'b1;
      end
    end
  end

  for (genvar index = 0; index < SETTINGS; index++) begin : g_copy
    localparam setting_desc_t DESC = setting_desc(index);

    if (DESC.shadowed) begin : g_shadowed
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          copy_q[index] <= setting_reset(index);
        end else if (write_accepted && paddr_i == DESC.addr) begin
          for (int lane = 0; lane < 4; lane++) begin
            if (pstrb_i[lane])
              copy_q[index][8*lane+:8] <= pwdata_i[8*lane+:8] & DESC.mask[8*lane+:8];
          end
        end
      end
    end else begin : g_direct
      assign copy_q[index] = '0;
    end
  end

  always_comb begin
    for (int index = 0; index < SETTINGS; index++) begin
      copies[index] = copy_q[index];
    end
  end

  // hold and commit, from accepted CTRL writes
  logic control_write;
  logic commit_write;
  logic hold_q;
  logic commit_q;

  assign control_write = write_accepted && paddr_i == ADDR_CTRL && pstrb_i[0];
  assign commit_write  = control_write && pwdata_i[CTRL_COMMIT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else if (control_write) begin
      hold_q <= pwdata_i[CTRL_HOLD];
    end
  end

  // application events and the pending copies
  logic quiet;
  logic application;
  logic release_event;
  logic pending_q;

  assign quiet = srst_i || acq_state_i == ACQ_LOS || acq_state_i == ACQ_TIMING;
  assign application = quiet || (frame_locked_i ? boundary_i : bank_swap_i);
  assign release_event = application && (!hold_q || commit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= 1'b0;
    end else if (commit_write) begin
      commit_q <= 1'b1;
    end else if (application) begin
      commit_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (shadow_write) begin
      pending_q <= 1'b1;
    end else if (release_event) begin
      pending_q <= 1'b0;
    end
  end

  // the clock before
  view_t view;
  view_t previous_view_q;
  view_t applied_view_q;
  logic  release_q;
  logic  applied_q;
  logic  applied_boundary_q;
  logic  applied_tick_q;
  logic  applied_commit_q;
  logic  held_without_commit_q;
  logic  pending_at_setup_q;
  logic  commit_at_setup_q;

  assign view = cfg_view(cfg_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b1;
      applied_q <= 1'b0;
      applied_boundary_q <= 1'b0;
      applied_tick_q <= 1'b0;
      applied_commit_q <= 1'b0;
      held_without_commit_q <= 1'b0;
      pending_at_setup_q <= 1'b0;
      commit_at_setup_q <= 1'b0;
    end else begin
      release_q <= release_event;
      applied_q <= release_event && pending_q;
      applied_boundary_q <= release_event && pending_q && !quiet && frame_locked_i && boundary_i;
      applied_tick_q <= release_event && pending_q && !quiet && !frame_locked_i && bank_swap_i;
      applied_commit_q <= release_event && pending_q && hold_q;
      held_without_commit_q <= hold_q && !commit_q;
      if (psel_i && !penable_i) begin
        pending_at_setup_q <= pending_q;
        commit_at_setup_q  <= commit_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    previous_view_q <= view;
    applied_view_q  <= word_view(copies);
  end

  // properties
  logic state_read;
  logic check_held;
  logic check_together;
  logic check_current;
  logic check_pending_shown;
  logic check_commit_shown;

  assign state_read = complete && !pwrite_i && !pslverr_i && paddr_i == ADDR_STATE;
  assign check_held = (view == previous_view_q) || release_q;
  assign check_together = !applied_q || (view == applied_view_q);
  assign check_current = pending_q || (view == word_view(copies));
  assign check_pending_shown = !state_read || (prdata_i[STATE_PENDING_BIT] == pending_at_setup_q);
  assign check_commit_shown = !state_read || (prdata_i[STATE_COMMIT_BIT] == commit_at_setup_q);

`ifdef FORMAL

  always @(posedge clk_i) begin
    if (rst_ni) begin
      held_between_events : assert (check_held);
      applied_together : assert (check_together);
      current_when_idle : assert (check_current);
      pending_shown : assert (check_pending_shown);
      commit_shown : assert (check_commit_shown);
      if (held_without_commit_q) begin
        held_without_commit : assert (view == previous_view_q);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover_boundary :
      cover (applied_boundary_q && view.alpha != previous_view_q.alpha &&
                              view.scale_x != previous_view_q.scale_x);
      cover_block_tick : cover (applied_tick_q && view != previous_view_q);
      cover_quiet :
      cover (applied_q && !applied_boundary_q && !applied_tick_q && view != previous_view_q);
      cover_write_at_event : cover (application && pending_q && shadow_write);
      cover_pending_read : cover (state_read && prdata_i[STATE_PENDING_BIT]);
      cover_commit :
      cover (applied_commit_q && view.alpha != previous_view_q.alpha &&
                              view.window != previous_view_q.window);
      cover_held_event : cover (application && hold_q && !commit_q && pending_q);
      cover_joined : cover (shadow_write && hold_q && commit_q && !application);
      cover_commit_at_event : cover (application && hold_q && pending_q && commit_write);
      cover_commit_read : cover (state_read && prdata_i[STATE_COMMIT_BIT]);
    end
  end

`else

  held_between_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !release_event |=> $stable(view));
  held_without_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q && !commit_q |=> $stable(view));
  applied_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_event && pending_q |=> view == $past(
      word_view(copies)
  ));
  current_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_current);
  pending_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_pending_shown);
  commit_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_commit_shown);

`endif

endmodule
