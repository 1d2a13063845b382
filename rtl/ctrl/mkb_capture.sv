`include "mkb_assert.svh"

module mkb_capture
  import mkb_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                srst_i,
    input  capture_cfg_t        cfg_i,
    input  logic                arm_i,
    input  logic                trigger_software_i,
    input  logic                trigger_slip_i,
    input  logic                trigger_lock_loss_i,
    input  meta_t               eq_meta_i,
    input  sym_beat_t           eq_sym_i,
    input  meta_t               cpr_meta_i,
    input  sym_beat_t           cpr_z_i,
    input  logic                read_i,
    input  logic         [11:0] read_addr_i,
    output logic         [31:0] read_data_o,
    output logic                armed_o,
    output logic                filling_o,
    output logic                done_o
);

  localparam int unsigned SYMBOLS = 4096;
  localparam int unsigned SYMBOL_ADDR_W = $clog2(SYMBOLS);
  localparam int unsigned COMPONENT_W = 8;
  localparam int unsigned SLOT_W = 4 * COMPONENT_W;
  localparam int unsigned WIDTH = SLOT_W * LANES;
  localparam int unsigned DEPTH = SYMBOLS / LANES;
  localparam int unsigned WORD_ADDR_W = $clog2(DEPTH);
  localparam int unsigned LANE_SEL_W = SYMBOL_ADDR_W - WORD_ADDR_W;
  localparam int unsigned SLICE_SHIFT = SYM_W - COMPONENT_W - 2;
  localparam int unsigned SCALED_W = SYM_W + 1 - SLICE_SHIFT;
  localparam logic signed [SCALED_W-1:0] COMPONENT_MAX = SCALED_W'(2 ** (COMPONENT_W - 1) - 1);
  localparam logic signed [SCALED_W-1:0] COMPONENT_MIN = SCALED_W'(-(2 ** (COMPONENT_W - 1)));

  typedef logic signed [COMPONENT_W-1:0] component_t;

  // round half up by two bits, then saturate to eight
  function automatic component_t slice(logic signed [SYM_W-1:0] value);
    logic signed [SYM_W:0] rounded;
    logic signed [SCALED_W-1:0] scaled;
    rounded = {value[SYM_W-1], value} + (SYM_W + 1)'(2 ** (SLICE_SHIFT - 1));
    scaled  = SCALED_W'(rounded >>> SLICE_SHIFT);
    if (scaled > COMPONENT_MAX) return COMPONENT_MAX[COMPONENT_W-1:0];
    if (scaled < COMPONENT_MIN) return COMPONENT_MIN[COMPONENT_W-1:0];
    return scaled[COMPONENT_W-1:0];
  endfunction

  logic armed_q;
  logic collecting_q;
  logic done_q;
  logic [WORD_ADDR_W-1:0] accept_count_q;
  logic [WORD_ADDR_W-1:0] write_addr_q;
  logic slice_valid_q;
  logic [WIDTH-1:0] slice_q;

  logic trigger;
  logic accept;
  logic write;
  logic last_write;
  meta_t source_meta;
  sym_beat_t source_sym;

  assign trigger = armed_q && ((trigger_software_i && cfg_i.trigger_software) ||
                               (trigger_slip_i && cfg_i.trigger_slip) ||
                               (trigger_lock_loss_i && cfg_i.trigger_lock_loss));
  assign source_meta = cfg_i.source_cpr ? cpr_meta_i : eq_meta_i;
  assign source_sym = cfg_i.source_cpr ? cpr_z_i : eq_sym_i;
  assign accept = collecting_q && source_meta.valid;
  assign write = slice_valid_q;
  assign last_write = write && write_addr_q == WORD_ADDR_W'(DEPTH - 1);

  // arm, trigger and fill
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      collecting_q <= 1'b0;
      done_q <= 1'b0;
      accept_count_q <= '0;
      write_addr_q <= '0;
      slice_valid_q <= 1'b0;
    end else if (srst_i) begin
      armed_q <= 1'b0;
      collecting_q <= 1'b0;
      done_q <= 1'b0;
      accept_count_q <= '0;
      write_addr_q <= '0;
      slice_valid_q <= 1'b0;
    end else begin
      slice_valid_q <= accept;

      if (!cfg_i.arm) begin
        armed_q <= 1'b0;
      end else if (trigger) begin
        armed_q <= 1'b0;
      end else if (arm_i && !filling_o) begin
        armed_q <= 1'b1;
      end

      if (arm_i && cfg_i.arm && !filling_o) begin
        done_q <= 1'b0;
      end else if (last_write) begin
        done_q <= 1'b1;
      end

      if (trigger && cfg_i.arm) begin
        collecting_q   <= 1'b1;
        accept_count_q <= '0;
        write_addr_q   <= '0;
      end else begin
        if (accept) begin
          accept_count_q <= accept_count_q + 1'b1;
          if (accept_count_q == WORD_ADDR_W'(DEPTH - 1)) collecting_q <= 1'b0;
        end
        if (write) begin
          write_addr_q <= write_addr_q + 1'b1;
        end
      end
    end
  end

  // symbol slots, lane j at bits [32j+31:32j]
  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int lane = 0; lane < LANES; lane++) begin
        slice_q[SLOT_W*lane+:SLOT_W] <= {
          slice(source_sym[1][lane].im),
          slice(source_sym[1][lane].re),
          slice(source_sym[0][lane].im),
          slice(source_sym[0][lane].re)
        };
      end
    end
  end

  assign armed_o = armed_q;
  assign filling_o = collecting_q || slice_valid_q;
  assign done_o = done_q;

  // one port, writes never meet a read because reads are refused while filling
  logic ram_enable;
  logic [WORD_ADDR_W-1:0] ram_addr;
  logic [WIDTH-1:0] ram_rdata;
  logic [LANE_SEL_W-1:0] lane_sel_q;

  assign ram_enable = write || read_i;
  assign ram_addr   = write ? write_addr_q : read_addr_i[SYMBOL_ADDR_W-1:LANE_SEL_W];

  mkb_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_enable),
      .we_i   (write),
      .addr_i (ram_addr),
      .wdata_i(slice_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_sel_q <= '0;
    end else if (read_i) begin
      lane_sel_q <= read_addr_i[LANE_SEL_W-1:0];
    end
  end

  assign read_data_o = ram_rdata[SLOT_W*lane_sel_q+:SLOT_W];

  logic unused_meta;
  assign unused_meta = ^source_meta;

  `MKB_ASSERT_NEVER(read_meets_write, read_i && write, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(read_while_filling, read_i && filling_o, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(armed_while_filling, armed_q && filling_o, clk_i, rst_ni)
  `MKB_ASSERT_NEVER(done_while_filling, done_q && collecting_q, clk_i, rst_ni)
  `MKB_ASSERT(write_follows_accept, write |-> filling_o, clk_i, rst_ni)
  `MKB_ASSERT_KNOWN(filling_known, filling_o, clk_i, rst_ni)
  `MKB_ASSERT_INIT(whole_words, SYMBOLS % LANES == 0 && LANE_SEL_W == $clog2(LANES))

endmodule
