`timescale 1ns / 1ps

// The netlist starts with every net unknown. Every control output must be
// known from the end of reset on, with the inputs held idle, and an APB read
// of the identification register must return the word of the register map.
module tb_gate_reset;
  import mkb_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned IDLE_CYCLES = 200;
  localparam int unsigned APB_TIMEOUT = 32;
  localparam logic [APB_ADDR_W-1:0] ID_ADDR = '0;
  localparam logic [APB_DATA_W-1:0] ID_WORD = {8'(GRAD_LANES), 8'(NTAPS), 8'(LANES), 8'h01};

  logic                       clk;
  logic                       rst_n;
  logic                       adc_valid;
  logic [SAMPLES*ADC_W-1:0]   adc_xi;
  logic [SAMPLES*ADC_W-1:0]   adc_xq;
  logic [SAMPLES*ADC_W-1:0]   adc_yi;
  logic [SAMPLES*ADC_W-1:0]   adc_yq;
  logic [       FREQ_W-1:0]   pll_freq_word;
  logic [      TDATA_W-1:0]   tdata;
  logic                       tvalid;
  logic                       tready;
  logic                       tlast;
  logic [      TUSER_W-1:0]   tuser;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [   APB_ADDR_W-1:0]   paddr;
  logic [   APB_DATA_W-1:0]   pwdata;
  logic [              3:0]   pstrb;
  logic [              2:0]   pprot;
  logic [   APB_DATA_W-1:0]   prdata;
  logic                       pready;
  logic                       pslverr;
  logic                       irq;

  int unsigned                errors;
  int unsigned                checked;

  mkb_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .adc_valid_i    (adc_valid),
      .adc_xi_i       (adc_xi),
      .adc_xq_i       (adc_xq),
      .adc_yi_i       (adc_yi),
      .adc_yq_i       (adc_yq),
      .pll_freq_word_o(pll_freq_word),
      .m_axis_tdata_o (tdata),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tlast_o (tlast),
      .m_axis_tuser_o (tuser),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  initial begin
    clk = 1'b0;
    forever #0.8695 clk = ~clk;
  end

  // control outputs, sampled before each rising edge
  task automatic check_outputs(input string phase);
    string unknown;
    unknown = "";
    if ($isunknown(tvalid)) unknown = {unknown, " m_axis_tvalid_o"};
    if ($isunknown(tlast)) unknown = {unknown, " m_axis_tlast_o"};
    if ($isunknown(pready)) unknown = {unknown, " pready_o"};
    if ($isunknown(pslverr)) unknown = {unknown, " pslverr_o"};
    if ($isunknown(irq)) unknown = {unknown, " irq_o"};
    if ($isunknown(pll_freq_word)) unknown = {unknown, " pll_freq_word_o"};
    checked++;
    if (unknown != "") begin
      errors++;
      if (errors <= 10) $error("%s, %0t: unknown%s", phase, $time, unknown);
    end
  endtask

  task automatic next_cycle(input string phase);
    @(negedge clk);
    check_outputs(phase);
  endtask

  initial begin
    errors = 0;
    checked = 0;
    rst_n = 1'b0;
    adc_valid = 1'b0;
    adc_xi = '0;
    adc_xq = '0;
    adc_yi = '0;
    adc_yq = '0;
    tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    // the last reset cycle must already show known outputs
    repeat (RESET_CYCLES - 1) @(negedge clk);
    check_outputs("in reset");
    rst_n = 1'b1;

    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      next_cycle("idle after reset");
    end

    // APB read, setup then access phase
    psel  = 1'b1;
    paddr = ID_ADDR;
    next_cycle("apb setup");
    penable = 1'b1;
    begin
      int unsigned waited;
      waited = 0;
      while (pready !== 1'b1 && waited < APB_TIMEOUT) begin
        next_cycle("apb access");
        waited++;
      end
      if (pready !== 1'b1) begin
        errors++;
        $error("APB read of the ID register not completed in %0d cycles", APB_TIMEOUT);
      end else if (prdata !== ID_WORD || pslverr !== 1'b0) begin
        errors++;
        $error("APB read of the ID register: prdata %h, pslverr %b, expected %h, 0", prdata, pslverr,
               ID_WORD);
      end
    end
    psel = 1'b0;
    penable = 1'b0;

    for (int cycle = 0; cycle < 16; cycle++) begin
      next_cycle("after apb read");
    end

    if (errors == 0 && checked > IDLE_CYCLES) begin
      $display("PASS tb_gate_reset: control outputs known on %0d cycles from the end of reset", checked);
    end else begin
      $error("FAIL tb_gate_reset: %0d of %0d cycles with unknown control outputs or a failed read", errors,
             checked);
    end
    $finish;
  end

endmodule
