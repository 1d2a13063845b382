`include "mkb_assert.svh"

module mkb_eq_delay_line
  import mkb_pkg::*;
  import mkb_eq_adapt_pkg::*;
#(
    parameter int unsigned DEPTH = 64
) (
    input  logic         clk_i,
    // the assertions sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic         srst_i,
    input  logic         write_valid_i,
    input  tag_t         write_tag_i,
    input  sample_beat_t write_sample_i,
    input  logic         read_valid_i,
    input  logic         read_restart_i,
    input  tag_t         read_tag_i,
    output window_beat_t window_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned BANK_DEPTH = (DEPTH < 64) ? DEPTH : 64;
  localparam int unsigned BANKS = DEPTH / BANK_DEPTH;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned BANK_SELECT_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int FIRST_READ = int'(2 * GRAD_FIRST_LANE + CENTRE_OFFSET) - int'(NTAPS - 1);
  localparam int unsigned KEPT_FIRST = (FIRST_READ > 0) ? FIRST_READ : 0;
  localparam int unsigned KEPT = SAMPLES - KEPT_FIRST;
  localparam int unsigned KEPT_HISTORY = (FIRST_READ < 0) ? -FIRST_READ : 0;
  localparam int unsigned WORD_W = POLS * KEPT * $bits(sample_t);
  localparam int unsigned EXTENDED = KEPT_HISTORY + KEPT;
  localparam tag_t REACH = (DEPTH - 1) * LANES;

  typedef sample_t [KEPT-1:0] kept_row_t;
  typedef kept_row_t [POLS-1:0] kept_beat_t;
  typedef sample_t [EXTENDED-1:0] extended_t;

  logic write_valid_q;
  kept_beat_t write_sample_q;
  tag_t write_tag_q;
  tag_t committed_tag_q;
  logic committed_q;
  kept_beat_t read_sample;
  logic read_valid_q;
  logic read_restart_q;
  kept_beat_t current_q;
  extended_t [POLS-1:0] window;

  // write one beat per valid input beat, addressed by its tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q   <= 1'b0;
      write_tag_q     <= '0;
      committed_tag_q <= '0;
      committed_q     <= 1'b0;
    end else if (srst_i) begin
      write_valid_q   <= 1'b0;
      write_tag_q     <= '0;
      committed_tag_q <= '0;
      committed_q     <= 1'b0;
    end else begin
      write_valid_q <= write_valid_i;
      if (write_valid_i) begin
        write_tag_q <= write_tag_i;
      end
      if (write_valid_q) begin
        committed_tag_q <= write_tag_q;
        committed_q     <= 1'b1;
      end
    end
  end

  // only the samples that a gradient window reads
  always_ff @(posedge clk_i) begin
    if (write_valid_i) begin
      for (int pol = 0; pol < POLS; pol++) begin
        write_sample_q[pol] <= write_sample_i[pol][KEPT_FIRST+:KEPT];
      end
    end
  end

  // banks of at most 64 words, the depth of the 1R1W macro
  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr;
  logic [BANK_SELECT_W-1:0] read_bank_q;
  kept_beat_t [BANKS-1:0] bank_sample;

  assign write_addr = write_tag_q[LANE_W+:ADDR_W];
  assign read_addr  = read_tag_i[LANE_W+:ADDR_W];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic write_hit;
    logic read_hit;

    assign write_hit = (BANKS == 1) || (write_addr >> BANK_ADDR_W) == bank;
    assign read_hit  = (BANKS == 1) || (read_addr >> BANK_ADDR_W) == bank;

    mkb_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (write_valid_q && write_hit),
        .waddr_i(write_addr[BANK_ADDR_W-1:0]),
        .wdata_i(write_sample_q),
        .re_i   (read_valid_i && read_hit),
        .raddr_i(read_addr[BANK_ADDR_W-1:0]),
        .rdata_o(bank_sample[bank])
    );
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_i) begin
      read_bank_q <= BANK_SELECT_W'(read_addr >> BANK_ADDR_W);
    end
  end

  assign read_sample = bank_sample[read_bank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= 1'b0;
      read_restart_q <= 1'b0;
    end else if (srst_i) begin
      read_valid_q   <= 1'b0;
      read_restart_q <= 1'b0;
    end else begin
      read_valid_q   <= read_valid_i;
      read_restart_q <= read_restart_i;
    end
  end

  // Entry 0 of the window is the first sample read, FIRST_READ of the beat.
  // History from earlier beats is kept only where that lies before the beat,
  // as it does when every lane enters the gradient.
  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      current_q <= read_sample;
    end
  end

  for (genvar pol = 0; pol < POLS; pol++) begin : g_window
    assign window[pol][EXTENDED-1:KEPT_HISTORY] = current_q[pol];
  end

  if (KEPT_HISTORY > 0) begin : g_history
    sample_t [POLS-1:0][KEPT_HISTORY-1:0] history_q;

    always_ff @(posedge clk_i) begin
      if (read_valid_q) begin
        for (int pol = 0; pol < POLS; pol++) begin
          for (int index = 0; index < KEPT_HISTORY; index++) begin
            history_q[pol][index] <= read_restart_q ? '0 : window[pol][index+KEPT];
          end
        end
      end
    end

    for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
      assign window[pol][KEPT_HISTORY-1:0] = history_q[pol];
    end
  end else begin : g_no_history
    logic unused_restart;
    assign unused_restart = read_restart_q;
  end

  for (genvar lane = 0; lane < GRAD_LANES; lane++) begin : g_lane
    for (genvar pol = 0; pol < POLS; pol++) begin : g_pol
      for (genvar tap = 0; tap < NTAPS; tap++) begin : g_tap
        assign window_o[lane][pol][tap] = window[pol][2*lane+NTAPS-1-tap];
      end
    end
  end

  `MKB_ASSERT_INIT(depth_is_power_of_two, DEPTH == (1 << ADDR_W))
  `MKB_ASSERT_INIT(history_within_filter, KEPT_HISTORY <= HISTORY)
  `MKB_ASSERT(write_tag_aligned, write_valid_i |-> write_tag_i[LANE_W-1:0] == '0, clk_i, rst_ni)
  `MKB_ASSERT(read_was_written, read_valid_i |-> committed_q, clk_i, rst_ni)
  `MKB_ASSERT(read_in_reach, read_valid_i |-> (committed_tag_q - read_tag_i) <= REACH, clk_i,
              rst_ni)
  `MKB_ASSERT_KNOWN(read_valid_known, read_valid_i, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(write_valid_known, write_valid_i, clk_i, rst_ni)

endmodule
