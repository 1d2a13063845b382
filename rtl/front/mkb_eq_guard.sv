`include "mkb_assert.svh"

module mkb_eq_guard
  import mkb_pkg::*;
#(
    localparam int unsigned TREE_LEVELS = (NTAPS > 1) ? $clog2(NTAPS) : 0,
    localparam int unsigned LATENCY = TREE_LEVELS + 9
) (
    input  logic              clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              srst_i,
    input  logic              flush_i,
    input  logic              load_i,
    input  coef_bank_t        coef_i,
    input  logic              enable_i,
    input  logic       [15:0] threshold_i,
    output logic              singular_o
);

  localparam int unsigned DC_W = COEF_W + TREE_LEVELS;
  localparam int unsigned MAGNITUDE_W = DC_W - 1;
  localparam int unsigned NORM_W = 7;
  localparam int unsigned MAX_SHIFT = MAGNITUDE_W - (NORM_W - 1);
  localparam int unsigned SHIFT_W = $clog2(MAX_SHIFT + 1);
  localparam int unsigned PRODUCT_W = 2 * NORM_W;
  localparam int unsigned PAIR_W = PRODUCT_W + 1;
  localparam int unsigned DET_W = PAIR_W + 1;
  localparam int unsigned ROW_W = PAIR_W;
  localparam int unsigned POWER_W = 2 * DET_W;
  localparam int unsigned ENERGY_W = 2 * ROW_W;
  localparam int unsigned THRESHOLD_W = 16;
  localparam int unsigned ENERGY_LOW_W = 16;
  localparam int unsigned ENERGY_HIGH_W = ENERGY_W - ENERGY_LOW_W;
  localparam int unsigned LIMIT_W = ENERGY_HIGH_W + THRESHOLD_W + 1;

  typedef logic signed [DC_W-1:0] dc_t;
  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [DET_W-1:0] det_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic [ENERGY_W-1:0] energy_t;
  typedef logic [LIMIT_W-1:0] limit_t;

  // [filter][part], part 0 real and 1 imaginary
  typedef dc_t [3:0][1:0] dc_bank_t;
  typedef norm_t [3:0][1:0] norm_bank_t;

  function automatic logic [SHIFT_W-1:0] common_shift(logic [MAGNITUDE_W-1:0] ored);
    logic [SHIFT_W-1:0] shift;
    shift = '0;
    for (int bit_index = NORM_W - 1; bit_index < MAGNITUDE_W; bit_index++) begin
      if (ored[bit_index]) begin
        shift = SHIFT_W'(bit_index - (NORM_W - 2));
      end
    end
    return shift;
  endfunction

  function automatic product_t product(norm_t left, norm_t right);
    return product_t'(left) * product_t'(right);
  endfunction

  logic [LATENCY-2:0] valid_q;
  logic [TREE_LEVELS+5:0][THRESHOLD_W-1:0] threshold_q;
  dc_bank_t dc;
  dc_bank_t dc_q;
  logic [MAGNITUDE_W-1:0] magnitudes;
  logic [SHIFT_W-1:0] shift_q;
  norm_bank_t norm_q;
  product_t [1:0][3:0] det_product_q;
  product_t [1:0][3:0] square_q;
  pair_t [1:0][1:0] det_pair_q;
  row_t [1:0][1:0] row_pair_q;
  det_t det_re_q;
  det_t det_im_q;
  row_t energy_x_q;
  row_t energy_y_q;
  power_t det_re_square_q;
  power_t det_im_square_q;
  energy_t energy_q;
  power_t det_power_q;
  logic [THRESHOLD_W+ENERGY_HIGH_W-1:0] limit_high_q;
  // the low half lies below the unit of the limit
  /* verilator lint_off UNUSEDSIGNAL */
  logic [THRESHOLD_W+ENERGY_LOW_W-1:0] limit_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [THRESHOLD_W-1:0] limit_low_q;
  power_t det_power_late_q;
  limit_t limit_q;

  // evaluations in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      singular_o <= 1'b0;
    end else if (srst_i || flush_i) begin
      valid_q <= '0;
      singular_o <= 1'b0;
    end else begin
      valid_q <= {valid_q[LATENCY-3:0], load_i && enable_i};
      singular_o <= valid_q[LATENCY-2] && det_power_late_q < power_t'(limit_q);
    end
  end

  always_ff @(posedge clk_i) begin
    threshold_q <= {threshold_q[TREE_LEVELS+4:0], threshold_i};
  end

  // DC response of each filter
  for (genvar filter = 0; filter < 4; filter++) begin : g_filter
    for (genvar part = 0; part < 2; part++) begin : g_part
      logic [NTAPS-1:0][DC_W-1:0] terms;

      for (genvar tap = 0; tap < NTAPS; tap++) begin : g_tap
        assign terms[tap] = (part == 0) ? DC_W'(coef_i[filter][tap].re) :
            DC_W'(coef_i[filter][tap].im);
      end

      mkb_adder_tree #(
          .INPUTS(NTAPS),
          .WIDTH (DC_W)
      ) u_tree (
          .clk_i (clk_i),
          .term_i(terms),
          .sum_o (dc[filter][part])
      );
    end
  end

  // one shift for all eight values keeps their ratios
  always_comb begin
    magnitudes = '0;
    for (int filter = 0; filter < 4; filter++) begin
      for (int part = 0; part < 2; part++) begin
        magnitudes |= MAGNITUDE_W'(dc[filter][part] ^ {DC_W{dc[filter][part][DC_W-1]}});
      end
    end
  end

  always_ff @(posedge clk_i) begin
    dc_q <= dc;
    shift_q <= common_shift(magnitudes);
  end

  always_ff @(posedge clk_i) begin
    for (int filter = 0; filter < 4; filter++) begin
      for (int part = 0; part < 2; part++) begin
        norm_q[filter][part] <= norm_t'($signed(dc_q[filter][part]) >>> shift_q);
      end
    end
  end

  // determinant and row energies
  always_ff @(posedge clk_i) begin
    det_product_q[0][0] <= product(norm_q[FILT_XX][0], norm_q[FILT_YY][0]);
    det_product_q[0][1] <= product(norm_q[FILT_XX][1], norm_q[FILT_YY][1]);
    det_product_q[0][2] <= product(norm_q[FILT_XX][0], norm_q[FILT_YY][1]);
    det_product_q[0][3] <= product(norm_q[FILT_XX][1], norm_q[FILT_YY][0]);
    det_product_q[1][0] <= product(norm_q[FILT_XY][0], norm_q[FILT_YX][0]);
    det_product_q[1][1] <= product(norm_q[FILT_XY][1], norm_q[FILT_YX][1]);
    det_product_q[1][2] <= product(norm_q[FILT_XY][0], norm_q[FILT_YX][1]);
    det_product_q[1][3] <= product(norm_q[FILT_XY][1], norm_q[FILT_YX][0]);
    for (int row = 0; row < 2; row++) begin
      for (int column = 0; column < 2; column++) begin
        for (int part = 0; part < 2; part++) begin
          square_q[row][2*column+part] <=
              product(norm_q[POLS*row+column][part], norm_q[POLS*row+column][part]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int term = 0; term < 2; term++) begin
      det_pair_q[term][0] <= pair_t'(det_product_q[term][0]) - pair_t'(det_product_q[term][1]);
      det_pair_q[term][1] <= pair_t'(det_product_q[term][2]) + pair_t'(det_product_q[term][3]);
    end
    for (int row = 0; row < 2; row++) begin
      for (int column = 0; column < 2; column++) begin
        row_pair_q[row][column] <= row_t'(square_q[row][2*column]) +
            row_t'(square_q[row][2*column+1]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    det_re_q   <= det_t'(det_pair_q[0][0]) - det_t'(det_pair_q[1][0]);
    det_im_q   <= det_t'(det_pair_q[0][1]) - det_t'(det_pair_q[1][1]);
    energy_x_q <= row_pair_q[0][0] + row_pair_q[0][1];
    energy_y_q <= row_pair_q[1][0] + row_pair_q[1][1];
  end

  always_ff @(posedge clk_i) begin
    det_re_square_q <= $signed(det_re_q) * $signed(det_re_q);
    det_im_square_q <= $signed(det_im_q) * $signed(det_im_q);
    energy_q <= energy_x_q * energy_y_q;
  end

  // threshold times the energy product, in a high and a low part
  always_ff @(posedge clk_i) begin
    det_power_q  <= det_re_square_q + det_im_square_q;
    limit_high_q <= threshold_q[TREE_LEVELS+5] * energy_q[ENERGY_W-1:ENERGY_LOW_W];
    limit_low_q  <= limit_low[THRESHOLD_W+ENERGY_LOW_W-1:ENERGY_LOW_W];
  end

  assign limit_low = threshold_q[TREE_LEVELS+5] * energy_q[ENERGY_LOW_W-1:0];

  always_ff @(posedge clk_i) begin
    det_power_late_q <= det_power_q;
    limit_q <= limit_t'(limit_high_q) + limit_t'(limit_low_q);
  end

  `MKB_ASSERT_INIT(normalized_fits, MAX_SHIFT < (1 << SHIFT_W))
  `MKB_ASSERT_INIT(power_holds_energy, POWER_W >= ENERGY_W)
  `MKB_ASSERT(hadamard_bound, valid_q[TREE_LEVELS+6] |-> det_power_q <= power_t'($past(energy_q)),
              clk_i, rst_ni)
  `MKB_ASSERT(flush_clears, $past(flush_i) |-> !singular_o && valid_q == '0, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(load_known, load_i, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(singular_known, singular_o, clk_i, rst_ni)

endmodule
