module formal_eq_bank
  import mkb_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         srst_i,
    input meta_t        meta_i,
    input sample_beat_t sample_i,
    input logic         coef_load_i,
    input coef_bank_t   coef_i
);

  logic bank_swap;
  logic block;
  meta_t meta;
  sym_beat_t sym;

  mkb_mimo_eq u_eq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .srst_i     (srst_i),
      .meta_i     (meta_i),
      .sample_i   (sample_i),
      .coef_load_i(coef_load_i),
      .coef_i     (coef_i),
      .bank_swap_o(bank_swap),
      .block_o    (block),
      .meta_o     (meta),
      .sym_o      (sym)
  );

  eq_bank_props u_props (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .srst_i     (srst_i),
      .valid_i    (meta_i.valid),
      .restart_i  (meta_i.restart),
      .coef_load_i(coef_load_i),
      .coef_i     (coef_i),
      .bank_i     (u_eq.active_q),
      .bank_swap_i(bank_swap),
      .block_i    (block),
      .out_valid_i(meta.valid)
  );

  // reset first, then beats whose restart marks are valid
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (!meta_i.restart || meta_i.valid);
  end

  // internal state that makes the properties inductive
  localparam int unsigned LATENCY = $clog2(POLS * NTAPS + 1) + 4;

  logic flags_have_beats_now;

  always_comb begin
    flags_have_beats_now = 1'b1;
    for (int stage = 0; stage < LATENCY; stage++) begin
      if ((u_eq.swap_q[stage] || u_eq.block_q[stage]) && !u_eq.meta_q[stage].valid) begin
        flags_have_beats_now = 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      position_agrees : assert (32'(u_eq.position_q) == 32'(u_props.position_q));
      position_in_block : assert (32'(u_props.position_q) < BLOCK_LEN / LANES);
      pending_agrees : assert (u_eq.pending_q == u_props.pending_q);
      if (u_props.pending_q) begin
        shadow_agrees : assert (u_eq.shadow_q == u_props.loaded_q);
      end
      swaps_agree : assert (u_eq.swap_q == u_props.swap_pipe_q);
      blocks_agree : assert (u_eq.block_q == u_props.start_pipe_q);
      if (u_props.position_q != '0 && !(u_props.beat_q && u_props.start_q)) begin
        block_bank_held : assert (u_props.beat_bank_q == u_props.expected_q);
      end
      flags_have_beats : assert (flags_have_beats_now);
    end
  end

endmodule
