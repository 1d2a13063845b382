`include "mkb_assert.svh"

module mkb_cpr_scan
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
    input  vsum_lanes_t x_i,
    input  tables_t     tables_i,
    output vsum_lanes_t y_o
);

  localparam int unsigned DEPTH = $clog2(LANES);
  localparam int unsigned WEIGHT_W = ALPHA_W + 1;
  localparam int unsigned PRODUCT_W = WEIGHT_W + V_W;

  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  `MKB_ASSERT_INIT(lanes_power_of_two, (1 << DEPTH) == LANES)

  // distance of a level and whether a lane combines there
  function automatic int unsigned level_distance(int unsigned level);
    if (level < DEPTH) begin
      return 1 << level;
    end
    return 1 << (2 * DEPTH - 2 - level);
  endfunction

  function automatic logic level_combines(int unsigned level, int unsigned lane);
    int unsigned distance;
    distance = level_distance(level);
    if (level < DEPTH) begin
      return ((lane + 1) % (2 * distance)) == 0;
    end
    return ((lane + 1) % (2 * distance)) == distance && lane > distance;
  endfunction

  function automatic int unsigned power_index(int unsigned distance);
    return distance - 1;
  endfunction

  // beat control along the scan
  beat_ctrl_t ctrl_stage[SCAN_LATENCY];

  assign ctrl_stage[0] = ctrl_i;

  for (genvar stage = 1; stage < SCAN_LATENCY; stage++) begin : g_ctrl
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

  // level inputs: values and segment flags
  vsum_lanes_t value[SCAN_LEVELS+1];
  logic [LANES-1:0] flag[SCAN_LEVELS+1];

  assign value[0] = x_i;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_flag
    assign flag[0][lane] = lane_restart(ctrl_i.restart, ctrl_i.switch_at, lane);
  end

  for (genvar level = 0; level < SCAN_LEVELS; level++) begin : g_level
    localparam int unsigned DISTANCE = level_distance(level);

    vsum_lanes_t value_q;
    logic [LANES-1:0] flag_2_q;
    vsum_lanes_t value_2_q;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      if (level_combines(level, lane)) begin : g_combine
        // kept per polarization, because the flags of both are equal and a
        // merged register would drive the selects of both
        (* keep *) logic right_flag_q;
        weight_t weight;
        product_t product_re_q;
        product_t product_im_q;
        product_t sum_re;
        product_t sum_im;

        // Past the first level the weight is selected one stage ahead, into a
        // register of each polarization, to keep the table select out of the
        // multiply. The guard on table writes keeps the entry stable meanwhile.
        if (level == 0) begin : g_select
          assign weight = weight_t'({
            1'b0,
            tables_i[lane_bank(
                ctrl_stage[0].switch_at, ctrl_stage[0].bank, lane
            )].power[power_index(
                DISTANCE
            )]
          });
        end else begin : g_select_ahead
          logic   bank_ahead;
          (* keep *)power_t power_q;

          assign bank_ahead = lane_bank(
              ctrl_stage[2*level-1].switch_at, ctrl_stage[2*level-1].bank, lane
          );

          always_ff @(posedge clk_i) begin
            power_q <= tables_i[bank_ahead].power[power_index(DISTANCE)];
          end

          assign weight = weight_t'({1'b0, power_q});
        end

        // multiply
        always_ff @(posedge clk_i) begin
          product_re_q   <= weight * product_t'(value[level][lane-DISTANCE].re);
          product_im_q   <= weight * product_t'(value[level][lane-DISTANCE].im);
          value_q[lane]  <= value[level][lane];
          right_flag_q   <= flag[level][lane];
          flag_2_q[lane] <= flag[level][lane] || flag[level][lane-DISTANCE];
        end

        // add, unless a segment starts in the right node
        assign sum_re = (product_t'(value_q[lane].re) <<< ALPHA_FRAC) + product_re_q
            + product_t'(1 << (ALPHA_FRAC - 1));
        assign sum_im = (product_t'(value_q[lane].im) <<< ALPHA_FRAC) + product_im_q
            + product_t'(1 << (ALPHA_FRAC - 1));

        always_ff @(posedge clk_i) begin
          if (right_flag_q) begin
            value_2_q[lane] <= value_q[lane];
          end else begin
            value_2_q[lane].re <= V_W'(sum_re >>> ALPHA_FRAC);
            value_2_q[lane].im <= V_W'(sum_im >>> ALPHA_FRAC);
          end
        end

        `MKB_ASSERT_NEVER(sum_overflow,
                          ctrl_stage[2*level+1].valid && !right_flag_q
                          && ((sum_re >>> ALPHA_FRAC) != product_t'(V_W'(sum_re >>> ALPHA_FRAC))
                          || (sum_im >>> ALPHA_FRAC) != product_t'(V_W'(sum_im >>> ALPHA_FRAC))),
                          clk_i, rst_ni)

      end else begin : g_pass
        always_ff @(posedge clk_i) begin
          value_q[lane]  <= value[level][lane];
          flag_2_q[lane] <= flag[level][lane];
        end

        always_ff @(posedge clk_i) begin
          value_2_q[lane] <= value_q[lane];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      flag[level+1] <= flag_2_q;
    end

    assign value[level+1] = value_2_q;
  end

  assign y_o = value[SCAN_LEVELS];

endmodule
