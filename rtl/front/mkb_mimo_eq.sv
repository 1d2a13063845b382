`include "mkb_assert.svh"

module mkb_mimo_eq
  import mkb_pkg::*;
#(
    localparam int unsigned CENTRE_OFFSET = ((NTAPS - 1) / 2) % 2,
    localparam int unsigned HISTORY = NTAPS - 1 - CENTRE_OFFSET,
    localparam int unsigned TERMS = POLS * NTAPS + 1,
    localparam int unsigned LATENCY = $clog2(TERMS) + 4
) (
    input  logic         clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic         srst_i,
    input  meta_t        meta_i,
    input  sample_beat_t sample_i,
    input  logic         coef_load_i,
    input  coef_bank_t   coef_i,
    output logic         bank_swap_o,
    output logic         block_o,
    output meta_t        meta_o,
    output sym_beat_t    sym_o
);

  localparam int unsigned EXTENDED = HISTORY + SAMPLES;
  localparam int unsigned BLOCK_BEATS = BLOCK_LEN / LANES;
  localparam int unsigned POSITION_W = (BLOCK_BEATS > 1) ? $clog2(BLOCK_BEATS) : 1;
  localparam int unsigned CENTRE_TAP = (NTAPS - 1) / 2;
  localparam int unsigned WINDOW_GROUPS = 8;

  typedef sample_t [EXTENDED-1:0] extended_t;
  typedef logic [POSITION_W-1:0] position_t;

  function automatic coef_bank_t centre_spike();
    coef_bank_t bank;
    bank = '0;
    bank[FILT_XX][CENTRE_TAP].re = COEF_W'(COEF_ONE);
    bank[FILT_YY][CENTRE_TAP].re = COEF_W'(COEF_ONE);
    return bank;
  endfunction

  extended_t [POLS-1:0] window_q;
  (* keep *) logic [POLS-1:0][WINDOW_GROUPS-1:0] window_write;
  coef_bank_t active_q;
  coef_bank_t shadow_q;
  logic pending_q;
  position_t position_q;
  logic block_start;
  logic swap;
  meta_t [LATENCY-1:0] meta_q;
  logic [LATENCY-1:0] swap_q;
  logic [LATENCY-1:0] block_q;

  // Each eighth of the window of a polarization is written under a kept copy
  // of the beat valid. Synthesis puts the registers of one enable behind one
  // clock gate, and behind a single gate for the whole window they launched
  // too late for the filters.
  assign window_write = {(POLS * WINDOW_GROUPS) {meta_i.valid}};

  // window of the current beat behind its history
  always_ff @(posedge clk_i) begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int index = 0; index < HISTORY; index++) begin
        if (window_write[pol][index*WINDOW_GROUPS/EXTENDED]) begin
          window_q[pol][index] <= meta_i.restart ? '0 : window_q[pol][index+SAMPLES];
        end
      end
      for (int index = 0; index < SAMPLES; index++) begin
        if (window_write[pol][(HISTORY+index)*WINDOW_GROUPS/EXTENDED]) begin
          window_q[pol][HISTORY+index] <= sample_i[pol][index];
        end
      end
    end
  end

  // block position and bank swap
  assign block_start = meta_i.valid && (meta_i.restart || position_q == '0);
  assign swap = block_start && pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
    end else if (srst_i) begin
      position_q <= '0;
    end else if (meta_i.valid) begin
      if (BLOCK_BEATS == 1) begin
        position_q <= '0;
      end else begin
        position_q <= (meta_i.restart ? '0 : position_q) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= centre_spike();
      shadow_q  <= centre_spike();
      pending_q <= 1'b0;
    end else if (srst_i) begin
      active_q  <= centre_spike();
      shadow_q  <= centre_spike();
      pending_q <= 1'b0;
    end else begin
      if (swap) begin
        active_q <= shadow_q;
      end
      if (coef_load_i) begin
        shadow_q <= coef_i;
      end
      pending_q <= coef_load_i || (pending_q && !swap);
    end
  end

  // filters
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    sample_t [POLS-1:0][NTAPS-1:0] lane_window;

    for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
      for (genvar tap = 0; tap < NTAPS; tap++) begin : g_tap
        assign lane_window[pol][tap] = window_q[pol][HISTORY+2*lane+CENTRE_OFFSET-tap];
      end
    end

    for (genvar out = 0; out < POLS; out++) begin : g_out
      mkb_eq_fir u_fir (
          .clk_i   (clk_i),
          .window_i(lane_window),
          .coef_i  (active_q[POLS*out+:POLS]),
          .sym_o   (sym_o[out][lane])
      );
    end
  end

  // metadata
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q  <= {LATENCY{META_IDLE}};
      swap_q  <= '0;
      block_q <= '0;
    end else if (srst_i) begin
      meta_q  <= {LATENCY{META_IDLE}};
      swap_q  <= '0;
      block_q <= '0;
    end else begin
      meta_q  <= {meta_q[LATENCY-2:0], meta_i};
      swap_q  <= {swap_q[LATENCY-2:0], swap};
      block_q <= {block_q[LATENCY-2:0], block_start};
    end
  end

  assign meta_o = meta_q[LATENCY-1];
  assign bank_swap_o = swap_q[LATENCY-1];
  assign block_o = block_q[LATENCY-1];

  `MKB_ASSERT_INIT(odd_taps, NTAPS % 2 == 1)
  `MKB_ASSERT_INIT(whole_blocks, BLOCK_LEN % LANES == 0)
  `MKB_ASSERT(restart_is_valid, meta_i.restart |-> meta_i.valid, clk_i, rst_ni)
  `MKB_ASSERT(first_beat_restarts, meta_i.valid && !$past(meta_i.valid) |-> meta_i.restart, clk_i,
              rst_ni)
  `MKB_ASSERT(tag_steps_by_lanes, meta_i.valid && !meta_i.restart |-> meta_i.tag == $past
                                  (meta_i.tag) + LANES, clk_i, rst_ni)
  `MKB_ASSERT(swap_has_beat, bank_swap_o |-> meta_o.valid, clk_i, rst_ni)
  `MKB_ASSERT(swap_starts_block, bank_swap_o |-> block_o, clk_i, rst_ni)
  `MKB_ASSERT(restart_starts_block, meta_o.restart |-> block_o, clk_i, rst_ni)
  `MKB_ASSERT(swap_clears_pending, swap && !coef_load_i |=> !pending_q, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(load_known, coef_load_i, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(valid_known, meta_i.valid, clk_i, rst_ni)

endmodule
