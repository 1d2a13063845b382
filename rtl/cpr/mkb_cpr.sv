`include "mkb_assert.svh"

module mkb_cpr
  import mkb_pkg::*;
  import mkb_cpr_pkg::*;
(
    input  logic                       clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       srst_i,
    input  meta_t                      meta_i,
    input  sym_beat_t                  sym_i,
    input  quadrant_t      [ POLS-1:0] quadrant_i,
    input  logic           [LANES-1:0] sf_start_i,
    input  logic                       framed_i,
    input  cpr_cfg_t                   cfg_i,
    input  logic                       joint_allowed_i,
    output meta_t                      meta_o,
    output sym_beat_t                  z_o,
    output decision_beat_t             decision_o,
    output decision_beat_t             tentative_o,
    output phasor_beat_t               phasor_o,
    output cpr_status_t                status_o
);

  // input port to output port, in cycles
  localparam int unsigned LATENCY = STAGE_OUT + 1;

  localparam int unsigned SYM_BEAT_W = $bits(sym_beat_t);
  localparam int unsigned STAGE_DEROTATE = STAGE_TERMS - DEROTATE_LATENCY;

  typedef struct packed {
    logic valid;
    logic restart;
    logic stop;
  } meta_flags_t;

  // input stage: restart, table switch, rotation by j^-Q
  logic valid_previous_q;
  logic restart_in;
  logic switch_now;
  logic [LANE_W-1:0] switch_lane;
  logic bank_now;
  tables_t tables;
  logic pending;
  phase_t relative;
  beat_ctrl_t ctrl_d;
  beat_ctrl_t ctrl_q;
  sym_beat_t sym_d;
  sym_beat_t sym_q;
  meta_t meta_d;
  meta_t meta_q;

  assign restart_in = meta_i.valid && (meta_i.restart || !valid_previous_q);

  // Each part takes the software reset from a register of its own, one clock
  // after the glue, so that srst_i drives no net that spans the parts. The
  // copies are set in the hardware reset, so the parts leave both resets one
  // clock after the glue. The relative phase of the parts is not cleared yet
  // in the first clock after srst_i, so the input stage takes it as 0 then.
  (* keep *) logic clear_tentative_q;
  (* keep *) logic [POLS-1:0] clear_terms_q;
  (* keep *) logic [POLS-1:0] clear_scan_q;
  (* keep *) logic [POLS-1:0] clear_recursion_q;
  (* keep *) logic clear_relative_q;
  (* keep *) logic clear_phasor_q;
  (* keep *) logic relative_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_tentative_q <= 1'b1;
      clear_terms_q <= '1;
      clear_scan_q <= '1;
      clear_recursion_q <= '1;
      clear_relative_q <= 1'b1;
      clear_phasor_q <= 1'b1;
      relative_stale_q <= 1'b1;
    end else begin
      clear_tentative_q <= srst_i;
      clear_terms_q <= {POLS{srst_i}};
      clear_scan_q <= {POLS{srst_i}};
      clear_recursion_q <= {POLS{srst_i}};
      clear_relative_q <= srst_i;
      clear_phasor_q <= srst_i;
      relative_stale_q <= srst_i;
    end
  end

  mkb_cpr_alpha_table u_alpha_table (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (srst_i),
      .alpha_i      (cfg_i.alpha),
      .window_i     (cfg_i.window),
      .joint_i      (cfg_i.joint),
      .valid_i      (meta_i.valid),
      .restart_i    (restart_in),
      .sf_start_i   (sf_start_i),
      .framed_i     (framed_i),
      .switch_o     (switch_now),
      .switch_lane_o(switch_lane),
      .bank_o       (bank_now),
      .tables_o     (tables),
      .pending_o    (pending)
  );

  always_comb begin
    ctrl_d = '0;
    ctrl_d.valid = meta_i.valid;
    ctrl_d.restart = restart_in;
    ctrl_d.switch_at.switched = switch_now;
    ctrl_d.switch_at.lane = switch_lane;
    ctrl_d.bank = bank_now;
    ctrl_d.modulation = meta_i.modulation;
    ctrl_d.relative = relative_stale_q ? '0 : relative;
    for (int lane = 0; lane < LANES; lane++) begin
      ctrl_d.joint[lane] = joint_allowed_i &&
          tables[lane_bank(ctrl_d.switch_at, ctrl_d.bank, lane)].joint;
    end
  end

  for (genvar pol = 0; pol < POLS; pol++) begin : g_rotate
    mkb_cpr_rotate u_rotate (
        .quadrant_i(quadrant_i[pol]),
        .sym_i     (sym_i[pol]),
        .sym_o     (sym_d[pol])
    );
  end

  always_comb begin
    meta_d = meta_i;
    meta_d.quadrant = quadrant_i;
  end

  // Every part reads the beat control from a register of its own, one copy
  // per instance, and the delay line to the next part reads another. The
  // copies are kept because synthesis merges registers that hold equal values.
  (* keep *) beat_ctrl_t ctrl_tentative_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_previous_q <= 1'b0;
      ctrl_q <= '0;
      ctrl_tentative_q <= '0;
    end else if (srst_i) begin
      valid_previous_q <= 1'b0;
      ctrl_q <= '0;
      ctrl_tentative_q <= '0;
    end else begin
      valid_previous_q <= meta_i.valid;
      ctrl_q <= ctrl_d;
      ctrl_tentative_q <= ctrl_d;
    end
  end

  always_ff @(posedge clk_i) begin
    sym_q  <= sym_d;
    meta_q <= meta_d;
  end

  // The fourth powers read two copies of the input register, one for the
  // squares and one for the cross products, to split its fan-out. They are
  // kept apart because synthesis merges registers that hold equal values.
  (* keep *)sym_beat_t sym_square_q;
  (* keep *)sym_beat_t sym_cross_q;

  always_ff @(posedge clk_i) begin
    sym_square_q <= sym_d;
    sym_cross_q  <= sym_d;
  end

  // tentative pass
  sym_beat_t sym_derotate_early;
  sym_beat_t sym_derotate;
  decision_beat_t tentative;

  // The delay ends one stage short and the tentative pass registers its read
  // data, so that no logic follows the RAM macros in the same cycle.
  mkb_cpr_delay #(
      .WIDTH(SYM_BEAT_W),
      .DEPTH(STAGE_DEROTATE - 1)
  ) u_sym_derotate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(srst_i),
      .data_i (sym_q),
      .data_o (sym_derotate_early)
  );

  quadrant_t turn;

  mkb_cpr_tentative u_tentative (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_tentative_q),
      .ctrl_i     (ctrl_tentative_q),
      .sym_i      (sym_square_q),
      .sym_cross_i(sym_cross_q),
      .sym_late_i (sym_derotate_early),
      .sym_late_o (sym_derotate),
      .tentative_o(tentative),
      .turn_o     (turn)
  );

  // beat control delay, ending one stage ahead of each part
  beat_ctrl_t ctrl_terms_early;
  beat_ctrl_t ctrl_terms_turned;
  beat_ctrl_t ctrl_scan_early;
  beat_ctrl_t ctrl_join_early;
  beat_ctrl_t ctrl_relative_early;
  beat_ctrl_t ctrl_v_early;

  mkb_cpr_delay #(
      .WIDTH($bits(beat_ctrl_t)),
      .DEPTH(STAGE_TERMS - 1),
      .RESET(1'b1)
  ) u_ctrl_terms (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(srst_i),
      .data_i (ctrl_q),
      .data_o (ctrl_terms_early)
  );

  // from here on the relative phase includes the turns of the joint lanes
  always_comb begin
    ctrl_terms_turned = ctrl_terms_early;
    ctrl_terms_turned.relative = ctrl_terms_early.relative + {turn, (PHASE_W - 2)'(0)};
  end

  mkb_cpr_delay #(
      .WIDTH($bits(beat_ctrl_t)),
      .DEPTH(STAGE_SCAN - STAGE_TERMS),
      .RESET(1'b1)
  ) u_ctrl_scan (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(srst_i),
      .data_i (ctrl_terms_turned),
      .data_o (ctrl_scan_early)
  );

  mkb_cpr_delay #(
      .WIDTH($bits(beat_ctrl_t)),
      .DEPTH(STAGE_JOIN - STAGE_SCAN),
      .RESET(1'b1)
  ) u_ctrl_join (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(srst_i),
      .data_i (ctrl_scan_early),
      .data_o (ctrl_join_early)
  );

  mkb_cpr_delay #(
      .WIDTH($bits(beat_ctrl_t)),
      .DEPTH(STAGE_V - ROM_LATENCY - 1 - STAGE_JOIN),
      .RESET(1'b1)
  ) u_ctrl_relative (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(srst_i),
      .data_i (ctrl_join_early),
      .data_o (ctrl_relative_early)
  );

  mkb_cpr_delay #(
      .WIDTH($bits(beat_ctrl_t)),
      .DEPTH(ROM_LATENCY + 1),
      .RESET(1'b1)
  ) u_ctrl_v (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(srst_i),
      .data_i (ctrl_relative_early),
      .data_o (ctrl_v_early)
  );

  // beat control copies of the parts
  (* keep *) beat_ctrl_t ctrl_terms_q[POLS];
  (* keep *) beat_ctrl_t ctrl_scan_q[POLS];
  (* keep *) beat_ctrl_t ctrl_join_q[POLS];
  (* keep *) phase_t relative_early_q;
  (* keep *) beat_ctrl_t ctrl_phasor_q;
  (* keep *) logic relative_valid_q;
  (* keep *) logic relative_restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int pol = 0; pol < POLS; pol++) begin
        ctrl_terms_q[pol] <= '0;
        ctrl_scan_q[pol]  <= '0;
        ctrl_join_q[pol]  <= '0;
      end
      relative_early_q <= '0;
      ctrl_phasor_q <= '0;
      relative_valid_q <= 1'b0;
      relative_restart_q <= 1'b0;
    end else if (srst_i) begin
      for (int pol = 0; pol < POLS; pol++) begin
        ctrl_terms_q[pol] <= '0;
        ctrl_scan_q[pol]  <= '0;
        ctrl_join_q[pol]  <= '0;
      end
      relative_early_q <= '0;
      ctrl_phasor_q <= '0;
      relative_valid_q <= 1'b0;
      relative_restart_q <= 1'b0;
    end else begin
      for (int pol = 0; pol < POLS; pol++) begin
        ctrl_terms_q[pol] <= ctrl_terms_turned;
        ctrl_scan_q[pol]  <= ctrl_scan_early;
        ctrl_join_q[pol]  <= ctrl_join_early;
      end
      relative_early_q <= ctrl_relative_early.relative;
      ctrl_phasor_q <= ctrl_v_early;
      relative_valid_q <= ctrl_v_early.valid;
      relative_restart_q <= ctrl_v_early.restart;
    end
  end

  // symbols for the terms and the final correction
  sym_beat_t sym_terms;
  sym_beat_t sym_final;

  mkb_cpr_delay #(
      .WIDTH(SYM_BEAT_W),
      .DEPTH(DEROTATE_LATENCY)
  ) u_sym_terms (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(srst_i),
      .data_i (sym_derotate),
      .data_o (sym_terms)
  );

  // one stage short as well, registered again in the phasor step
  mkb_cpr_delay #(
      .WIDTH(SYM_BEAT_W),
      .DEPTH(STAGE_FINAL - STAGE_TERMS - 1)
  ) u_sym_final (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(srst_i),
      .data_i (sym_terms),
      .data_o (sym_final)
  );

  // window sums per polarization
  vsum_beat_t x;
  vsum_beat_t y;
  vsum_beat_t v;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
    mkb_cpr_terms u_terms (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_terms_q[pol]),
        .ctrl_i     (ctrl_terms_q[pol]),
        .sym_i      (sym_terms[pol]),
        .tentative_i(tentative[pol]),
        .tables_i   (tables),
        .x_o        (x[pol])
    );

    mkb_cpr_scan u_scan (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .clear_i (clear_scan_q[pol]),
        .ctrl_i  (ctrl_scan_q[pol]),
        .x_i     (x[pol]),
        .tables_i(tables),
        .y_o     (y[pol])
    );

    mkb_cpr_recursion u_recursion (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .clear_i (clear_recursion_q[pol]),
        .ctrl_i  (ctrl_join_q[pol]),
        .y_i     (y[pol]),
        .tables_i(tables),
        .v_o     (v[pol])
    );
  end

  // relative phase between the polarizations
  mkb_cpr_relative u_relative (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_relative_q),
      .valid_i     (relative_valid_q),
      .restart_i   (relative_restart_q),
      .v_x_i       (v[0][0]),
      .v_y_i       (v[1][0]),
      .floor_i     (cfg_i.magnitude_floor),
      .leak_shift_i(cfg_i.relative_leak_shift),
      .relative_o  (relative)
  );

  // phasors and final decisions
  vsum_beat_t v_normalize;
  vsum_lanes_t v_joint;
  sym_beat_t z;
  decision_beat_t decision;
  phasor_beat_t phasor;
  logic held;

  mkb_cpr_phasor u_phasor (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_phasor_q),
      .ctrl_i          (ctrl_phasor_q),
      .relative_early_i(relative_early_q),
      .v_i             (v),
      .sym_i           (sym_final),
      .floor_i         (cfg_i.magnitude_floor),
      .v_o             (v_normalize),
      .v_joint_o       (v_joint),
      .z_o             (z),
      .decision_o      (decision),
      .phasor_o        (phasor),
      .held_o          (held)
  );

  // tentative decisions to the output
  decision_beat_t tentative_out;

  mkb_cpr_delay #(
      .WIDTH($bits(decision_beat_t)),
      .DEPTH(STAGE_GATE - STAGE_TERMS)
  ) u_tentative_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(srst_i),
      .data_i (tentative),
      .data_o (tentative_out)
  );

  // metadata, flags through reset flops
  meta_t meta_tap;
  meta_t meta_out;
  meta_flags_t flags_q;
  meta_flags_t flags_tap;
  meta_flags_t flags_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else if (srst_i) begin
      flags_q <= '0;
    end else begin
      flags_q <= '{valid: meta_i.valid, restart: meta_i.restart, stop: meta_i.stop};
    end
  end

  mkb_cpr_delay #(
      .WIDTH($bits(meta_t)),
      .DEPTH(STAGE_NORMALIZE)
  ) u_meta_tap (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(srst_i),
      .data_i (meta_q),
      .data_o (meta_tap)
  );

  // The delay ends one stage short, so that meta_o leaves a register and not
  // the read data of a RAM macro.
  meta_t meta_late;

  mkb_cpr_delay #(
      .WIDTH($bits(meta_t)),
      .DEPTH(LATENCY - 2 - STAGE_NORMALIZE)
  ) u_meta_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(srst_i),
      .data_i (meta_tap),
      .data_o (meta_late)
  );

  always_ff @(posedge clk_i) begin
    meta_out <= meta_late;
  end

  mkb_cpr_delay #(
      .WIDTH($bits(meta_flags_t)),
      .DEPTH(STAGE_NORMALIZE),
      .RESET(1'b1)
  ) u_flags_tap (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(srst_i),
      .data_i (flags_q),
      .data_o (flags_tap)
  );

  meta_flags_t flags_last;

  mkb_cpr_delay #(
      .WIDTH($bits(meta_flags_t)),
      .DEPTH(STAGE_GATE - STAGE_NORMALIZE - 1),
      .RESET(1'b1)
  ) u_flags_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(srst_i),
      .data_i (flags_tap),
      .data_o (flags_last)
  );

  // The valid flag zeroes every output word of an invalid beat ahead of the
  // output registers. The gates of each lane read a copy of the flag, kept
  // apart by keep, so that one register does not drive the gates of the
  // whole beat. The output registers are cleared with the glue, so that the
  // outputs are zero in the clock after srst_i.
  (* keep *) logic [LANES-1:0] lane_valid_q[POLS];
  meta_flags_t flags_gate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_gate_q <= '0;
      flags_out <= '0;
      for (int pol = 0; pol < POLS; pol++) begin
        lane_valid_q[pol] <= '0;
      end
    end else if (srst_i) begin
      flags_gate_q <= '0;
      flags_out <= '0;
      for (int pol = 0; pol < POLS; pol++) begin
        lane_valid_q[pol] <= '0;
      end
    end else begin
      flags_gate_q <= flags_last;
      flags_out <= flags_gate_q;
      for (int pol = 0; pol < POLS; pol++) begin
        lane_valid_q[pol] <= {LANES{flags_last.valid}};
      end
    end
  end

  always_comb begin
    meta_o = meta_out;
    meta_o.valid = flags_out.valid;
    meta_o.restart = flags_out.restart;
    meta_o.stop = flags_out.stop;
  end

  sym_beat_t z_q;
  decision_beat_t decision_q;
  decision_beat_t tentative_q;
  phasor_beat_t phasor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z_q <= '0;
      decision_q <= '0;
      tentative_q <= '0;
      phasor_q <= '0;
    end else if (srst_i) begin
      z_q <= '0;
      decision_q <= '0;
      tentative_q <= '0;
      phasor_q <= '0;
    end else begin
      for (int pol = 0; pol < POLS; pol++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          z_q[pol][lane] <= lane_valid_q[pol][lane] ? z[pol][lane] : '0;
          decision_q[pol][lane] <= lane_valid_q[pol][lane] ? decision[pol][lane] : '0;
          tentative_q[pol][lane] <= lane_valid_q[pol][lane] ? tentative_out[pol][lane] : '0;
          phasor_q[pol][lane] <= lane_valid_q[pol][lane] ? phasor[pol][lane] : '0;
        end
      end
    end
  end

  assign z_o = z_q;
  assign decision_o = decision_q;
  assign tentative_o = tentative_q;
  assign phasor_o = phasor_q;

  // status
  logic joint_active_q;
  logic pending_q;
  logic floor_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      joint_active_q <= 1'b0;
      pending_q <= 1'b0;
      floor_hold_q <= 1'b0;
    end else if (srst_i) begin
      joint_active_q <= 1'b0;
      pending_q <= 1'b0;
      floor_hold_q <= 1'b0;
    end else begin
      joint_active_q <= joint_allowed_i && tables[bank_now].joint;
      pending_q <= pending;
      floor_hold_q <= held && flags_gate_q.valid;
    end
  end

  assign status_o = '{
          pending: pending_q,
          joint_active: joint_active_q,
          floor_hold: floor_hold_q
      };

  // taps for the testbench binds, all at the normalization input
  logic v_tap_valid;
  tag_t v_tap_tag;
  logic [LANES-1:0] v_tap_restart;
  logic [LANES-1:0] v_tap_joint_lanes;
  vsum_lanes_t v_tap_x;
  vsum_lanes_t v_tap_y;
  vsum_lanes_t v_tap_joint;
  beat_ctrl_t ctrl_tap;

  mkb_cpr_delay #(
      .WIDTH($bits(beat_ctrl_t)),
      .DEPTH(JOINT_V_LATENCY + 1),
      .RESET(1'b1)
  ) u_ctrl_tap (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(srst_i),
      .data_i (ctrl_v_early),
      .data_o (ctrl_tap)
  );

  assign v_tap_valid = ctrl_tap.valid;
  assign v_tap_tag = meta_tap.tag;
  assign v_tap_x = v_normalize[0];
  assign v_tap_y = v_normalize[1];
  assign v_tap_joint = v_joint;
  assign v_tap_joint_lanes = ctrl_tap.joint;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_tap
    assign v_tap_restart[lane] = lane_restart(ctrl_tap.restart, ctrl_tap.switch_at, lane);
  end

  `MKB_ASSERT_KNOWN(meta_valid_known, meta_o.valid, clk_i, rst_ni)
  `MKB_ASSERT(tap_matches_meta, v_tap_valid == flags_tap.valid, clk_i, rst_ni)
  `MKB_ASSERT(outputs_known, meta_o.valid |-> !$isunknown({z_o, decision_o, phasor_o}), clk_i,
              rst_ni)
  `MKB_ASSERT(tentative_copy_equal, ctrl_tentative_q == ctrl_q, clk_i, rst_ni)
  for (genvar pol = 0; pol < POLS; pol++) begin : g_copy
    `MKB_ASSERT(terms_copies_equal, ctrl_terms_q[pol] == ctrl_terms_q[0], clk_i, rst_ni)
    `MKB_ASSERT(scan_copies_equal, ctrl_scan_q[pol] == ctrl_scan_q[0], clk_i, rst_ni)
    `MKB_ASSERT(join_copies_equal, ctrl_join_q[pol] == ctrl_join_q[0], clk_i, rst_ni)
    `MKB_ASSERT(valid_copies_equal, lane_valid_q[pol] == {LANES{flags_gate_q.valid}}, clk_i, rst_ni)
  end
  `MKB_ASSERT(
      phasor_copy_equal,
      relative_valid_q == ctrl_phasor_q.valid && relative_restart_q == ctrl_phasor_q.restart,
      clk_i, rst_ni)
  `MKB_ASSERT(
      clear_copies_equal,
      clear_terms_q == {POLS{clear_tentative_q}} && clear_scan_q == {POLS{clear_tentative_q}} && clear_recursion_q == {POLS{clear_tentative_q}} && clear_relative_q == clear_tentative_q && clear_phasor_q == clear_tentative_q && relative_stale_q == clear_tentative_q,
      clk_i, rst_ni)
  `MKB_ASSERT(sym_copies_equal, sym_square_q === sym_q && sym_cross_q === sym_q, clk_i, rst_ni)
  `MKB_ASSERT(restart_after_gap, meta_i.valid && !valid_previous_q |-> restart_in, clk_i, rst_ni)

  logic unused;
  assign unused = ^{v_tap_valid, v_tap_tag, v_tap_restart, v_tap_joint_lanes, v_tap_x, v_tap_y,
                    v_tap_joint, flags_tap.restart, flags_tap.stop, ctrl_tap.bank,
                    ctrl_tap.modulation, ctrl_tap.relative};

endmodule
