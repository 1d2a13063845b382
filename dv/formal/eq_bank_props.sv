module eq_bank_props
  import mkb_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       srst_i,
    input logic       valid_i,
    input logic       restart_i,
    input logic       coef_load_i,
    input coef_bank_t coef_i,
    input coef_bank_t bank_i,
    input logic       bank_swap_i,
    input logic       block_i,
    input logic       out_valid_i
);

  localparam int unsigned BLOCK_BEATS = BLOCK_LEN / LANES;
  localparam int unsigned POSITION_W = $clog2(BLOCK_BEATS + 1);
  localparam int unsigned LATENCY = $clog2(POLS * NTAPS + 1) + 4;
  localparam int unsigned CENTRE_TAP = (NTAPS - 1) / 2;

  typedef logic [POSITION_W-1:0] position_t;

  function automatic coef_bank_t centre_spike();
    coef_bank_t bank;
    bank = '0;
    bank[FILT_XX][CENTRE_TAP].re = COEF_W'(COEF_ONE);
    bank[FILT_YY][CENTRE_TAP].re = COEF_W'(COEF_ONE);
    return bank;
  endfunction

  // blocks of the input, counted in valid beats from each restart
  position_t position_q;
  position_t position_next;
  logic block_start;

  assign block_start   = valid_i && (restart_i || (position_q == '0));
  assign position_next = (restart_i ? position_t'(0) : position_q) + position_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
    end else if (srst_i) begin
      position_q <= '0;
    end else if (valid_i) begin
      position_q <= (position_next == position_t'(BLOCK_BEATS)) ? '0 : position_next;
    end
  end

  // bank each beat must meet: the last load before a block start, or the
  // bank of the block before
  coef_bank_t loaded_q;
  logic pending_q;
  coef_bank_t expected_q;
  logic swap;

  assign swap = block_start && pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= 1'b0;
      expected_q <= centre_spike();
    end else if (srst_i) begin
      pending_q  <= 1'b0;
      expected_q <= centre_spike();
    end else begin
      pending_q <= coef_load_i || (pending_q && !swap);
      if (swap) expected_q <= loaded_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (coef_load_i) loaded_q <= coef_i;
  end

  // A beat on the input in clock t is filtered with the bank of clock t + 1.
  logic beat_q;
  logic start_q;
  coef_bank_t beat_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q  <= 1'b0;
      start_q <= 1'b0;
    end else begin
      beat_q  <= valid_i && !srst_i;
      start_q <= block_start && !srst_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_q) beat_bank_q <= bank_i;
  end

  // output flags, LATENCY clocks behind their beat
  logic [LATENCY-1:0] start_pipe_q;
  logic [LATENCY-1:0] swap_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pipe_q <= '0;
      swap_pipe_q  <= '0;
    end else if (srst_i) begin
      start_pipe_q <= '0;
      swap_pipe_q  <= '0;
    end else begin
      start_pipe_q <= {start_pipe_q[LATENCY-2:0], block_start};
      swap_pipe_q  <= {swap_pipe_q[LATENCY-2:0], swap};
    end
  end

  // properties
  logic check_one_bank_per_block;
  logic check_bank_expected;
  logic check_block_flag;
  logic check_swap_flag;

  assign check_one_bank_per_block = !(beat_q && !start_q) || (bank_i == beat_bank_q);
  assign check_bank_expected = bank_i == expected_q;
  assign check_block_flag = block_i == start_pipe_q[LATENCY-1];
  assign check_swap_flag = bank_swap_i == swap_pipe_q[LATENCY-1] && (!bank_swap_i || out_valid_i);

`ifdef FORMAL

  always @(posedge clk_i) begin
    if (rst_ni) begin
      one_bank_per_block : assert (check_one_bank_per_block);
      bank_expected : assert (check_bank_expected);
      block_flag : assert (check_block_flag);
      swap_flag : assert (check_swap_flag);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover_swap_after_block :
      cover (bank_swap_i && !start_q && bank_i != centre_spike() && position_q > position_t'(2));
      cover_load_waits :
      cover (beat_q && !start_q && pending_q && coef_load_i && bank_i != loaded_q);
      cover_load_at_start : cover (block_start && coef_load_i && !pending_q && position_q == '0);
      cover_restart_swaps : cover (swap && restart_i && position_q != '0);
    end
  end

`else

  one_bank_per_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_one_bank_per_block);
  bank_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_i == expected_q);
  block_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_block_flag);
  swap_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_swap_flag);

`endif

endmodule
