`include "mkb_assert.svh"

module mkb_cpr_recursion
  import mkb_pkg::*;
  import mkb_cpr_pkg::*;
(
    input  logic        clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        clear_i,
    input  beat_ctrl_t  ctrl_i,
    input  vsum_lanes_t y_i,
    input  tables_t     tables_i,
    output vsum_lanes_t v_o
);

  localparam int unsigned WEIGHT_W = ALPHA_W + 1;
  localparam int unsigned PRODUCT_W = WEIGHT_W + V_W;
  localparam int unsigned SUM_W = V_W + 2;
  localparam logic signed [PRODUCT_W-1:0] HALF = PRODUCT_W'(1 << (ALPHA_FRAC - 1));

  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic sum_t weigh_round(product_t product);
    return SUM_W'((product + HALF) >>> ALPHA_FRAC);
  endfunction

  function automatic weight_t weight_of(power_t power);
    return weight_t'({1'b0, power});
  endfunction

  // beat control, stages 0 to 3
  beat_ctrl_t ctrl_stage[JOIN_LATENCY];

  assign ctrl_stage[0] = ctrl_i;

  for (genvar stage = 1; stage < JOIN_LATENCY; stage++) begin : g_ctrl
    beat_ctrl_t ctrl_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_q <= '0;
      end else if (clear_i) begin
        ctrl_q <= '0;
      end else begin
        ctrl_q <= ctrl_stage[stage-1];
      end
    end

    assign ctrl_stage[stage] = ctrl_q;
  end

  function automatic logic beat_restarts(logic restart, logic switched);
    return restart || switched;
  endfunction

  // end of the previous beat weighted by alpha^N, ahead of the loop
  vsum_t last_q;
  product_t last_re_q;
  product_t last_im_q;
  vsum_t end_q;
  vsum_t [LANES-2:0] y_1_q;

  always_ff @(posedge clk_i) begin
    last_q <= y_i[LANES-1];
    last_re_q <= weight_of(tables_i[ctrl_i.bank].power[LANES-1]) * product_t'(last_q.re);
    last_im_q <= weight_of(tables_i[ctrl_i.bank].power[LANES-1]) * product_t'(last_q.im);
    end_q <= y_i[LANES-1];
    y_1_q <= y_i[LANES-2:0];
  end

  sum_t ahead_re_q;
  sum_t ahead_im_q;
  vsum_t [LANES-2:0] y_2_q;

  always_ff @(posedge clk_i) begin
    if (beat_restarts(ctrl_stage[1].restart, ctrl_stage[1].switch_at.switched)) begin
      ahead_re_q <= sum_t'(end_q.re);
      ahead_im_q <= sum_t'(end_q.im);
    end else begin
      ahead_re_q <= sum_t'(end_q.re) + weigh_round(last_re_q);
      ahead_im_q <= sum_t'(end_q.im) + weigh_round(last_im_q);
    end
    y_2_q <= y_1_q[LANES-2:0];
  end

  // state loop: V(b+1) = ahead(b) + alpha^2N * V(b-1), one multiply and one
  // add in separate cycles
  logic restart_previous_q;
  vsum_t state_q;
  product_t state_re_q;
  product_t state_im_q;
  sum_t next_re;
  sum_t next_im;
  logic carry_state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_previous_q <= 1'b0;
    end else if (clear_i) begin
      restart_previous_q <= 1'b0;
    end else begin
      restart_previous_q <= beat_restarts(ctrl_stage[2].restart, ctrl_stage[2].switch_at.switched);
    end
  end

  assign carry_state = !beat_restarts(
      ctrl_stage[2].restart, ctrl_stage[2].switch_at.switched
  ) && !restart_previous_q;
  assign next_re = ahead_re_q + (carry_state ? weigh_round(state_re_q) : '0);
  assign next_im = ahead_im_q + (carry_state ? weigh_round(state_im_q) : '0);

  always_ff @(posedge clk_i) begin
    state_q.re <= V_W'(next_re);
    state_q.im <= V_W'(next_im);
    state_re_q <= weight_of(tables_i[ctrl_stage[1].bank].power[POWER_2N]) * product_t'(state_q.re);
    state_im_q <= weight_of(tables_i[ctrl_stage[1].bank].power[POWER_2N]) * product_t'(state_q.im);
  end

  // join: V(j) = y(j-1) + alpha^j * V(b), each part cut at a window restart
  logic [LANES-1:0] restart_lane;
  logic [LANES-1:0] restart_upto;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_restart
    assign restart_lane[lane] = lane_restart(ctrl_stage[2].restart, ctrl_stage[2].switch_at, lane);
    if (lane == 0) begin : g_first
      assign restart_upto[lane] = restart_lane[lane];
    end else begin : g_next
      assign restart_upto[lane] = restart_upto[lane-1] || restart_lane[lane];
    end
  end

  vsum_lanes_t v_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_join
    if (lane == 0) begin : g_first
      vsum_t carried_q;

      always_ff @(posedge clk_i) begin
        carried_q <= restart_upto[lane] ? '0 : state_q;
        v_q[lane] <= carried_q;
      end

    end else begin : g_next
      product_t carried_re_q;
      product_t carried_im_q;
      logic carry_q;
      vsum_t before_q;
      sum_t sum_re;
      sum_t sum_im;
      weight_t weight_q;

      // pick the weight one stage ahead to keep the table select out of the
      // multiply; the guard on table writes keeps the entry stable meanwhile
      always_ff @(posedge clk_i) begin
        weight_q <= weight_of(
            tables_i[lane_bank(ctrl_stage[1].switch_at, ctrl_stage[1].bank, lane)].power[lane-1]);
      end

      always_ff @(posedge clk_i) begin
        carried_re_q <= weight_q * product_t'(state_q.re);
        carried_im_q <= weight_q * product_t'(state_q.im);
        carry_q <= !restart_upto[lane];
        before_q <= restart_lane[lane] ? '0 : y_2_q[lane-1];
      end

      assign sum_re = sum_t'(before_q.re) + (carry_q ? weigh_round(carried_re_q) : '0);
      assign sum_im = sum_t'(before_q.im) + (carry_q ? weigh_round(carried_im_q) : '0);

      always_ff @(posedge clk_i) begin
        v_q[lane].re <= V_W'(sum_re);
        v_q[lane].im <= V_W'(sum_im);
      end

      `MKB_ASSERT_NEVER(
          join_overflow,
          ctrl_stage[3].valid && (sum_re != sum_t'(V_W'(sum_re)) || sum_im != sum_t'(V_W'(sum_im))),
          clk_i, rst_ni)
    end
  end

  assign v_o = v_q;

  `MKB_ASSERT_NEVER(
      state_overflow,
      ctrl_stage[2].valid && (next_re != sum_t'(V_W'(next_re)) || next_im != sum_t'(V_W'(next_im))),
      clk_i, rst_ni)

endmodule
