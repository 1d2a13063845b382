module formal_shadow
  import mkb_pkg::*;
  import mkb_regs_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             psel_i,
    input logic                             penable_i,
    input logic                             pwrite_i,
    input logic            [APB_ADDR_W-1:0] paddr_i,
    input logic            [APB_DATA_W-1:0] pwdata_i,
    input logic            [           3:0] pstrb_i,
    input logic            [           2:0] pprot_i,
    input logic                             boundary_i,
    input logic            [          31:0] capture_read_data_i,
    input logic                             capture_armed_i,
    input logic                             capture_filling_i,
    input logic                             capture_done_i,
    input ingress_status_t                  ingress_status_i,
    input ted_status_t                      ted_status_i,
    input adapt_status_t                    adapt_status_i,
    input foe_status_t                      foe_status_i,
    input cpr_status_t                      cpr_status_i,
    input frame_status_t                    frame_status_i,
    input slip_status_t                     slip_status_i,
    input output_status_t                   output_status_i,
    input monitor_status_t                  monitor_status_i,
    input acq_status_t                      acq_status_i
);

  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  srst_t srst;
  cfg_t cfg;
  capture_cfg_t capture_cfg;
  logic capture_arm;
  logic capture_trigger;
  logic capture_read;
  logic [11:0] capture_read_addr;

  mkb_regs u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .prdata_o           (prdata),
      .pready_o           (pready),
      .pslverr_o          (pslverr),
      .irq_o              (irq),
      .srst_o             (srst),
      .boundary_i         (boundary_i),
      .cfg_o              (cfg),
      .capture_cfg_o      (capture_cfg),
      .capture_arm_o      (capture_arm),
      .capture_trigger_o  (capture_trigger),
      .capture_read_o     (capture_read),
      .capture_read_addr_o(capture_read_addr),
      .capture_read_data_i(capture_read_data_i),
      .capture_armed_i    (capture_armed_i),
      .capture_filling_i  (capture_filling_i),
      .capture_done_i     (capture_done_i),
      .ingress_status_i   (ingress_status_i),
      .ted_status_i       (ted_status_i),
      .adapt_status_i     (adapt_status_i),
      .foe_status_i       (foe_status_i),
      .cpr_status_i       (cpr_status_i),
      .frame_status_i     (frame_status_i),
      .slip_status_i      (slip_status_i),
      .output_status_i    (output_status_i),
      .monitor_status_i   (monitor_status_i),
      .acq_status_i       (acq_status_i)
  );

  apb_contract u_apb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pready_i (pready)
  );

  shadow_props u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .prdata_i      (prdata),
      .pready_i      (pready),
      .pslverr_i     (pslverr),
      .srst_i        (srst.acq),
      .acq_state_i   (acq_status_i.state),
      .frame_locked_i(frame_status_i.locked),
      .boundary_i    (boundary_i),
      .bank_swap_i   (adapt_status_i.bank_swap),
      .cfg_i         (cfg)
  );

  // reset first
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // internal state that makes the properties inductive
  logic copies_agree;
  logic actives_current;
  logic hits_agree;

  always_comb begin
    copies_agree = 1'b1;
    actives_current = 1'b1;
    hits_agree = u_regs.write_q == u_apb.write_q;
    for (int index = 0; index < SETTINGS; index++) begin
      if (u_regs.setting_hit_q[index] != (u_apb.addr_q == setting_desc(index).addr)) begin
        hits_agree = 1'b0;
      end
      if (setting_desc(index).shadowed) begin
        if (u_regs.setting_q[index] != u_props.copy_q[index]) copies_agree = 1'b0;
        if ((u_props.copy_q[index] & ~setting_desc(index).mask) != '0) copies_agree = 1'b0;
        if (u_regs.active_q[index] != u_props.copy_q[index]) actives_current = 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      copy_agrees : assert (copies_agree);
      pending_agrees : assert (u_regs.shadow_pending_q == u_props.pending_q);
      hold_agrees : assert (u_regs.hold == u_props.hold_q);
      commit_agrees : assert (u_regs.commit_pending_q == u_props.commit_q);
      if (!u_props.pending_q) begin
        active_current : assert (actives_current);
      end
      held_agrees : assert (u_regs.held_q == u_apb.in_transfer_q);
      if (u_regs.held_q) begin
        request_agrees : assert (hits_agree);
      end
      srst_agrees : assert (srst == {$bits(srst_t) {u_regs.setting_q[SET_CTRL][CTRL_SRST]}});
    end
  end

endmodule
