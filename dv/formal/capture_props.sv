module capture_props
  import mkb_pkg::*;
  import mkb_regs_pkg::*;
#(
    localparam int unsigned SYMBOLS = 4096,
    localparam int unsigned WORDS = SYMBOLS / LANES,
    localparam int unsigned WORD_ADDR_W = $clog2(WORDS),
    localparam int unsigned SLOT_W = 32,
    localparam int unsigned WIDTH = SLOT_W * LANES
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      psel_i,
    input logic                      penable_i,
    input logic                      pwrite_i,
    input logic [    APB_ADDR_W-1:0] paddr_i,
    input logic [    APB_DATA_W-1:0] pwdata_i,
    input logic [               3:0] pstrb_i,
    input logic [    APB_DATA_W-1:0] prdata_i,
    input logic                      pready_i,
    input logic                      pslverr_i,
    input logic                      filling_i,
    input logic                      ram_read_i,
    input logic                      ram_write_i,
    input logic [   WORD_ADDR_W-1:0] ram_write_addr_i,
    input logic [         WIDTH-1:0] ram_write_data_i,
    input logic [CAPTURE_ADDR_W-1:0] watched_i
);

  localparam int unsigned LANE_SELECT_W = CAPTURE_ADDR_W - WORD_ADDR_W;

  typedef logic [CAPTURE_ADDR_W-1:0] symbol_addr_t;

  // CAPTURE_ADDR as the register map gives it
  logic setup;
  logic complete;
  logic data_setup;
  logic data_complete;
  symbol_addr_t address_q;

  assign setup = psel_i && !penable_i;
  assign complete = psel_i && penable_i && pready_i;
  assign data_setup = setup && !pwrite_i && paddr_i == ADDR_CAPTURE_DATA;
  assign data_complete = complete && !pwrite_i && paddr_i == ADDR_CAPTURE_DATA;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_q <= '0;
    end else if (complete && pwrite_i && !pslverr_i && paddr_i == ADDR_CAPTURE_ADDR) begin
      if (pstrb_i[0]) address_q[7:0] <= pwdata_i[7:0];
      if (pstrb_i[1]) address_q[CAPTURE_ADDR_W-1:8] <= pwdata_i[CAPTURE_ADDR_W-1:8];
    end else if (data_complete && !pslverr_i) begin
      address_q <= address_q + symbol_addr_t'(1);
    end
  end

  // last word written to the RAM at the watched symbol's address
  logic [WORD_ADDR_W-1:0] watched_word;
  logic [LANE_SELECT_W-1:0] watched_lane;
  logic [WIDTH-1:0] stored_q;
  logic stored_known_q;

  assign watched_word = watched_i[CAPTURE_ADDR_W-1:LANE_SELECT_W];
  assign watched_lane = watched_i[LANE_SELECT_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_known_q <= 1'b0;
    end else if (ram_write_i && ram_write_addr_i == watched_word) begin
      stored_known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_write_i && ram_write_addr_i == watched_word) stored_q <= ram_write_data_i;
  end

  // the fill and the stored word as the setup phase of a data read finds them
  logic filling_at_setup_q;
  logic watched_at_setup_q;
  logic [SLOT_W-1:0] expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_at_setup_q <= 1'b0;
      watched_at_setup_q <= 1'b0;
    end else if (setup) begin
      filling_at_setup_q <= data_setup && filling_i;
      watched_at_setup_q <= data_setup && stored_known_q && address_q == watched_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup) expected_q <= stored_q[SLOT_W*watched_lane+:SLOT_W];
  end

  // properties
  logic check_refused;
  logic check_stored_word;
  logic check_read_alone;

  assign check_refused = !(data_complete && filling_at_setup_q) || (pslverr_i && prdata_i == '0);
  assign check_stored_word = !(data_complete && !pslverr_i && watched_at_setup_q) ||
                             (prdata_i == expected_q);
  assign check_read_alone = !(ram_read_i && (ram_write_i || filling_i));

`ifdef FORMAL

  always @(posedge clk_i) begin
    if (rst_ni) begin
      refused_while_filling : assert (check_refused);
      stored_word_returned : assert (check_stored_word);
      read_alone : assert (check_read_alone);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover_refused : cover (data_complete && filling_at_setup_q && ram_write_i);
      cover_watched_read : cover (data_complete && !pslverr_i && watched_at_setup_q && filling_i);
      cover_read_after_fill :
      cover (data_complete && !pslverr_i && watched_at_setup_q && !filling_i);
    end
  end

`else

  refused_while_filling :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_refused);
  stored_word_returned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_stored_word);
  read_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_read_alone);

`endif

endmodule
