module formal_output_stage
  import mkb_pkg::*;
#(
    parameter int unsigned PAYLOAD_SYMBOLS = PAYLOAD_LEN,
    localparam int unsigned NUMBER_W = $clog2(2 * PAYLOAD_SYMBOLS) + 2
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             srst_i,
    input logic                                             valid_i,
    input logic                                             stop_i,
    input logic                                             framed_i,
    input logic                                             lock_lost_i,
    input logic                                             locked_i,
    input modulation_e                                      modulation_i,
    input logic        [            LANES-1:0]              sf_start_i,
    input logic        [            LANES-1:0]              preamble_i,
    input logic        [            LANES-1:0]              pilot_i,
    input logic                                             skid_full_i,
    input logic                                             skid_reserve_free_i,
    input logic                                             compact_valid_i,
    input logic                                             compact_stop_i,
    input logic                                             compact_framed_i,
    input logic                                             compact_lock_lost_i,
    input logic                                             compact_sf_start_i,
    input logic                                             compact_locked_i,
    input modulation_e                                      compact_modulation_i,
    input logic        [     TAG_W-LANE_W-1:0]              compact_tag_high_i,
    input logic        [$clog2(2*LANES+1)-1:0]              compact_count_i,
    input logic        [          2*LANES-1:0][4*LLR_W-1:0] compact_units_i,
    input logic        [            LANES-1:0][ LANE_W-1:0] compact_lane_index_i
);


  meta_t meta;
  llr_beat_t llr;
  logic [LANES-1:0] payload;
  logic [NUMBER_W-1:0] marked_q;
  logic [NUMBER_W-1:0] number;
  logic [NUMBER_W-1:0] unit_count;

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

  logic push;
  logic [TDATA_W-1:0] push_data;
  logic push_last;
  logic [TUSER_W-1:0] push_user;
  logic push_close;
  output_status_t status;

  mkb_gearbox #(
      .PAYLOAD_SYMBOLS(PAYLOAD_SYMBOLS)
  ) u_gearbox (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .srst_i             (srst_i),
      .meta_i             (meta),
      .llr_i              (llr),
      .locked_i           (locked_i),
      .skid_full_i        (skid_full_i),
      .skid_reserve_free_i(skid_reserve_free_i),
      .push_o             (push),
      .push_data_o        (push_data),
      .push_last_o        (push_last),
      .push_user_o        (push_user),
      .push_close_o       (push_close),
      .status_o           (status)
  );

  compact_contract #(
      .ASSUME  (1'b1),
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
      .in_valid_i     (compact_valid_i),
      .in_stop_i      (compact_stop_i),
      .in_framed_i    (compact_framed_i),
      .in_lock_lost_i (compact_lock_lost_i),
      .in_sf_start_i  (compact_sf_start_i),
      .in_locked_i    (compact_locked_i),
      .in_modulation_i(compact_modulation_i),
      .in_tag_high_i  (compact_tag_high_i),
      .in_count_i     (compact_count_i),
      .in_units_i     (compact_units_i),
      .in_lane_index_i(compact_lane_index_i)
  );

  gearbox_props #(
      .PAYLOAD_SYMBOLS(PAYLOAD_SYMBOLS),
      .NUMBER_W       (NUMBER_W)
  ) u_props (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .srst_i             (srst_i),
      .valid_i            (valid_i),
      .stop_i             (stop_i),
      .framed_i           (framed_i),
      .sf_start_i         (sf_start_i != '0),
      .locked_i           (locked_i),
      .modulation_i       (meta.modulation),
      .push_i             (push),
      .push_data_i        (push_data),
      .push_last_i        (push_last),
      .push_user_i        (push_user),
      .push_close_i       (push_close),
      .skid_full_i        (skid_full_i),
      .skid_reserve_free_i(skid_reserve_free_i),
      .marked_i           (marked_q)
  );

  // The skid buffer proof shows that full rises only after an ordinary push
  // and the reserved entry is taken only by a closing push; any other
  // sequence of the two flags is allowed here.
  logic started_q = 1'b0;
  logic previous_full_q;
  logic previous_free_q;
  logic previous_data_push_q;
  logic previous_close_push_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The modulation may change only on the valid beat after one that holds a
  // superframe start or is not framed (gearbox chapter, Input contract).
  modulation_e source_modulation_q;
  logic source_boundary_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      source_modulation_q <= MOD_QPSK;
      source_boundary_q   <= 1'b1;
    end else if (valid_i) begin
      source_modulation_q <= modulation_i;
      source_boundary_q   <= (sf_start_i != '0) || !framed_i;
    end
  end

  // the same for the beats at the output stage
  modulation_e output_modulation_q;
  logic output_boundary_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      output_modulation_q <= MOD_QPSK;
      output_boundary_q   <= 1'b1;
    end else if (u_contract.beat_q[1].valid) begin
      output_modulation_q <= u_contract.beat_q[1].modulation;
      output_boundary_q   <= u_contract.beat_q[1].sf_start || !u_contract.beat_q[1].framed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_full_q <= 1'b0;
      previous_free_q <= 1'b1;
      previous_data_push_q <= 1'b0;
      previous_close_push_q <= 1'b0;
    end else begin
      previous_full_q <= skid_full_i;
      previous_free_q <= skid_reserve_free_i;
      previous_data_push_q <= push && !push_close;
      previous_close_push_q <= push && push_close;
    end
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (rst_ni && valid_i && !source_boundary_q) assume (modulation_i == source_modulation_q);
    assume ((sf_start_i & (sf_start_i - LANES'(1))) == '0);
    assume ((sf_start_i == '0) || ((payload & ~(sf_start_i - LANES'(1))) == '0));
    assume (!(stop_i && valid_i));
    assume (marked_q < NUMBER_W'(2 * PAYLOAD_SYMBOLS));
    assume (u_source.tag_q < 32'hffff_0000);
    if (rst_ni) begin
      assume (!skid_full_i || previous_full_q || previous_data_push_q);
      assume (skid_reserve_free_i || !previous_free_q || previous_close_push_q);
      assume (!previous_close_push_q || !skid_reserve_free_i);
    end
  end

  // invariants that make the properties inductive
  localparam int unsigned UNITS = 2 * LANES;
  localparam int unsigned UNIT_W = 4 * LLR_W;
  localparam int unsigned TAG_FIELD_W = UNIT_W / 2;

  logic open;
  logic active;
  logic [NUMBER_W-1:0] beats_total;
  logic [NUMBER_W-1:0] next_number;
  logic packing_marks;
  logic c_valid;
  logic b_valid;
  tag_t c_tag;
  tag_t b_tag;

  assign open = (u_gearbox.state_q == 2'd1);
  assign active = open || (u_gearbox.state_q == 2'd2);
  assign beats_total = (output_modulation_q == MOD_QAM16) ? NUMBER_W'(PAYLOAD_SYMBOLS / LANES) :
                                                     NUMBER_W'(PAYLOAD_SYMBOLS / (2 * LANES));
  assign next_number = (NUMBER_W'(u_gearbox.beat_count_q) << $clog2(
      UNITS
  )) + NUMBER_W'(u_gearbox.fill_q);
  assign c_valid = u_contract.beat_q[1].valid;
  assign b_valid = u_contract.beat_q[0].valid;
  assign c_tag = u_contract.beat_q[1].tag;
  assign b_tag = u_contract.beat_q[0].tag;

  // tags compared without wrapping
  function automatic logic [TAG_W:0] wide_tag(input tag_t tag);
    return {1'b0, tag};
  endfunction

  function automatic logic units_fit(input modulation_e modulation,
                                     input logic [NUMBER_W-1:0] count);
    if (modulation == MOD_QAM16) return (count <= NUMBER_W'(UNITS)) && !count[0];
    return count <= NUMBER_W'(LANES);
  endfunction

  always_comb begin
    packing_marks = 1'b1;
    for (int unit = 0; unit < UNITS; unit++) begin
      if (unit < int'(u_gearbox.fill_q)) begin
        if (u_gearbox.packing_q[unit][0] != (((NUMBER_W'(u_gearbox.beat_count_q) << $clog2(
                UNITS
            )) + NUMBER_W'(unit)) == marked_q)) begin
          packing_marks = 1'b0;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // stimulus bookkeeping
      tag_aligned :
      assert ((u_source.tag_q[LANE_W-1:0] == '0) && (c_tag[LANE_W-1:0] == '0) &&
                           (b_tag[LANE_W-1:0] == '0));
      source_after_b : assert (!b_valid || (wide_tag(b_tag) + LANES == wide_tag(u_source.tag_q)));
      source_after_c : assert (!c_valid || (wide_tag(c_tag) + LANES <= wide_tag(u_source.tag_q)));
      b_after_c : assert (!(b_valid && c_valid) || (wide_tag(c_tag) + LANES == wide_tag(b_tag)));
      number_after_c :
      assert (u_contract.beat_q[0].number ==
          ((u_contract.beat_q[1].valid && u_contract.beat_q[1].sf_start) ? '0 :
           u_contract.beat_q[1].number + u_contract.beat_q[1].unit_count));
      number_after_b :
      assert (u_source.number_q ==
          ((u_contract.beat_q[0].valid && u_contract.beat_q[0].sf_start) ? '0 :
           u_contract.beat_q[0].number + u_contract.beat_q[0].unit_count));
      units_when_framed :
      assert (((u_contract.beat_q[1].valid && u_contract.beat_q[1].framed) ||
                                  (u_contract.beat_q[1].unit_count == '0)) &&
                                 ((u_contract.beat_q[0].valid && u_contract.beat_q[0].framed) ||
                                  (u_contract.beat_q[0].unit_count == '0)));
      pipes_agree :
      assert ((u_props.start_pipe_q == {c_valid && u_contract.beat_q[1].sf_start,
                                                     b_valid && u_contract.beat_q[0].sf_start}) &&
                           (u_props.locked_start_pipe_q ==
                            {c_valid && u_contract.beat_q[1].sf_start && u_contract.beat_q[1].framed &&
                             u_contract.beat_q[1].locked,
                             b_valid && u_contract.beat_q[0].sf_start && u_contract.beat_q[0].framed &&
                             u_contract.beat_q[0].locked}) &&
                           (u_props.end_pipe_q ==
                            {u_contract.beat_q[1].stop || (c_valid && !u_contract.beat_q[1].framed),
                             u_contract.beat_q[0].stop || (b_valid && !u_contract.beat_q[0].framed)}));
      stop_idle :
      assert (!(u_contract.beat_q[1].stop && c_valid) && !(u_contract.beat_q[0].stop && b_valid));
      units_bounded :
      assert (units_fit(
          u_contract.beat_q[0].modulation, u_contract.beat_q[0].unit_count
      ) && units_fit(
          u_contract.beat_q[1].modulation, u_contract.beat_q[1].unit_count
      ));
      source_after_b_modulation :
      assert (!b_valid || ((source_modulation_q == u_contract.beat_q[0].modulation) &&
          (source_boundary_q == (u_contract.beat_q[0].sf_start || !u_contract.beat_q[0].framed))));
      source_after_c_modulation :
      assert (b_valid || !c_valid || ((source_modulation_q == u_contract.beat_q[1].modulation) &&
          (source_boundary_q == (u_contract.beat_q[1].sf_start || !u_contract.beat_q[1].framed))));
      b_after_c_modulation :
      assert (!(b_valid && c_valid) || u_contract.beat_q[1].sf_start || !u_contract.beat_q[1].framed ||
              (u_contract.beat_q[0].modulation == u_contract.beat_q[1].modulation));

      // output stage
      state_legal : assert (u_gearbox.state_q != 2'd3);
      idle_empty : assert (active || ((u_gearbox.fill_q == '0) && (u_gearbox.beat_count_q == '0)));
      count_below_total : assert (!active || (NUMBER_W'(u_gearbox.beat_count_q) < beats_total));
      open_matches : assert (u_props.superframe_open_q == open);
      stream_matches :
      assert ((u_props.stream_open_q == (open && (u_gearbox.beat_count_q != '0))) &&
                              (u_props.beat_index_q ==
                               (open ? NUMBER_W'(u_gearbox.beat_count_q) : '0)));
      numbers_follow : assert (!active || (u_contract.beat_q[1].number == next_number));
      packing_marked : assert (!active || packing_marks);
      first_tag_marked :
      assert (!(open && (u_gearbox.fill_q != '0) && u_gearbox.packing_q[0][0]) ||
                                (u_gearbox.packing_q[0][UNIT_W-1-:TAG_FIELD_W] ==
                                 u_gearbox.first_tag_q[TAG_FIELD_W-1:0]));
      reserve_held : assert (!open || (previous_free_q && !previous_close_push_q));

      // modulation of the active superframe
      if (active) begin
        opened_empty :
        assert (!output_boundary_q || ((u_gearbox.fill_q == '0) && (u_gearbox.beat_count_q == '0)));
        output_source_agree :
        assert (b_valid || c_valid || ((source_modulation_q == output_modulation_q) &&
                                       (source_boundary_q == output_boundary_q)));
        if (!output_boundary_q) begin
          c_in_superframe :
          assert (!c_valid || (u_contract.beat_q[1].modulation == output_modulation_q));
          b_in_superframe :
          assert (c_valid || !b_valid || (u_contract.beat_q[0].modulation == output_modulation_q));
        end
      end

      // tag order
      if (open && u_props.stream_open_q) begin
        last_before_source : assert (u_props.last_tag_q < u_source.tag_q);
        last_before_c : assert (!c_valid || (u_props.last_tag_q < c_tag));
        last_before_first :
        assert ((u_gearbox.fill_q == '0) || (u_props.last_tag_q < u_gearbox.first_tag_q));
      end
      if (open && (u_gearbox.fill_q != '0)) begin
        first_before_c : assert (!c_valid || (u_gearbox.first_tag_q < c_tag));
        first_before_source : assert (u_gearbox.first_tag_q < u_source.tag_q);
      end
    end
  end

endmodule
