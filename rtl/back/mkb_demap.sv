`include "mkb_assert.svh"

module mkb_demap
  import mkb_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  srst_i,
    input  meta_t                 meta_i,
    input  sym_beat_t             z_i,
    input  decision_beat_t        decision_i,
    input  demap_cfg_t            cfg_i,
    input  logic           [15:0] scale_x_i,
    input  logic           [15:0] scale_y_i,
    output meta_t                 meta_o,
    output llr_beat_t             llr_o
);

  localparam int unsigned LATENCY = 4;

  localparam int unsigned SCALE_W = 16;
  localparam int unsigned LEVEL_W = 8;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned METRIC_W = SYM_W + 1;
  localparam int unsigned PRODUCT_W = METRIC_W + GAIN_W + 1;
  localparam int unsigned PRODUCT_SHIFT = 14;
  localparam int unsigned ROUNDED_W = PRODUCT_W - PRODUCT_SHIFT;
  localparam int LLR_MAX = 31;

  typedef logic signed [METRIC_W-1:0] metric_t;
  typedef metric_t [BITS_PER_SYM-1:0] metric_sym_t;
  typedef metric_sym_t [LANES-1:0] metric_lanes_t;
  typedef metric_lanes_t [POLS-1:0] metric_beat_t;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef product_t [BITS_PER_SYM-1:0] product_sym_t;
  typedef product_sym_t [LANES-1:0] product_lanes_t;
  typedef product_lanes_t [POLS-1:0] product_beat_t;

  typedef logic signed [ROUNDED_W-1:0] rounded_t;
  typedef rounded_t [BITS_PER_SYM-1:0] rounded_sym_t;
  typedef rounded_sym_t [LANES-1:0] rounded_lanes_t;
  typedef rounded_lanes_t [POLS-1:0] rounded_beat_t;

  typedef logic [GAIN_W-1:0] gain_t;
  typedef gain_t [POLS-1:0] gain_pols_t;

  localparam metric_t THRESHOLD = metric_t'(QAM16_THRESHOLD);
  localparam logic [LEVEL_W-1:0] LEVEL_QPSK = LEVEL_W'(QPSK_LEVEL);
  localparam logic [LEVEL_W-1:0] LEVEL_QAM16 = LEVEL_W'(QAM16_INNER);
  localparam product_t ROUND_HALF = product_t'(1) <<< (PRODUCT_SHIFT - 1);
  localparam rounded_t ROUNDED_MAX = rounded_t'(LLR_MAX);
  localparam rounded_t ROUNDED_MIN = -rounded_t'(LLR_MAX);

  // pipeline registers
  meta_t [LATENCY-1:0] meta_q;
  decision_beat_t [LATENCY-1:0] decision_q;
  metric_beat_t metric_q;
  gain_pols_t gain_q;
  product_beat_t product_q;
  rounded_beat_t rounded_q;
  llr_beat_t llr_q;

  // metadata and decisions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
    end else if (srst_i) begin
      meta_q <= '0;
    end else begin
      meta_q <= {meta_q[LATENCY-2:0], meta_i};
    end
  end

  always_ff @(posedge clk_i) begin
    decision_q <= {decision_q[LATENCY-2:0], decision_i};
  end

  // stage 1: bit metrics and per-polarization gain
  function automatic metric_t sign_metric(input metric_t x, input modulation_e modulation);
    metric_t result;
    result = x;
    if (modulation == MOD_QAM16) begin
      if (x > THRESHOLD) begin
        result = (x <<< 1) - THRESHOLD;
      end else if (x < -THRESHOLD) begin
        result = (x <<< 1) + THRESHOLD;
      end
    end
    return result;
  endfunction

  function automatic metric_t outer_metric(input metric_t x);
    return (x < 0) ? THRESHOLD + x : THRESHOLD - x;
  endfunction

  metric_beat_t metric_d;

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        metric_t re;
        metric_t im;
        re = metric_t'(z_i[pol][lane].re);
        im = metric_t'(z_i[pol][lane].im);
        if (meta_i.modulation == MOD_QAM16) begin
          metric_d[pol][lane][0] = sign_metric(re, MOD_QAM16);
          metric_d[pol][lane][1] = outer_metric(re);
          metric_d[pol][lane][2] = sign_metric(im, MOD_QAM16);
          metric_d[pol][lane][3] = outer_metric(im);
        end else begin
          metric_d[pol][lane][0] = re;
          metric_d[pol][lane][1] = im;
          metric_d[pol][lane][2] = '0;
          metric_d[pol][lane][3] = '0;
        end
      end
    end
  end

  logic [POLS-1:0][SCALE_W-1:0] scale;
  logic [LEVEL_W-1:0] level;
  gain_pols_t gain_d;

  assign scale[0] = cfg_i.scale_override ? cfg_i.scale_x : scale_x_i;
  assign scale[1] = cfg_i.scale_override ? cfg_i.scale_y : scale_y_i;
  assign level = (meta_i.modulation == MOD_QAM16) ? LEVEL_QAM16 : LEVEL_QPSK;

  // the level is under 2^8, so the top 16 bits of the product hold the whole gain
  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      gain_d[pol] = GAIN_W'(((SCALE_W + LEVEL_W)'(scale[pol]) * level) >> LEVEL_W);
    end
  end

  always_ff @(posedge clk_i) begin
    metric_q <= metric_d;
    gain_q   <= gain_d;
  end

  // stage 2: scaling
  always_ff @(posedge clk_i) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int bit_index = 0; bit_index < BITS_PER_SYM; bit_index++) begin
          product_q[pol][lane][bit_index] <=
              product_t'(metric_q[pol][lane][bit_index]) * product_t'({1'b0, gain_q[pol]});
        end
      end
    end
  end

  // stage 3: round half away from zero
  always_ff @(posedge clk_i) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int bit_index = 0; bit_index < BITS_PER_SYM; bit_index++) begin
          product_t product;
          product_t biased;
          product = product_q[pol][lane][bit_index];
          biased  = product + ROUND_HALF - product_t'(product < 0);
          rounded_q[pol][lane][bit_index] <= rounded_t'(biased >>> PRODUCT_SHIFT);
        end
      end
    end
  end

  // stage 4: saturation and the decision sign for zeros
  always_ff @(posedge clk_i) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int bit_index = 0; bit_index < BITS_PER_SYM; bit_index++) begin
          rounded_t rounded;
          logic decided_one;
          llr_t llr;
          rounded = rounded_q[pol][lane][bit_index];
          if (meta_q[LATENCY-2].modulation == MOD_QAM16) begin
            decided_one = decision_q[LATENCY-2][pol][lane][bit_index];
          end else begin
            decided_one = (bit_index == 0) ? decision_q[LATENCY-2][pol][lane].i_neg :
                                             decision_q[LATENCY-2][pol][lane].q_neg;
          end
          if (rounded > ROUNDED_MAX) begin
            llr = llr_t'(LLR_MAX);
          end else if (rounded < ROUNDED_MIN) begin
            llr = -llr_t'(LLR_MAX);
          end else if (rounded == 0) begin
            llr = decided_one ? llr_t'(-1) : llr_t'(1);
          end else begin
            llr = llr_t'(rounded);
          end
          if (meta_q[LATENCY-2].modulation == MOD_QPSK && bit_index >= 2) begin
            llr = '0;
          end
          llr_q[pol][lane][bit_index] <= llr;
        end
      end
    end
  end

  assign meta_o = meta_q[LATENCY-1];
  assign llr_o  = llr_q;

  // every used llr is nonzero and carries the decision's sign
  logic [POLS-1:0][LANES-1:0][BITS_PER_SYM-1:0] sign_mismatch;

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int bit_index = 0; bit_index < BITS_PER_SYM; bit_index++) begin
          logic decided_one;
          logic used;
          used = (meta_q[LATENCY-1].modulation == MOD_QAM16) || (bit_index < 2);
          if (meta_q[LATENCY-1].modulation == MOD_QAM16) begin
            decided_one = decision_q[LATENCY-1][pol][lane][bit_index];
          end else begin
            decided_one = (bit_index == 0) ? decision_q[LATENCY-1][pol][lane].i_neg :
                                             decision_q[LATENCY-1][pol][lane].q_neg;
          end
          sign_mismatch[pol][lane][bit_index] =
              used ? ((llr_q[pol][lane][bit_index] == 0) ||
                      (llr_q[pol][lane][bit_index][LLR_W-1] != decided_one))
                   : (llr_q[pol][lane][bit_index] != 0);
        end
      end
    end
  end

  `MKB_ASSERT_NEVER(llr_sign_follows_decision, meta_o.valid && (|sign_mismatch), clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(meta_valid_known, meta_o.valid, clk_i, rst_ni)
  `MKB_ASSERT_INIT(latency_covers_stages, LATENCY == 4)

endmodule
