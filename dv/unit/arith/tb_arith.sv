module tb_arith
  import mkb_pkg::*;
#(
    localparam int unsigned CORDIC_CONFIGS = 6,
    localparam int unsigned ROM_CONFIGS = 9,
    localparam int unsigned MAX_IN_W = 28,
    localparam int unsigned MAX_PHASE_W = 12,
    localparam int unsigned WORD_W = 32
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         valid_i,
    input  logic signed [      MAX_IN_W-1:0]             x_i,
    input  logic signed [      MAX_IN_W-1:0]             y_i,
    input  logic        [   MAX_PHASE_W-1:0]             phase_i,
    output logic        [CORDIC_CONFIGS-1:0]             cordic_valid_o,
    output logic        [CORDIC_CONFIGS-1:0][WORD_W-1:0] cordic_angle_o,
    output logic        [   ROM_CONFIGS-1:0][WORD_W-1:0] phasor_o
);

  // cordic widths under test, (IN_W, ANGLE_W), those of the units among them
  localparam int unsigned CORDIC_IN_W[CORDIC_CONFIGS] = '{8, 12, 18, 24, 28, 28};
  localparam int unsigned CORDIC_ANGLE_W[CORDIC_CONFIGS] = '{8, 10, 16, 16, 18, 24};

  for (genvar config_index = 0; config_index < CORDIC_CONFIGS; config_index++) begin : g_cordic
    localparam int unsigned IN_W = CORDIC_IN_W[config_index];
    localparam int unsigned ANGLE_W = CORDIC_ANGLE_W[config_index];

    logic [ANGLE_W-1:0] angle;

    mkb_cordic #(
        .IN_W   (IN_W),
        .ANGLE_W(ANGLE_W)
    ) u_cordic (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_i),
        .x_i    (x_i[IN_W-1:0]),
        .y_i    (y_i[IN_W-1:0]),
        .valid_o(cordic_valid_o[config_index]),
        .angle_o(angle)
    );

    assign cordic_angle_o[config_index] = WORD_W'(angle);
  end

  // phasor tables for PHASE_W = 4 .. 12, fed from the top bits of the phase
  for (genvar config_index = 0; config_index < ROM_CONFIGS; config_index++) begin : g_rom
    localparam int unsigned PHASE_W = config_index + 4;

    phasor_t phasor;

    mkb_phasor_rom #(
        .PHASE_W(PHASE_W)
    ) u_rom (
        .clk_i   (clk_i),
        .phase_i (phase_i[MAX_PHASE_W-1-:PHASE_W]),
        .phasor_o(phasor)
    );

    assign phasor_o[config_index] = WORD_W'(phasor);
  end

endmodule
