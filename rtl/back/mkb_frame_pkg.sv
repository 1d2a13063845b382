package mkb_frame_pkg;

  import mkb_pkg::*;

  // reference sequences, seeds chosen by gen_prbs_seeds.py
  localparam logic [PRBS_W-1:0] PRBS_SEED_X = 15'h5f3e;
  localparam logic [PRBS_W-1:0] PRBS_SEED_Y = 15'h707d;
  localparam int unsigned PREAMBLE_BITS = 2 * PREAMBLE_LEN;
  localparam int unsigned PRBS_BITS = 2 * (PREAMBLE_LEN + PILOTS_PER_SF);
  localparam int unsigned PILOT_INDEX_W = $clog2(PILOTS_PER_SF);
  localparam int unsigned COMBOS = 4;
  localparam int unsigned HYPOTHESES = 4;
  localparam int unsigned MATCH_W = $clog2(PREAMBLE_LEN + 1);

  // beats of one correlation window, and the frame and slip units' latencies
  localparam int unsigned FRAME_WINDOW_BEATS = (LANES + PREAMBLE_LEN - 2) / LANES + 1;
  localparam int unsigned FRAME_LATENCY = FRAME_WINDOW_BEATS + 7;
  localparam int unsigned SLIP_LATENCY = 3;

  typedef logic [PRBS_BITS-1:0] prbs_bits_t;
  typedef logic [MATCH_W-1:0] match_t;

  // correlation combinations, polarization then preamble
  typedef enum logic [1:0] {
    COMBO_XPX = 2'd0,
    COMBO_XPY = 2'd1,
    COMBO_YPX = 2'd2,
    COMBO_YPY = 2'd3
  } combo_e;

  typedef enum logic [2:0] {
    FRAME_IDLE = 3'd0,
    FRAME_SEARCH = 3'd1,
    FRAME_CONFIRM = 3'd2,
    FRAME_LOCKED = 3'd3,
    FRAME_SWAPPED = 3'd4
  } frame_state_e;

  // Evaluated at elaboration only. The output bit is taken before the shift,
  // so bit 0 comes from the seed itself.
  function automatic prbs_bits_t prbs_sequence(input logic [PRBS_W-1:0] seed);
    logic [PRBS_W-1:0] state;
    logic bit_out;
    prbs_bits_t sequence_bits;
    state = seed;
    for (int unsigned n = 0; n < PRBS_BITS; n++) begin
      bit_out = state[PRBS_W-1] ^ state[PRBS_W-2];
      sequence_bits[n] = bit_out;
      state = {state[PRBS_W-2:0], bit_out};
    end
    return sequence_bits;
  endfunction

  localparam prbs_bits_t PRBS_X = prbs_sequence(PRBS_SEED_X);
  localparam prbs_bits_t PRBS_Y = prbs_sequence(PRBS_SEED_Y);

  // quadrant index: 0 (+,+), 1 (-,+), 2 (-,-), 3 (+,-), so j raises it by one
  function automatic quadrant_t sign_quadrant(input logic i_neg, input logic q_neg);
    return {q_neg, i_neg ^ q_neg};
  endfunction

  function automatic quadrant_t preamble_quadrant(input prbs_bits_t bits, input int unsigned n);
    return sign_quadrant(bits[2*n], bits[2*n+1]);
  endfunction

  function automatic quadrant_t pilot_quadrant(input prbs_bits_t bits, input int unsigned k);
    return sign_quadrant(bits[PREAMBLE_BITS+2*k], bits[PREAMBLE_BITS+2*k+1]);
  endfunction

  // decision times j^-turns, exact on the Gray bits
  function automatic decision_t rotate_decision(input decision_t decision, input quadrant_t turns);
    decision_t rotated;
    case (turns)
      2'd0: rotated = decision;
      2'd1: begin
        rotated.i_neg   = decision.q_neg;
        rotated.i_outer = decision.q_outer;
        rotated.q_neg   = !decision.i_neg;
        rotated.q_outer = decision.i_outer;
      end
      2'd2: begin
        rotated.i_neg   = !decision.i_neg;
        rotated.i_outer = decision.i_outer;
        rotated.q_neg   = !decision.q_neg;
        rotated.q_outer = decision.q_outer;
      end
      default: begin
        rotated.i_neg   = !decision.q_neg;
        rotated.i_outer = decision.q_outer;
        rotated.q_neg   = decision.i_neg;
        rotated.q_outer = decision.i_outer;
      end
    endcase
    return rotated;
  endfunction

  // the most negative value negates to the most positive one
  function automatic logic signed [SYM_W-1:0] negate_saturate(input logic signed [SYM_W-1:0] value);
    if (value == {1'b1, {(SYM_W - 1) {1'b0}}}) begin
      return {1'b0, {(SYM_W - 1) {1'b1}}};
    end
    return -value;
  endfunction

  // symbol times j^-turns
  function automatic sym_t rotate_symbol(input sym_t symbol, input quadrant_t turns);
    sym_t rotated;
    case (turns)
      2'd0: rotated = symbol;
      2'd1: begin
        rotated.re = symbol.im;
        rotated.im = negate_saturate(symbol.re);
      end
      2'd2: begin
        rotated.re = negate_saturate(symbol.re);
        rotated.im = negate_saturate(symbol.im);
      end
      default: begin
        rotated.re = negate_saturate(symbol.im);
        rotated.im = symbol.re;
      end
    endcase
    return rotated;
  endfunction

endpackage
