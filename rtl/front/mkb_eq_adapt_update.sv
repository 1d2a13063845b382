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
    input  tap_bank_t                   seed_bank_i,
    input  logic                        swap_rows_i,
    input  logic                        hold_i,
    input  logic                        guard_i,
    input  logic                        seed_next_i,
    input  logic                        rewrite_i,
    output logic                        update_due_o,
    output logic                        update_frozen_o,
    output logic                        guard_pending_o,
    output logic                        coef_load_o,
    output coef_bank_t                  coef_o,
    output coef_bank_t                  guard_coef_o,
    output logic                        reseeded_o
);

  localparam int unsigned LOW_W = 16;
  localparam int unsigned HIGH_W = GRAD_W - LOW_W;
  localparam int unsigned MU_HALF_W = MU_SHIFT;
  localparam int unsigned PRODUCT_HIGH_W = HIGH_W + MU_HALF_W + 1;
  localparam int unsigned PRODUCT_LOW_W = LOW_W + MU_HALF_W;
  localparam int unsigned STEP_FULL_W = HIGH_W + MU_W + 1 + LOW_W - MU_SHIFT + 1;
  localparam int unsigned STEP_LOW_W = STEP_FULL_W / 2;
  localparam int unsigned STEP_HIGH_W = STEP_FULL_W - STEP_LOW_W;
  localparam int unsigned STEP_CARRY_W = 2;
  localparam int unsigned NEXT_W = TAP_W + 1;
  localparam int unsigned LOW_SUM_W = NEXT_W / 2;
  localparam int unsigned HIGH_SUM_W = NEXT_W - LOW_SUM_W;
  localparam int unsigned ROUNDED_W = COEF_W + 2;
  localparam logic signed [STEP_FULL_W-1:0] STEP_MAX = STEP_FULL_W'({1'b0, {(TAP_W - 1) {1'b1}}});
  localparam logic signed [STEP_FULL_W-1:0] STEP_MIN = -STEP_FULL_W'({1'b1, {(TAP_W - 1) {1'b0}}});
  localparam logic signed [NEXT_W-1:0] TAP_MAX = NEXT_W'({1'b0, {(TAP_W - 1) {1'b1}}});
  localparam logic signed [NEXT_W-1:0] TAP_MIN = -NEXT_W'({1'b1, {(TAP_W - 1) {1'b0}}});
  localparam logic signed [TAP_W-1:0] TAP_ONE = COEF_ONE << TAP_FRAC;
  localparam logic signed [ROUNDED_W-1:0] COEF_MAX = ROUNDED_W'((1 << (COEF_W - 1)) - 1);

  typedef enum logic [2:0] {
    WRITE_HOLD,
    WRITE_UPDATE,
    WRITE_SEED,
    WRITE_SWAP_ROWS,
    WRITE_GUARD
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

  // The three-operand sum is written as a carry-save stage and a carry-select
  // adder, because synthesis otherwise builds one ripple chain that misses the
  // clock in this one-cycle loop. tap - step - leak = tap + ~step + ~leak + 2.
  function automatic next_t carry_select_sum(next_t left, next_t right);
    logic [LOW_SUM_W:0] low;
    logic [HIGH_SUM_W-1:0] high_carry_clear;
    logic [HIGH_SUM_W-1:0] high_carry_set;
    low = {1'b0, left[LOW_SUM_W-1:0]} + {1'b0, right[LOW_SUM_W-1:0]} + 1'b1;
    high_carry_clear = left[NEXT_W-1:LOW_SUM_W] + right[NEXT_W-1:LOW_SUM_W];
    high_carry_set = left[NEXT_W-1:LOW_SUM_W] + right[NEXT_W-1:LOW_SUM_W] + 1'b1;
    return {low[LOW_SUM_W] ? high_carry_set : high_carry_clear, low[LOW_SUM_W-1:0]};
  endfunction

  function automatic tap_value_t leak_update(tap_value_t tap, tap_value_t step, tap_value_t leak);
    next_t tap_term;
    next_t step_term;
    next_t leak_term;
    next_t save_sum;
    next_t save_carry;
    next_t next;
    tap_term = next_t'(tap);
    step_term = ~next_t'(step);
    leak_term = ~next_t'(leak);
    save_sum = tap_term ^ step_term ^ leak_term;
    save_carry = {
      NEXT_W'((tap_term & step_term) | (tap_term & leak_term) | (step_term & leak_term)) << 1
    } | NEXT_W'(1);
    next = carry_select_sum(save_sum, save_carry);
    if (next[NEXT_W-1] != next[NEXT_W-2]) begin
      return next[NEXT_W-1] ? TAP_MIN[TAP_W-1:0] : TAP_MAX[TAP_W-1:0];
    end
    return next[TAP_W-1:0];
  endfunction

  function automatic tap_value_t leak_of(tap_value_t tap, logic [LEAK_W-1:0] shift, logic on);
    if (!on) begin
      return '0;
    end
    return tap >>> shift;
  endfunction

  // Negated parts take the bitwise complement, -A - 1, which rounds to exactly
  // the negated coefficient. -A would round one step off at a half.
  function automatic tap_bank_t guard_reseed(tap_bank_t bank);
    tap_bank_t seeded;
    seeded = bank;
    for (int tap = 0; tap < NTAPS; tap++) begin
      seeded[FILT_YX][tap].re = ~bank[FILT_XY][NTAPS-1-tap].re;
      seeded[FILT_YX][tap].im = bank[FILT_XY][NTAPS-1-tap].im;
      seeded[FILT_YY][tap].re = bank[FILT_XX][NTAPS-1-tap].re;
      seeded[FILT_YY][tap].im = ~bank[FILT_XX][NTAPS-1-tap].im;
    end
    return seeded;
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
  logic [1:0][LEAK_W-1:0] leak_shift_q;
  product_high_t [3:0][NTAPS-1:0][1:0][1:0] product_high_q;
  product_low_t [3:0][NTAPS-1:0][1:0][1:0] product_low_q;
  logic [3:0][NTAPS-1:0][1:0][STEP_LOW_W+STEP_CARRY_W-1:0] step_low_q;
  logic [3:0][NTAPS-1:0][1:0][STEP_HIGH_W-1:0] step_high_q;
  tap_value_t [3:0][NTAPS-1:0][1:0] step_q;
  tap_value_t [3:0][NTAPS-1:0][1:0] leaks;
  write_e write_select;
  tap_bank_t tap_q;
  tap_bank_t tap_d;
  logic written_q;
  logic guard_pending_q;
  logic guard_request;
  logic guard_written_q;
  (* keep *) coef_bank_t guard_coef_q;

  // step size times gradient in four products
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
      // a rewrite drops every block in flight
      freeze_q <= {freeze_q[1:0], freeze_i} | {3{rewrite_i}};
      leak_shift_q <= {leak_shift_q[0], leak_shift_i};
    end
  end

  for (genvar filter = 0; filter < 4; filter++) begin : g_filter
    for (genvar tap = 0; tap < NTAPS; tap++) begin : g_tap
      logic signed [1:0][GRAD_W-1:0] gradient;

      // Every tap registers copies of its own of the step size and the leak
      // shift, marked keep so that synthesis does not join the equal copies
      // back into registers whose fan-out reaches every multiplier and shifter.
      (* keep *) logic [MU_W-1:0] mu_q;
      (* keep *) logic [LEAK_W-1:0] tap_leak_shift_q;
      (* keep *) logic tap_leak_on_q;

      always_ff @(posedge clk_i) begin
        mu_q <= mu_i;
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          tap_leak_shift_q <= '0;
          tap_leak_on_q <= 1'b0;
        end else begin
          tap_leak_shift_q <= leak_shift_q[1];
          tap_leak_on_q <= leak_shift_q[1] != '0;
        end
      end

      assign leaks[filter][tap][0] = leak_of(
          tap_q[filter][tap].re, tap_leak_shift_q, tap_leak_on_q
      );
      assign leaks[filter][tap][1] = leak_of(
          tap_q[filter][tap].im, tap_leak_shift_q, tap_leak_on_q
      );

      assign gradient[0] = gradient_i[filter][tap].re;
      assign gradient[1] = gradient_i[filter][tap].im;

      for (genvar part = 0; part < 2; part++) begin : g_part
        for (genvar half = 0; half < 2; half++) begin : g_half
          always_ff @(posedge clk_i) begin
            product_high_q[filter][tap][part][half] <= $signed(
                {1'b0, mu_q[half*MU_HALF_W+:MU_HALF_W]}
            ) * $signed(
                gradient[part][GRAD_W-1:LOW_W]
            );
            product_low_q[filter][tap][part][half] <=
                mu_q[half*MU_HALF_W+:MU_HALF_W] * gradient[part][LOW_W-1:0];
          end
        end

        // The step size is split at MU_SHIFT, so only the lowest product has
        // bits below the shift and truncating it alone gives the same floor.
        step_full_t [3:0] terms;

        assign terms[0] =
            step_full_t'(product_high_q[filter][tap][part][1]) <<< (LOW_W + MU_HALF_W - MU_SHIFT);
        assign terms[1] = step_full_t'(product_high_q[filter][tap][part][0]) <<< (LOW_W - MU_SHIFT);
        assign terms[2] = step_full_t'({1'b0, product_low_q[filter][tap][part][1]});
        assign terms[3] = step_full_t'({
          1'b0, product_low_q[filter][tap][part][0][PRODUCT_LOW_W-1:MU_SHIFT]
        });

        // The sum of the four terms is split at STEP_LOW_W. The carries of the
        // low half join the high half in the saturation stage, so that neither
        // stage holds the whole carry chain.
        always_ff @(posedge clk_i) begin
          step_low_q[filter][tap][part] <=
              (STEP_LOW_W + STEP_CARRY_W)'(terms[0][STEP_LOW_W-1:0]) +
              (STEP_LOW_W + STEP_CARRY_W)'(terms[1][STEP_LOW_W-1:0]) +
              (STEP_LOW_W + STEP_CARRY_W)'(terms[2][STEP_LOW_W-1:0]) +
              (STEP_LOW_W + STEP_CARRY_W)'(terms[3][STEP_LOW_W-1:0]);
          step_high_q[filter][tap][part] <=
              terms[0][STEP_FULL_W-1:STEP_LOW_W] + terms[1][STEP_FULL_W-1:STEP_LOW_W] +
              terms[2][STEP_FULL_W-1:STEP_LOW_W] + terms[3][STEP_FULL_W-1:STEP_LOW_W];
          step_q[filter][tap][part] <= saturate_step(
              step_full_t'({
                step_high_q[filter][tap][part] +
                STEP_HIGH_W'(step_low_q[filter][tap][part][STEP_LOW_W+:STEP_CARRY_W]),
                step_low_q[filter][tap][part][STEP_LOW_W-1:0]
              })
          );
        end
      end
    end
  end

  // The glue decodes the rewrite from these registers and returns it on
  // rewrite_i, which feeds registers alone, so that no path runs from an
  // input of this part to an output.
  assign update_due_o = done_q[2];
  assign update_frozen_o = freeze_q[2];
  assign guard_pending_o = guard_pending_q;

  // tap accumulators
  assign guard_request = guard_pending_q || guard_i;

  always_comb begin
    if (hold_i) begin
      write_select = seed_i ? WRITE_SEED : WRITE_HOLD;
    end else if (seed_i) begin
      write_select = WRITE_SEED;
    end else if (swap_rows_i) begin
      write_select = WRITE_SWAP_ROWS;
    end else if (done_q[2] && !freeze_q[2]) begin
      write_select = guard_request ? WRITE_GUARD : WRITE_UPDATE;
    end else begin
      write_select = WRITE_HOLD;
    end
  end

  always_comb begin
    tap_d = tap_q;
    case (write_select)
      WRITE_SEED: begin
        tap_d = hold_i ? centre_spike() : seed_bank_i;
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
                leak_update(tap_q[filter][tap].re, step_q[filter][tap][0], leaks[filter][tap][0]);
            tap_d[filter][tap].im =
                leak_update(tap_q[filter][tap].im, step_q[filter][tap][1], leaks[filter][tap][1]);
          end
        end
      end
      WRITE_GUARD: begin
        tap_d = guard_reseed(tap_q);
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_q <= centre_spike();
      written_q <= 1'b0;
      guard_pending_q <= 1'b0;
      guard_written_q <= 1'b0;
    end else if (srst_i) begin
      tap_q <= centre_spike();
      written_q <= 1'b0;
      guard_pending_q <= 1'b0;
      guard_written_q <= 1'b0;
    end else begin
      tap_q <= tap_d;
      written_q <= write_select != WRITE_HOLD;
      guard_pending_q <= guard_request && !rewrite_i && !hold_i;
      guard_written_q <= write_select == WRITE_GUARD;
    end
  end

  // rounding into the shadow bank
  // The coefficient registers load in every clock, with no enable, because a
  // clock gate in front of them delays the output past its budget. The
  // accumulators change only in a write, so the value changes only after one.
  // The guard reads a kept copy, so that these registers drive the port alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_o <= centre_spike_coef();
      guard_coef_q <= centre_spike_coef();
      coef_load_o <= 1'b0;
      reseeded_o <= 1'b0;
    end else if (srst_i) begin
      coef_o <= centre_spike_coef();
      guard_coef_q <= centre_spike_coef();
      coef_load_o <= 1'b0;
      reseeded_o <= 1'b0;
    end else begin
      coef_load_o <= written_q;
      // a seed written next replaces the re-seeded bank, so it gives no event
      reseeded_o  <= guard_written_q && !seed_next_i && !seed_i;
      for (int filter = 0; filter < 4; filter++) begin
        for (int tap = 0; tap < NTAPS; tap++) begin
          coef_o[filter][tap].re <= round_coef(tap_q[filter][tap].re);
          coef_o[filter][tap].im <= round_coef(tap_q[filter][tap].im);
          guard_coef_q[filter][tap].re <= round_coef(tap_q[filter][tap].re);
          guard_coef_q[filter][tap].im <= round_coef(tap_q[filter][tap].im);
        end
      end
    end
  end

  assign guard_coef_o = guard_coef_q;

  `MKB_ASSERT_INIT(gradient_splits, GRAD_W > LOW_W)
  `MKB_ASSERT_INIT(step_size_halves, MU_W == 2 * MU_HALF_W)
  `MKB_ASSERT(load_follows_write, coef_load_o |-> $past(written_q), clk_i, rst_ni)
  `MKB_ASSERT(reseed_is_loaded, reseeded_o |-> coef_load_o, clk_i, rst_ni)
  `MKB_ASSERT(guard_copy_equal, guard_coef_q == coef_o, clk_i, rst_ni)
  `MKB_ASSERT(guard_replaces_block, write_select == WRITE_GUARD |-> done_q[2] && !freeze_q[2],
              clk_i, rst_ni)
  `MKB_ASSERT(rewrite_is_write,
              rewrite_i == (write_select inside {WRITE_SEED, WRITE_SWAP_ROWS, WRITE_GUARD}), clk_i,
              rst_ni)
  `MKB_ASSERT(rewrite_drops_next_update, $past(rewrite_i) && !$past(srst_i)
                                         |-> write_select != WRITE_UPDATE, clk_i, rst_ni)
  `MKB_ASSERT(seed_withholds_event, seed_next_i || seed_i |=> !reseeded_o, clk_i, rst_ni)
  `MKB_ASSERT(hold_drops_guard, $past(hold_i) |-> !guard_pending_q, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(done_known, done_i, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(command_known, {seed_i, swap_rows_i, hold_i, guard_i, seed_next_i, rewrite_i},
                    clk_i, rst_ni)

endmodule
