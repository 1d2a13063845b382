`include "mkb_assert.svh"

module mkb_ingress_deskew
  import mkb_pkg::*;
#(
    localparam int unsigned MAX_DELAY = 16,
    localparam int unsigned TAPS      = 4,
    localparam int unsigned WINDOW    = SAMPLES + TAPS - 1,
    localparam int unsigned HISTORY   = MAX_DELAY + TAPS - 1,
    localparam int unsigned EXTENDED  = HISTORY + SAMPLES,
    localparam int unsigned SHIFT_W   = $clog2(MAX_DELAY + 1)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              valid_i,
    input  logic                              restart_i,
    input  adc_rail_t                         rail_i,
    input  logic      [       4:0]            int_delay_i,
    output logic      [WINDOW-1:0][ADC_W-1:0] window_o
);

  logic [ HISTORY-1:0][   ADC_W-1:0]            history_q;
  logic [EXTENDED-1:0][   ADC_W-1:0]            extended;
  logic [   SHIFT_W:0][EXTENDED-1:0][ADC_W-1:0] shifted;
  logic [ SHIFT_W-1:0]                          shift;

  // history and beat, oldest first; a restart beat sees zeros before it
  always_comb begin
    for (int i = 0; i < HISTORY; i++) begin
      extended[i] = restart_i ? '0 : history_q[i];
    end
    for (int i = 0; i < SAMPLES; i++) begin
      extended[HISTORY+i] = rail_i[i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int i = 0; i < HISTORY; i++) begin
        history_q[i] <= extended[SAMPLES+i];
      end
    end
  end

  // window sample i is x[i - TAPS + 1 - delay], so the shift is MAX_DELAY - delay
  always_comb begin
    if (int_delay_i > 5'(MAX_DELAY)) begin
      shift = '0;
    end else begin
      shift = SHIFT_W'(MAX_DELAY) - int_delay_i;
    end
  end

  assign shifted[0] = extended;

  for (genvar level = 0; level < SHIFT_W; level++) begin : g_shift
    for (genvar i = 0; i < EXTENDED; i++) begin : g_sample
      if (i + (1 << level) < EXTENDED) begin : g_move
        assign shifted[level+1][i] = shift[level] ? shifted[level][i+(1<<level)] : shifted[level][i];
      end else begin : g_fill
        assign shifted[level+1][i] = shift[level] ? '0 : shifted[level][i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WINDOW; i++) begin
      window_o[i] <= shifted[SHIFT_W][i];
    end
  end

  `MKB_ASSERT(a_shift_range, shift <= SHIFT_W'(MAX_DELAY), clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(a_window_known, valid_i ? extended : '0, clk_i, rst_ni)
  `MKB_COVER(c_delay_clamped, valid_i && int_delay_i > 5'(MAX_DELAY), clk_i, rst_ni)

endmodule
