module payload_source
  import mkb_pkg::*;
#(
    parameter int unsigned NUMBER_W = 8,
    localparam int unsigned UNIT_W = 4 * LLR_W,
    localparam int unsigned TAG_FIELD_W = UNIT_W / 2
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       srst_i,
    input  logic                       valid_i,
    input  logic                       stop_i,
    input  logic                       framed_i,
    input  logic                       lock_lost_i,
    input  modulation_e                modulation_i,
    input  logic        [   LANES-1:0] sf_start_i,
    input  logic        [   LANES-1:0] preamble_i,
    input  logic        [   LANES-1:0] pilot_i,
    input  logic        [NUMBER_W-1:0] marked_i,
    output meta_t                      meta_o,
    output llr_beat_t                  llr_o,
    output logic        [   LANES-1:0] payload_o,
    output logic        [NUMBER_W-1:0] number_o,
    output logic        [NUMBER_W-1:0] units_o
);

  localparam int unsigned QPSK_LLRS = 2;

  typedef logic [NUMBER_W-1:0] number_t;
  typedef logic [TAG_FIELD_W-1:0] tag_field_t;

  // tags as the ingress counts them, restarted by either reset
  tag_t tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (srst_i) begin
      tag_q <= '0;
    end else if (valid_i) begin
      tag_q <= tag_q + tag_t'(LANES);
    end
  end

  // unit numbers within the superframe, restarted behind every start
  logic [LANES-1:0] payload;
  number_t [LANES-1:0] rank;
  number_t beat_units;
  number_t number_q;

  assign payload = (valid_i && framed_i) ? ~(preamble_i | pilot_i) : '0;

  always_comb begin
    rank[0] = '0;
    for (int lane = 1; lane < LANES; lane++) begin
      rank[lane] = rank[lane-1] + number_t'(payload[lane-1]);
    end
    beat_units = rank[LANES-1] + number_t'(payload[LANES-1]);
    if (modulation_i == MOD_QAM16) beat_units = beat_units << 1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      number_q <= '0;
    end else if (srst_i || (valid_i && (sf_start_i != '0))) begin
      number_q <= '0;
    end else begin
      number_q <= number_q + beat_units;
    end
  end

  // Only the unit numbered marked_i carries data: a one in its first bit and
  // its symbol tag in the upper half. The design never inspects LLR values,
  // so following one unit whose number is left free covers every unit.
  function automatic logic [UNIT_W-1:0] unit_data(input number_t number, input tag_t tag);
    return (number == marked_i) ? {tag_field_t'(tag), (UNIT_W - TAG_FIELD_W)'(1)} : '0;
  endfunction

  always_comb begin
    meta_o = META_IDLE;
    meta_o.modulation = modulation_i;
    meta_o.valid = valid_i;
    meta_o.stop = stop_i;
    meta_o.tag = tag_q;
    meta_o.framed = framed_i;
    meta_o.lock_lost = lock_lost_i;
    meta_o.sf_start = sf_start_i;
    meta_o.preamble = preamble_i;
    meta_o.pilot = pilot_i;
    llr_o = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      tag_t tag;
      tag = tag_q + tag_t'(lane);
      if (payload[lane]) begin
        if (modulation_i == MOD_QAM16) begin
          llr_o[0][lane] = unit_data(number_q + (rank[lane] << 1), tag);
          llr_o[1][lane] = unit_data(number_q + (rank[lane] << 1) + number_t'(1), tag);
        end else begin
          logic [UNIT_W-1:0] unit;
          unit = unit_data(number_q + rank[lane], tag);
          llr_o[0][lane][QPSK_LLRS-1:0] = unit[2*LLR_W-1:0];
          llr_o[1][lane][QPSK_LLRS-1:0] = unit[UNIT_W-1:2*LLR_W];
        end
      end
    end
  end

  assign payload_o = payload;
  assign number_o  = number_q;
  assign units_o   = beat_units;

endmodule
