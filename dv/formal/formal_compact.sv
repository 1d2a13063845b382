module formal_compact
  import mkb_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    srst_i,
    input logic                    valid_i,
    input logic                    stop_i,
    input logic                    framed_i,
    input logic                    lock_lost_i,
    input logic                    locked_i,
    input modulation_e             modulation_i,
    input logic        [LANES-1:0] sf_start_i,
    input logic        [LANES-1:0] preamble_i,
    input logic        [LANES-1:0] pilot_i
);

  localparam int unsigned UNIT_W = 4 * LLR_W;
  localparam int unsigned UNITS = 2 * LANES;
  localparam int unsigned UNIT_COUNT_W = $clog2(UNITS + 1);
  localparam int unsigned TAG_HIGH_W = TAG_W - LANE_W;
  localparam int unsigned NUMBER_W = 8;

  meta_t meta;
  llr_beat_t llr;
  logic [LANES-1:0] payload;
  logic [NUMBER_W-1:0] number;
  logic [NUMBER_W-1:0] unit_count;
  logic [NUMBER_W-1:0] marked_q;

  // any unit number, held for the whole trace
  always_ff @(posedge clk_i) begin
    marked_q <= marked_q;
  end

  payload_source #(
      .NUMBER_W(NUMBER_W)
  ) u_source (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .srst_i      (srst_i),
      .valid_i     (valid_i),
      .stop_i      (stop_i),
      .framed_i    (framed_i),
      .lock_lost_i (lock_lost_i),
      .modulation_i(modulation_i),
      .sf_start_i  (sf_start_i),
      .preamble_i  (preamble_i),
      .pilot_i     (pilot_i),
      .marked_i    (marked_q),
      .meta_o      (meta),
      .llr_o       (llr),
      .payload_o   (payload),
      .number_o    (number),
      .units_o     (unit_count)
  );

  logic in_valid;
  logic in_stop;
  logic in_framed;
  logic in_lock_lost;
  logic in_sf_start;
  logic in_locked;
  modulation_e in_modulation;
  logic [TAG_HIGH_W-1:0] in_tag_high;
  logic [UNIT_COUNT_W-1:0] in_count;
  logic [UNITS-1:0][UNIT_W-1:0] in_units;
  logic [LANES-1:0][LANE_W-1:0] in_lane_index;

  mkb_gearbox_compact u_compact (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .srst_i      (srst_i),
      .meta_i      (meta),
      .llr_i       (llr),
      .locked_i    (locked_i),
      .valid_o     (in_valid),
      .stop_o      (in_stop),
      .framed_o    (in_framed),
      .lock_lost_o (in_lock_lost),
      .sf_start_o  (in_sf_start),
      .locked_o    (in_locked),
      .modulation_o(in_modulation),
      .tag_high_o  (in_tag_high),
      .count_o     (in_count),
      .units_o     (in_units),
      .lane_index_o(in_lane_index)
  );

  compact_contract #(
      .ASSUME  (1'b0),
      .NUMBER_W(NUMBER_W)
  ) u_contract (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .srst_i         (srst_i),
      .valid_i        (valid_i),
      .stop_i         (stop_i),
      .framed_i       (framed_i),
      .lock_lost_i    (lock_lost_i),
      .sf_start_i     (sf_start_i != '0),
      .locked_i       (locked_i),
      .modulation_i   (meta.modulation),
      .tag_i          (meta.tag),
      .number_i       (number),
      .units_i        (unit_count),
      .marked_i       (marked_q),
      .in_valid_i     (in_valid),
      .in_stop_i      (in_stop),
      .in_framed_i    (in_framed),
      .in_lock_lost_i (in_lock_lost),
      .in_sf_start_i  (in_sf_start),
      .in_locked_i    (in_locked),
      .in_modulation_i(in_modulation),
      .in_tag_high_i  (in_tag_high),
      .in_count_i     (in_count),
      .in_units_i     (in_units),
      .in_lane_index_i(in_lane_index)
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (rst_ni) begin
      tag_aligned : assert (u_source.tag_q[LANE_W-1:0] == '0);
    end
  end

endmodule
