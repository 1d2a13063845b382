module formal_capture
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
    input logic                             trigger_slip_i,
    input logic                             trigger_lock_loss_i,
    input meta_t                            eq_meta_i,
    input sym_beat_t                        eq_sym_i,
    input meta_t                            cpr_meta_i,
    input sym_beat_t                        cpr_z_i,
    input logic            [          11:0] watched_i,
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
  logic [31:0] capture_read_data;
  logic capture_armed;
  logic capture_filling;
  logic capture_done;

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
      .capture_read_data_i(capture_read_data),
      .capture_armed_i    (capture_armed),
      .capture_filling_i  (capture_filling),
      .capture_done_i     (capture_done),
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

  mkb_capture u_capture (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .srst_i             (srst.capture),
      .cfg_i              (capture_cfg),
      .arm_i              (capture_arm),
      .trigger_software_i (capture_trigger),
      .trigger_slip_i     (trigger_slip_i),
      .trigger_lock_loss_i(trigger_lock_loss_i),
      .eq_meta_i          (eq_meta_i),
      .eq_sym_i           (eq_sym_i),
      .cpr_meta_i         (cpr_meta_i),
      .cpr_z_i            (cpr_z_i),
      .read_i             (capture_read),
      .read_addr_i        (capture_read_addr),
      .read_data_o        (capture_read_data),
      .armed_o            (capture_armed),
      .filling_o          (capture_filling),
      .done_o             (capture_done)
  );

  // any symbol address, held for the whole trace
  logic [11:0] watched_q;

  always_ff @(posedge clk_i) begin
    watched_q <= watched_q;
  end

  capture_props u_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .prdata_i        (prdata),
      .pready_i        (pready),
      .pslverr_i       (pslverr),
      .filling_i       (capture_filling),
      .ram_read_i      (capture_read),
      .ram_write_i     (u_capture.write),
      .ram_write_addr_i(u_capture.write_addr_q),
      .ram_write_data_i(u_capture.slice_q),
      .watched_i       (watched_q)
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
  localparam int unsigned LANE_SELECT_W = $clog2(LANES);

  logic request_agrees_now;

  assign request_agrees_now = (u_regs.write_q == u_apb.write_q) &&
      (u_regs.capture_addr_hit_q == (u_apb.addr_q == ADDR_CAPTURE_ADDR)) &&
      (u_regs.data_read_q == (!u_apb.write_q && u_apb.addr_q == ADDR_CAPTURE_DATA &&
                              !u_regs.error_q));

  always @(posedge clk_i) begin
    if (rst_ni) begin
      held_agrees : assert (u_regs.held_q == u_apb.in_transfer_q);
      if (u_regs.held_q) begin
        request_agrees : assert (request_agrees_now);
      end
      address_agrees : assert (u_regs.capture_addr_q == u_props.address_q);
      if (u_props.stored_known_q) begin
        stored_agrees :
        assert (u_capture.u_ram.mem_q[watched_q[11:LANE_SELECT_W]] == u_props.stored_q);
      end
      write_in_fill : assert (!u_capture.write || u_capture.filling_o);
    end
  end

endmodule
