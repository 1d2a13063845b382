`include "mkb_assert.svh"

module mkb_nco
  import mkb_pkg::*;
#(
    parameter  int unsigned TABLE_W = 10,
    localparam int unsigned LATENCY = 3
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         srst_i,
    input  logic         valid_i,
    input  nco_t         step_i,
    output nco_t         phase_o,
    output phasor_beat_t phasor_o
);

  localparam int unsigned TABLE_SHIFT = NCO_W - TABLE_W;

  // phase of lane 0, one add per clock in the loop
  nco_t phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (srst_i) begin
      phase_q <= '0;
    end else if (valid_i) begin
      phase_q <= phase_q + nco_t'(LANES) * step_i;
    end
  end

  assign phase_o = phase_q;

  // lane offsets j * step
  nco_t first_q;
  nco_t offset_q[LANES];

  always_ff @(posedge clk_i) begin
    first_q <= phase_q;
    for (int lane = 0; lane < LANES; lane++) begin
      offset_q[lane] <= nco_t'(lane) * step_i;
    end
  end

  // lane phases, truncated to the table
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [TABLE_W-1:0] index;
    phasor_t phasor;

    // The lane add feeds the table read in the same clock, which has time to
    // spare.
    assign index = TABLE_W'((first_q + offset_q[lane]) >> TABLE_SHIFT);

    mkb_phasor_rom #(
        .PHASE_W(TABLE_W),
        .LATENCY(LATENCY - 1)
    ) u_rom (
        .clk_i   (clk_i),
        .phase_i (index),
        .phasor_o(phasor)
    );

    for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
      assign phasor_o[pol][lane] = phasor;
    end
  end

  `MKB_ASSERT_KNOWN(phase_known, phase_q, clk_i, rst_ni)
  `MKB_ASSERT(step_known, valid_i |-> !$isunknown(step_i), clk_i, rst_ni)

endmodule
