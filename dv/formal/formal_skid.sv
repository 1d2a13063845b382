module formal_skid
  import mkb_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               push_i,
    input logic [TDATA_W-1:0] push_data_i,
    input logic               push_last_i,
    input logic [TUSER_W-1:0] push_user_i,
    input logic               push_close_i,
    input logic               tready_i,
    input logic               track_i
);

  logic full;
  logic reserve_free;
  logic [TDATA_W-1:0] tdata;
  logic tvalid;
  logic tlast;
  logic [TUSER_W-1:0] tuser;

  mkb_skid u_skid (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (push_i),
      .push_data_i    (push_data_i),
      .push_last_i    (push_last_i),
      .push_user_i    (push_user_i),
      .push_close_i   (push_close_i),
      .full_o         (full),
      .reserve_free_o (reserve_free),
      .m_axis_tdata_o (tdata),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready_i),
      .m_axis_tlast_o (tlast),
      .m_axis_tuser_o (tuser)
  );

  skid_props u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (push_i),
      .push_data_i   (push_data_i),
      .push_last_i   (push_last_i),
      .push_user_i   (push_user_i),
      .push_close_i  (push_close_i),
      .full_i        (full),
      .reserve_free_i(reserve_free),
      .tdata_i       (tdata),
      .tvalid_i      (tvalid),
      .tready_i      (tready_i),
      .tlast_i       (tlast),
      .tuser_i       (tuser),
      .track_i       (track_i)
  );

  // reset first, then the pushes the gearbox proof guarantees
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (!(push_i && !push_close_i && full));
    assume (!(push_i && push_close_i && !reserve_free));
    assume (push_user_i[TUSER_ABORT] == push_close_i);
  end

  // internal invariants that make the properties inductive
  localparam int unsigned ENTRIES = SKID_DEPTH + 1;
  localparam int unsigned POINTER_W = $clog2(ENTRIES);
  localparam int unsigned OCCUPANCY_W = $clog2(ENTRIES + 1);
  localparam int unsigned ORDINARY_W = $clog2(SKID_DEPTH + 1);

  logic [  ENTRIES-1:0] occupied;
  logic [  ENTRIES-1:0] closing_entries;
  logic [  ENTRIES-1:0] abort_entries;
  logic [  POINTER_W:0] tracked_sum;
  logic [POINTER_W-1:0] tracked_entry;
  logic [  POINTER_W:0] stored;
  logic [TDATA_W+TUSER_W:0] stored_beats[ENTRIES];

  always_comb begin
    stored = (POINTER_W + 1)'(u_skid.ordinary_q) + (POINTER_W + 1)'(u_skid.closing_q);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic [POINTER_W:0] distance;
      if (entry >= int'(u_skid.read_q)) begin
        distance = (POINTER_W + 1)'(entry - int'(u_skid.read_q));
      end else begin
        distance = (POINTER_W + 1)'(entry + ENTRIES - int'(u_skid.read_q));
      end
      occupied[entry] = distance < stored;
      closing_entries[entry] = occupied[entry] && u_skid.closing_entry_q[entry];
      abort_entries[entry] = u_skid.entry_q[entry].user[TUSER_ABORT];
      stored_beats[entry] = {
        u_skid.entry_q[entry].data, u_skid.last_entry_q[entry], u_skid.entry_q[entry].user
      };
    end
    tracked_sum = (POINTER_W + 1)'(u_skid.read_q) + (POINTER_W + 1)'(u_props.ahead_q);
    tracked_entry = (tracked_sum >= (POINTER_W + 1)'(ENTRIES)) ?
        POINTER_W'(tracked_sum - (POINTER_W + 1)'(ENTRIES)) : POINTER_W'(tracked_sum);
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      count_agrees :
      assert ((u_props.outstanding_q == OCCUPANCY_W'(stored)) &&
                            (u_props.ordinary_q == OCCUPANCY_W'(u_skid.ordinary_q)) &&
                            (u_props.closing_q == u_skid.closing_q));
      pointers_in_range :
      assert ((u_skid.read_q < POINTER_W'(ENTRIES)) && (u_skid.write_q < POINTER_W'(ENTRIES)));
      pointers_agree : assert (u_skid.write_q == u_skid.expected_write);
      ordinary_bounded : assert (u_skid.ordinary_q <= ORDINARY_W'(SKID_DEPTH));
      closing_marked : assert (u_skid.closing_q == (closing_entries != '0));
      closing_single : assert ((closing_entries & (closing_entries - 1'b1)) == '0);
      abort_matches : assert ((abort_entries & occupied) == closing_entries);
      if (u_props.previous_waiting_q) begin
        head_unchanged : assert (u_props.previous_q == stored_beats[u_skid.read_q]);
      end
      if (u_props.tracking_q) begin
        tracked_stored :
        assert ((u_props.ahead_q < OCCUPANCY_W'(stored)) &&
                                (stored_beats[tracked_entry] == u_props.tracked_q));
        tracked_bound :
        assert ((OCCUPANCY_W + 1)'(u_props.ready_cycles_q) +
                               (OCCUPANCY_W + 1)'(u_props.ahead_q) <=
                               (OCCUPANCY_W + 1)'(SKID_DEPTH));
      end
    end
  end

endmodule
