`include "mkb_assert.svh"

module mkb_eq_adapt_dd
  import mkb_pkg::*;
  import mkb_eq_adapt_pkg::*;
(
    input  logic                      clk_i,
    input  sym_beat_t                 z_i,
    input  decision_beat_t            decision_i,
    input  phasor_beat_t              phasor_i,
    input  quadrant_t      [POLS-1:0] quadrant_i,
    input  nco_t                      nco_phase_i,
    input  nco_t                      nco_step_i,
    input  modulation_e               modulation_i,
    output error_beat_t               error_o
);

  localparam int unsigned DIFF_W = SYM_W + 1;
  localparam int unsigned BACK_W = DIFF_W + PHASOR_W + 1;
  localparam int unsigned BACK_SHIFT = $clog2(SYM_ONE) + $clog2(PHASOR_ONE) - $clog2(ERROR_ONE);
  localparam int unsigned TURNED_W = BACK_W - BACK_SHIFT + 2;
  localparam int unsigned FINAL_W = TURNED_W + PHASOR_W + 1;
  localparam int unsigned FINAL_SHIFT = $clog2(PHASOR_ONE);
  localparam int unsigned SCALED_W = FINAL_W - FINAL_SHIFT;
  localparam logic signed [BACK_W-1:0] BACK_ROUND = 1 << (BACK_SHIFT - 1);
  localparam logic signed [SCALED_W-1:0] ERROR_MAX = (1 << (ERROR_W - 1)) - 1;
  localparam logic signed [SCALED_W-1:0] ERROR_MIN = -(1 << (ERROR_W - 1));

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [BACK_W-1:0] back_t;
  typedef logic signed [TURNED_W-1:0] turned_t;
  typedef logic signed [FINAL_W-1:0] final_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  function automatic logic signed [SYM_W-1:0] level(logic negative, logic outer,
                                                    modulation_e modulation);
    logic signed [SYM_W-1:0] magnitude;
    if (modulation == MOD_QAM16) begin
      magnitude = outer ? SYM_W'(QAM16_OUTER) : SYM_W'(QAM16_INNER);
    end else begin
      magnitude = SYM_W'(QPSK_LEVEL);
    end
    return negative ? -magnitude : magnitude;
  endfunction

  function automatic logic signed [ERROR_W-1:0] saturate(scaled_t value);
    if (value > ERROR_MAX) begin
      return ERROR_MAX[ERROR_W-1:0];
    end else if (value < ERROR_MIN) begin
      return ERROR_MIN[ERROR_W-1:0];
    end
    return value[ERROR_W-1:0];
  endfunction

  nco_t nco_phase_q;
  nco_t nco_step_q;

  always_ff @(posedge clk_i) begin
    nco_phase_q <= nco_phase_i;
    nco_step_q  <= nco_step_i;
  end

  for (genvar lane = 0; lane < GRAD_LANES; lane++) begin : g_lane
    localparam int unsigned SOURCE = GRAD_FIRST_LANE + lane;

    logic [NCO_PHASOR_W-1:0] lane_phase_q;
    phasor_t nco_phasor;
    phasor_t [1:0] nco_phasor_q;

    // NCO phasor of the lane, as the frequency-offset unit derotated it
    always_ff @(posedge clk_i) begin
      lane_phase_q <= NCO_PHASOR_W'((nco_phase_q + NCO_W'(SOURCE) * nco_step_q) >>
                                   (NCO_W - NCO_PHASOR_W));
    end

    mkb_phasor_rom #(
        .PHASE_W(NCO_PHASOR_W)
    ) u_phasor_rom (
        .clk_i   (clk_i),
        .phase_i (lane_phase_q),
        .phasor_o(nco_phasor)
    );

    always_ff @(posedge clk_i) begin
      nco_phasor_q <= {nco_phasor_q[0], nco_phasor};
    end

    for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
      sym_t z_q;
      logic signed [SYM_W-1:0] point_re_q;
      logic signed [SYM_W-1:0] point_im_q;
      phasor_t carrier_q;
      phasor_t carrier_2_q;
      quadrant_t [4:0] quadrant_q;
      diff_t diff_re_q;
      diff_t diff_im_q;
      back_t [3:0] back_product_q;
      back_t back_re_q;
      back_t back_im_q;
      turned_t rounded_re_q;
      turned_t rounded_im_q;
      turned_t turned_re_q;
      turned_t turned_im_q;
      final_t [3:0] final_product_q;
      final_t final_re_q;
      final_t final_im_q;

      // error in the carrier recovery domain
      always_ff @(posedge clk_i) begin
        z_q <= z_i[pol][SOURCE];
        point_re_q <= level(
            decision_i[pol][SOURCE].i_neg, decision_i[pol][SOURCE].i_outer, modulation_i
        );
        point_im_q <= level(
            decision_i[pol][SOURCE].q_neg, decision_i[pol][SOURCE].q_outer, modulation_i
        );
        carrier_q <= phasor_i[pol][SOURCE];
        quadrant_q <= {quadrant_q[3:0], quadrant_i[pol]};
        diff_re_q <= diff_t'(z_q.re) - diff_t'(point_re_q);
        diff_im_q <= diff_t'(z_q.im) - diff_t'(point_im_q);
        carrier_2_q <= carrier_q;
      end

      // back through the carrier phasor
      always_ff @(posedge clk_i) begin
        back_product_q[0] <= diff_re_q * carrier_2_q.re;
        back_product_q[1] <= diff_im_q * carrier_2_q.im;
        back_product_q[2] <= diff_re_q * carrier_2_q.im;
        back_product_q[3] <= diff_im_q * carrier_2_q.re;
        back_re_q <= back_product_q[0] - back_product_q[1];
        back_im_q <= back_product_q[2] + back_product_q[3];
        rounded_re_q <= turned_t'((back_re_q + BACK_ROUND) >>> BACK_SHIFT);
        rounded_im_q <= turned_t'((back_im_q + BACK_ROUND) >>> BACK_SHIFT);
      end

      // back through the quadrant
      always_ff @(posedge clk_i) begin
        case (quadrant_q[4])
          2'd0: begin
            turned_re_q <= rounded_re_q;
            turned_im_q <= rounded_im_q;
          end
          2'd1: begin
            turned_re_q <= -rounded_im_q;
            turned_im_q <= rounded_re_q;
          end
          2'd2: begin
            turned_re_q <= -rounded_re_q;
            turned_im_q <= -rounded_im_q;
          end
          default: begin
            turned_re_q <= rounded_im_q;
            turned_im_q <= -rounded_re_q;
          end
        endcase
      end

      // back through the NCO phasor
      always_ff @(posedge clk_i) begin
        final_product_q[0] <= turned_re_q * nco_phasor_q[1].re;
        final_product_q[1] <= turned_im_q * nco_phasor_q[1].im;
        final_product_q[2] <= turned_re_q * nco_phasor_q[1].im;
        final_product_q[3] <= turned_im_q * nco_phasor_q[1].re;
        final_re_q <= final_product_q[0] - final_product_q[1];
        final_im_q <= final_product_q[2] + final_product_q[3];
        error_o[lane][pol].re <= saturate(scaled_t'(final_re_q >>> FINAL_SHIFT));
        error_o[lane][pol].im <= saturate(scaled_t'(final_im_q >>> FINAL_SHIFT));
      end
    end
  end

  `MKB_ASSERT_INIT(lane_phase_fits, LANES - 1 < (1 << NCO_W))

endmodule
