`include "mkb_assert.svh"

module mkb_ted
  import mkb_pkg::*;
(
    input  logic                      clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      srst_i,
    input  meta_t                     meta_i,
    input  sample_beat_t              sample_i,
    input  ted_cfg_t                  cfg_i,
    input  logic                      enable_i,
    output logic signed  [FREQ_W-1:0] freq_word_o,
    output ted_status_t               status_o
);

  localparam int unsigned LEVELS = $clog2(SAMPLES);
  localparam int unsigned TERMS = POLS * LANES;
  localparam int unsigned DIFF_W = SAMPLE_W + 1;
  localparam int unsigned PROD_W = SAMPLE_W + DIFF_W;
  localparam int unsigned TERM_W = PROD_W + 1;
  localparam int unsigned ERROR_W = TERM_W + LEVELS;
  localparam int unsigned PAIR_W = SAMPLE_W + 1;
  localparam int unsigned CONTRAST_PROD_W = 2 * PAIR_W;
  localparam int unsigned PRODUCTS = 2 * TERMS;
  localparam int unsigned CONTRAST_W = CONTRAST_PROD_W + 1 + LEVELS;
  localparam int unsigned HISTORY = 2;
  localparam int unsigned LOW_W = TERM_W / 2;
  localparam int unsigned HIGH_W = TERM_W - LOW_W;
  localparam int unsigned PRODUCT_LOW_W = CONTRAST_PROD_W / 2;
  localparam int unsigned PRODUCT_HIGH_W = CONTRAST_PROD_W - PRODUCT_LOW_W;

  logic signed [SAMPLE_W-1:0] mid_i_q[POLS][LANES];
  logic signed [SAMPLE_W-1:0] mid_q_q[POLS][LANES];
  logic signed [DIFF_W-1:0] diff_i_q[POLS][LANES];
  logic signed [DIFF_W-1:0] diff_q_q[POLS][LANES];
  logic [TERMS-1:0][TERM_W-1:0] term_q;
  logic signed [ERROR_W-1:0] beat_error_q;
  logic signed [PAIR_W-1:0] pair_sum_i_q[POLS][LANES];
  logic signed [PAIR_W-1:0] pair_sum_q_q[POLS][LANES];
  logic signed [PAIR_W-1:0] pair_diff_i_q[POLS][LANES];
  logic signed [PAIR_W-1:0] pair_diff_q_q[POLS][LANES];
  logic [PRODUCTS-1:0][CONTRAST_PROD_W-1:0] product_q;
  logic signed [CONTRAST_W-1:0] beat_contrast;

  sample_t [POLS-1:0][HISTORY-1:0] history_q;
  sample_t [POLS-1:0][SAMPLES+HISTORY-1:0] extended;

  logic [LEVELS+2:0] valid_q;
  logic [LEVELS+2:0] restart_q;
  logic unused_meta;

  assign unused_meta = ^meta_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      restart_q <= '0;
    end else if (srst_i) begin
      valid_q   <= '0;
      restart_q <= '0;
    end else begin
      valid_q   <= {valid_q[LEVELS+1:0], meta_i.valid};
      restart_q <= {restart_q[LEVELS+1:0], meta_i.valid && meta_i.restart};
    end
  end

  // last two samples of the previous beat, zero for a restart beat
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < HISTORY; k++) begin
        extended[p][k] = meta_i.restart ? '0 : history_q[p][k];
      end
      for (int j = 0; j < SAMPLES; j++) begin
        extended[p][HISTORY+j] = sample_i[p][j];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (meta_i.valid) begin
      for (int p = 0; p < POLS; p++) begin
        for (int k = 0; k < HISTORY; k++) begin
          history_q[p][k] <= sample_i[p][SAMPLES-HISTORY+k];
        end
      end
    end
  end

  // differences across each strobe pair and the sample between them
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        mid_i_q[p][j]  <= extended[p][2*j+1].re;
        mid_q_q[p][j]  <= extended[p][2*j+1].im;
        diff_i_q[p][j] <= DIFF_W'(extended[p][2*j+2].re) - DIFF_W'(extended[p][2*j].re);
        diff_q_q[p][j] <= DIFF_W'(extended[p][2*j+2].im) - DIFF_W'(extended[p][2*j].im);
      end
    end
  end

  // strobe against the sample after it, for the eye contrast
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        pair_sum_i_q[p][j]  <= PAIR_W'(sample_i[p][2*j].re) + PAIR_W'(sample_i[p][2*j+1].re);
        pair_sum_q_q[p][j]  <= PAIR_W'(sample_i[p][2*j].im) + PAIR_W'(sample_i[p][2*j+1].im);
        pair_diff_i_q[p][j] <= PAIR_W'(sample_i[p][2*j].re) - PAIR_W'(sample_i[p][2*j+1].re);
        pair_diff_q_q[p][j] <= PAIR_W'(sample_i[p][2*j].im) - PAIR_W'(sample_i[p][2*j+1].im);
      end
    end
  end

  // Gardner term per lane. Both 10 x 11 bit products and their sum form one
  // partial-product tree, smaller than a 16 x 16 bit multiply, which frees a
  // stage for the final add below.
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        term_q[p*LANES+j] <= TERM_W'(PROD_W'(mid_i_q[p][j]) * PROD_W'(diff_i_q[p][j]))
            + TERM_W'(PROD_W'(mid_q_q[p][j]) * PROD_W'(diff_q_q[p][j]));
      end
    end
  end

  // The two contrast products of a lane are registered apart, because their
  // sum behind the 11 x 11 bit products misses the clock at 64 lanes. The
  // sum tree takes them as twice as many terms with one level more.
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        product_q[2*(p*LANES+j)] <= CONTRAST_PROD_W'(pair_sum_i_q[p][j])
            * CONTRAST_PROD_W'(pair_diff_i_q[p][j]);
        product_q[2*(p*LANES+j)+1] <= CONTRAST_PROD_W'(pair_sum_q_q[p][j])
            * CONTRAST_PROD_W'(pair_diff_q_q[p][j]);
      end
    end
  end

  // The terms are summed in two narrow trees, split at bit LOW_W, and joined
  // by one add, because full-width adders at the top of a single tree miss
  // the clock at 64 lanes.
  logic [TERMS-1:0][LOW_W:0] low_terms;
  logic [TERMS-1:0][HIGH_W-1:0] high_terms;
  logic signed [LOW_W+LEVELS:0] low_sum;
  logic signed [HIGH_W+LEVELS-1:0] high_sum;

  always_comb begin
    for (int term = 0; term < TERMS; term++) begin
      low_terms[term]  = {1'b0, term_q[term][LOW_W-1:0]};
      high_terms[term] = term_q[term][TERM_W-1:LOW_W];
    end
  end

  mkb_sum_tree #(
      .N   (TERMS),
      .IN_W(LOW_W + 1)
  ) u_low_sum (
      .clk_i (clk_i),
      .data_i(low_terms),
      .sum_o (low_sum)
  );

  mkb_sum_tree #(
      .N   (TERMS),
      .IN_W(HIGH_W)
  ) u_high_sum (
      .clk_i (clk_i),
      .data_i(high_terms),
      .sum_o (high_sum)
  );

  // The contrast products are split the same way. Their two sums are joined
  // on the way into the loop, whose first stage only scales the contrast.
  logic [PRODUCTS-1:0][PRODUCT_LOW_W:0] low_products;
  logic [PRODUCTS-1:0][PRODUCT_HIGH_W-1:0] high_products;
  logic signed [PRODUCT_LOW_W+LEVELS+1:0] contrast_low_sum;
  logic signed [PRODUCT_HIGH_W+LEVELS:0] contrast_high_sum;

  always_comb begin
    for (int product = 0; product < PRODUCTS; product++) begin
      low_products[product]  = {1'b0, product_q[product][PRODUCT_LOW_W-1:0]};
      high_products[product] = product_q[product][CONTRAST_PROD_W-1:PRODUCT_LOW_W];
    end
  end

  mkb_sum_tree #(
      .N   (PRODUCTS),
      .IN_W(PRODUCT_LOW_W + 1)
  ) u_contrast_low_sum (
      .clk_i (clk_i),
      .data_i(low_products),
      .sum_o (contrast_low_sum)
  );

  mkb_sum_tree #(
      .N   (PRODUCTS),
      .IN_W(PRODUCT_HIGH_W)
  ) u_contrast_high_sum (
      .clk_i (clk_i),
      .data_i(high_products),
      .sum_o (contrast_high_sum)
  );

  assign beat_contrast = (CONTRAST_W'(contrast_high_sum) <<< PRODUCT_LOW_W)
      + CONTRAST_W'(contrast_low_sum);

  always_ff @(posedge clk_i) begin
    beat_error_q <= (ERROR_W'(high_sum) <<< LOW_W) + ERROR_W'(low_sum);
  end

  // loop filter and lock
  mkb_ted_loop u_loop (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .srst_i     (srst_i),
      .enable_i   (enable_i),
      .valid_i    (valid_q[LEVELS+2]),
      .restart_i  (restart_q[LEVELS+2]),
      .error_i    (beat_error_q),
      .contrast_i (beat_contrast),
      .cfg_i      (cfg_i),
      .freq_word_o(freq_word_o),
      .locked_o   (status_o.locked)
  );

  assign status_o.freq_word = freq_word_o;

  `MKB_ASSERT_NEVER(a_restart_without_valid, meta_i.restart && !meta_i.valid, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(a_sample_known, meta_i.valid ? sample_i : '0, clk_i, rst_ni)
  `MKB_ASSERT(a_disabled_word, !enable_i |=> freq_word_o == '0 && !status_o.locked, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(a_word_known, freq_word_o, clk_i, rst_ni)

endmodule
