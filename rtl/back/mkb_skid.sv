`include "mkb_assert.svh"

module mkb_skid
  import mkb_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [TDATA_W-1:0] push_data_i,
    input  logic               push_last_i,
    input  logic [TUSER_W-1:0] push_user_i,
    input  logic               push_close_i,
    output logic               full_o,
    output logic               reserve_free_o,
    output logic [TDATA_W-1:0] m_axis_tdata_o,
    output logic               m_axis_tvalid_o,
    input  logic               m_axis_tready_i,
    output logic               m_axis_tlast_o,
    output logic [TUSER_W-1:0] m_axis_tuser_o
);

  // one entry beyond the ordinary depth holds a closing beat
  localparam int unsigned ENTRIES = SKID_DEPTH + 1;
  localparam int unsigned POINTER_W = $clog2(ENTRIES);
  localparam int unsigned ORDINARY_W = $clog2(SKID_DEPTH + 1);

  typedef logic [POINTER_W-1:0] pointer_t;
  typedef logic [ORDINARY_W-1:0] ordinary_t;

  typedef struct packed {
    logic [TDATA_W-1:0] data;
    logic [TUSER_W-1:0] user;
  } entry_t;

  entry_t [ENTRIES-1:0] entry_q;
  logic [ENTRIES-1:0] closing_entry_q;
  // tlast flags are reset, so the port is known while the output is idle
  logic [ENTRIES-1:0] last_entry_q;
  pointer_t write_q;
  pointer_t read_q;
  ordinary_t ordinary_q;
  logic closing_q;

  logic pop;
  logic pop_closing;

  function automatic pointer_t next_pointer(input pointer_t pointer);
    return (pointer == pointer_t'(ENTRIES - 1)) ? '0 : pointer + pointer_t'(1);
  endfunction

  // The entry count is not a power of two, so a pointer code past the last
  // entry reads entry 0. Such codes are never reached, and the clamp only
  // keeps the read defined for synthesis.
  function automatic pointer_t entry_index(input pointer_t pointer);
    return (pointer < pointer_t'(ENTRIES)) ? pointer : '0;
  endfunction

  assign m_axis_tvalid_o = (ordinary_q != '0) || closing_q;
  assign pop = m_axis_tvalid_o && m_axis_tready_i;
  assign pop_closing = closing_entry_q[entry_index(read_q)];

  // occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q <= '0;
      ordinary_q <= '0;
      closing_q <= 1'b0;
      closing_entry_q <= '0;
      last_entry_q <= '0;
    end else begin
      if (push_i) begin
        write_q <= next_pointer(write_q);
        closing_entry_q[write_q] <= push_close_i;
        last_entry_q[write_q] <= push_last_i;
      end
      if (pop) begin
        read_q <= next_pointer(read_q);
      end
      ordinary_q <= ordinary_q + ordinary_t'(push_i && !push_close_i)
                               - ordinary_t'(pop && !pop_closing);
      if (push_i && push_close_i) begin
        closing_q <= 1'b1;
      end else if (pop && pop_closing) begin
        closing_q <= 1'b0;
      end
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[write_q] <= '{data: push_data_i, user: push_user_i};
    end
  end

  assign full_o = (ordinary_q == ordinary_t'(SKID_DEPTH));
  assign reserve_free_o = !closing_q;
  assign m_axis_tdata_o = entry_q[entry_index(read_q)].data;
  assign m_axis_tlast_o = last_entry_q[entry_index(read_q)];
  assign m_axis_tuser_o = entry_q[entry_index(read_q)].user;

  // pointer check
  logic [POINTER_W:0] occupied_end;
  pointer_t expected_write;

  assign occupied_end = (POINTER_W + 1)'(read_q) + (POINTER_W + 1)'(ordinary_q) +
                        (POINTER_W + 1)'(closing_q);
  assign expected_write = (occupied_end >= (POINTER_W + 1)'(ENTRIES)) ?
      pointer_t'(occupied_end - (POINTER_W + 1)'(ENTRIES)) : pointer_t'(occupied_end);

  `MKB_ASSERT_NEVER(ordinary_overrun, push_i && !push_close_i && full_o, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(reserve_overrun, push_i && push_close_i && closing_q, clk_i, rst_ni)
  `MKB_ASSERT(ordinary_bounded, ordinary_q <= ordinary_t'(SKID_DEPTH), clk_i, rst_ni)
  `MKB_ASSERT(pointers_agree, write_q == expected_write, clk_i, rst_ni)
  `MKB_ASSERT(read_in_range, read_q < pointer_t'(ENTRIES), clk_i, rst_ni)
  `MKB_ASSERT(write_in_range, write_q < pointer_t'(ENTRIES), clk_i, rst_ni)
  `MKB_ASSERT(valid_held, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o, clk_i, rst_ni)
  `MKB_ASSERT(payload_held, m_axis_tvalid_o && !m_axis_tready_i |=> $stable
                            ({m_axis_tdata_o, m_axis_tlast_o, m_axis_tuser_o}), clk_i, rst_ni)
  `MKB_ASSERT(closing_has_last, !m_axis_tvalid_o || !pop_closing || m_axis_tlast_o, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(valid_known, m_axis_tvalid_o, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(last_known, m_axis_tlast_o, clk_i, rst_ni)

endmodule
