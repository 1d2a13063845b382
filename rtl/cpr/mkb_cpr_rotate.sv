module mkb_cpr_rotate
  import mkb_pkg::*;
(
    input  quadrant_t  quadrant_i,
    input  sym_lanes_t sym_i,
    output sym_lanes_t sym_o
);

  localparam logic signed [SYM_W-1:0] SYM_MAX = {1'b0, {(SYM_W - 1) {1'b1}}};
  localparam logic signed [SYM_W-1:0] SYM_MIN = {1'b1, {(SYM_W - 1) {1'b0}}};

  function automatic logic signed [SYM_W-1:0] negate(logic signed [SYM_W-1:0] value);
    return (value == SYM_MIN) ? SYM_MAX : -value;
  endfunction

  // multiply by j^-Q
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    always_comb begin
      case (quadrant_i)
        2'd0: begin
          sym_o[lane].re = sym_i[lane].re;
          sym_o[lane].im = sym_i[lane].im;
        end
        2'd1: begin
          sym_o[lane].re = sym_i[lane].im;
          sym_o[lane].im = negate(sym_i[lane].re);
        end
        2'd2: begin
          sym_o[lane].re = negate(sym_i[lane].re);
          sym_o[lane].im = negate(sym_i[lane].im);
        end
        default: begin
          sym_o[lane].re = negate(sym_i[lane].im);
          sym_o[lane].im = sym_i[lane].re;
        end
      endcase
    end
  end

endmodule
