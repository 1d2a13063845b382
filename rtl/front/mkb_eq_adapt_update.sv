`include "mkb_assert.svh"

module mkb_eq_adapt_update
  import mkb_pkg::*;
  import mkb_eq_adapt_pkg::*;
(
    input  logic                        clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        srst_i,
    input  logic                        done_i,
    input  gradient_bank_t              gradient_i,
    input  logic           [  MU_W-1:0] mu_i,
    input  logic           [LEAK_W-1:0] leak_shift_i,
    input  logic                        freeze_i,
    input  logic                        seed_i,
    input  logic                        swap_rows_i,
    input  logic                        hold_i,
    output logic                        coef_load_o,
    output coef_bank_t                  coef_o
);

  localparam int unsigned LOW_W = 16;
  localparam int unsigned HIGH_W = GRAD_W - LOW_W;
  localparam int unsigned PRODUCT_HIGH_W = HIGH_W + MU_W + 1;
  localparam int unsigned PRODUCT_LOW_W = LOW_W + MU_W;
  localparam int unsigned STEP_FULL_W = PRODUCT_HIGH_W + LOW_W - MU_SHIFT + 1;
  localparam int unsigned NEXT_W = TAP_W + 1;
  localparam int unsigned ROUNDED_W = COEF_W + 2;
  localparam logic signed [STEP_FULL_W-1:0] STEP_MAX = STEP_FULL_W'({1'b0, {(TAP_W - 1) {1'b1}}});
  localparam logic signed [STEP_FULL_W-1:0] STEP_MIN = -STEP_FULL_W'({1'b1, {(TAP_W - 1) {1'b0}}});
  localparam logic signed [NEXT_W-1:0] TAP_MAX = NEXT_W'({1'b0, {(TAP_W - 1) {1'b1}}});
  localparam logic signed [NEXT_W-1:0] TAP_MIN = -NEXT_W'({1'b1, {(TAP_W - 1) {1'b0}}});
  localparam logic signed [TAP_W-1:0] TAP_ONE = COEF_ONE << TAP_FRAC;
  localparam logic signed [ROUNDED_W-1:0] COEF_MAX = ROUNDED_W'((1 << (COEF_W - 1)) - 1);

  typedef enum logic [1:0] {
    WRITE_HOLD,
    WRITE_UPDATE,
    WRITE_SEED,
    WRITE_SWAP_ROWS
  } write_e;

  typedef logic signed [PRODUCT_HIGH_W-1:0] product_high_t;
  typedef logic [PRODUCT_LOW_W-1:0] product_low_t;
  typedef logic signed [STEP_FULL_W-1:0] step_full_t;
  typedef logic signed [TAP_W-1:0] tap_value_t;
  typedef logic signed [NEXT_W-1:0] next_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_t;

  function automatic tap_value_t saturate_step(step_full_t value);
    if (value > STEP_MAX) begin
      return STEP_MAX[TAP_W-1:0];
    end else if (value < STEP_MIN) begin
      return STEP_MIN[TAP_W-1:0];
    end
    return value[TAP_W-1:0];
  endfunction

  function automatic tap_value_t leak_update(tap_value_t tap, tap_value_t step,
                                             logic [LEAK_W-1:0] shift);
    next_t next;
    next = next_t'(tap) - next_t'(step);
    if (shift != '0) begin
      next = next - (next_t'(tap) >>> shift);
    end
    if (next > TAP_MAX) begin
      return TAP_MAX[TAP_W-1:0];
    end else if (next < TAP_MIN) begin
      return TAP_MIN[TAP_W-1:0];
    end
    return next[TAP_W-1:0];
  endfunction

  function automatic logic signed [COEF_W-1:0] round_coef(tap_value_t tap);
    rounded_t half_units;
    rounded_t rounded;
    half_units = rounded_t'(tap >>> (TAP_FRAC - 1));
    rounded = (half_units + rounded_t'(1)) >>> 1;
    if (rounded > COEF_MAX) begin
      return COEF_MAX[COEF_W-1:0];
    end
    return rounded[COEF_W-1:0];
  endfunction

  function automatic tap_bank_t centre_spike();
    tap_bank_t bank;
    bank = '0;
    bank[FILT_XX][CENTRE_TAP].re = TAP_ONE;
    bank[FILT_YY][CENTRE_TAP].re = TAP_ONE;
    return bank;
  endfunction

  function automatic coef_bank_t centre_spike_coef();
    coef_bank_t bank;
    bank = '0;
    bank[FILT_XX][CENTRE_TAP].re = COEF_W'(COEF_ONE);
    bank[FILT_YY][CENTRE_TAP].re = COEF_W'(COEF_ONE);
    return bank;
  endfunction

  logic [2:0] done_q;
  logic [2:0] freeze_q;
  logic [2:0][LEAK_W-1:0] leak_shift_q;
  product_high_t [3:0][NTAPS-1:0][1:0] product_high_q;
  product_low_t [3:0][NTAPS-1:0][1:0] product_low_q;
  step_full_t [3:0][NTAPS-1:0][1:0] step_full_q;
  tap_value_t [3:0][NTAPS-1:0][1:0] step_q;
  write_e write_select;
  tap_bank_t tap_q;
  tap_bank_t tap_d;
  logic written_q;

  // step size times gradient, split in a high and a low product
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      freeze_q <= '0;
      leak_shift_q <= '0;
    end else if (srst_i) begin
      done_q <= '0;
      freeze_q <= '0;
      leak_shift_q <= '0;
    end else begin
      done_q <= {done_q[1:0], done_i};
      freeze_q <= {freeze_q[1:0], freeze_i};
      leak_shift_q <= {leak_shift_q[1:0], leak_shift_i};
    end
  end

  for (genvar filter = 0; filter < 4; filter++) begin : g_filter
    for (genvar tap = 0; tap < NTAPS; tap++) begin : g_tap
      logic signed [1:0][GRAD_W-1:0] gradient;

      assign gradient[0] = gradient_i[filter][tap].re;
      assign gradient[1] = gradient_i[filter][tap].im;

      for (genvar part = 0; part < 2; part++) begin : g_part
        always_ff @(posedge clk_i) begin
          product_high_q[filter][tap][part] <= $signed(
              {1'b0, mu_i}
          ) * $signed(
              gradient[part][GRAD_W-1:LOW_W]
          );
          product_low_q[filter][tap][part] <= mu_i * gradient[part][LOW_W-1:0];
          step_full_q[filter][tap][part] <=
              (step_full_t'(product_high_q[filter][tap][part]) <<< (LOW_W - MU_SHIFT)) +
              step_full_t'({1'b0, product_low_q[filter][tap][part][PRODUCT_LOW_W-1:MU_SHIFT]});
          step_q[filter][tap][part] <= saturate_step(step_full_q[filter][tap][part]);
        end
      end
    end
  end

  // tap accumulators
  always_comb begin
    if (hold_i) begin
      write_select = seed_i ? WRITE_SEED : WRITE_HOLD;
    end else if (seed_i) begin
      write_select = WRITE_SEED;
    end else if (swap_rows_i) begin
      write_select = WRITE_SWAP_ROWS;
    end else if (done_q[2] && !freeze_q[2]) begin
      write_select = WRITE_UPDATE;
    end else begin
      write_select = WRITE_HOLD;
    end
  end

  always_comb begin
    tap_d = tap_q;
    case (write_select)
      WRITE_SEED: begin
        tap_d = hold_i ? centre_spike() : lowpass_seed();
      end
      WRITE_SWAP_ROWS: begin
        for (int filter = 0; filter < 4; filter++) begin
          tap_d[filter] = tap_q[filter^POLS];
        end
      end
      WRITE_UPDATE: begin
        for (int filter = 0; filter < 4; filter++) begin
          for (int tap = 0; tap < NTAPS; tap++) begin
            tap_d[filter][tap].re =
                leak_update(tap_q[filter][tap].re, step_q[filter][tap][0], leak_shift_q[2]);
            tap_d[filter][tap].im =
                leak_update(tap_q[filter][tap].im, step_q[filter][tap][1], leak_shift_q[2]);
          end
        end
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_q <= centre_spike();
      written_q <= 1'b0;
    end else if (srst_i) begin
      tap_q <= centre_spike();
      written_q <= 1'b0;
    end else begin
      tap_q <= tap_d;
      written_q <= write_select != WRITE_HOLD;
    end
  end

  // rounding into the shadow bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_o <= centre_spike_coef();
      coef_load_o <= 1'b0;
    end else if (srst_i) begin
      coef_o <= centre_spike_coef();
      coef_load_o <= 1'b0;
    end else begin
      coef_load_o <= written_q;
      if (written_q) begin
        for (int filter = 0; filter < 4; filter++) begin
          for (int tap = 0; tap < NTAPS; tap++) begin
            coef_o[filter][tap].re <= round_coef(tap_q[filter][tap].re);
            coef_o[filter][tap].im <= round_coef(tap_q[filter][tap].im);
          end
        end
      end
    end
  end

  `MKB_ASSERT_INIT(gradient_splits, GRAD_W > LOW_W)
  `MKB_ASSERT(load_follows_write, coef_load_o |-> $past(written_q), clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(done_known, done_i, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(command_known, {seed_i, swap_rows_i, hold_i}, clk_i, rst_ni)

endmodule
