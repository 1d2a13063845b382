`include "mkb_assert.svh"

module mkb_top
  import mkb_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     adc_valid_i,
    input  logic [SAMPLES*ADC_W-1:0] adc_xi_i,
    input  logic [SAMPLES*ADC_W-1:0] adc_xq_i,
    input  logic [SAMPLES*ADC_W-1:0] adc_yi_i,
    input  logic [SAMPLES*ADC_W-1:0] adc_yq_i,
    output logic [       FREQ_W-1:0] pll_freq_word_o,
    output logic [      TDATA_W-1:0] m_axis_tdata_o,
    output logic                     m_axis_tvalid_o,
    input  logic                     m_axis_tready_i,
    output logic                     m_axis_tlast_o,
    output logic [      TUSER_W-1:0] m_axis_tuser_o,
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic [   APB_ADDR_W-1:0] paddr_i,
    input  logic [   APB_DATA_W-1:0] pwdata_i,
    input  logic [              3:0] pstrb_i,
    input  logic [              2:0] pprot_i,
    output logic [   APB_DATA_W-1:0] prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,
    output logic                     irq_o
);

  // reset
  logic  rst_sync_n;
  srst_t srst;

  mkb_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // settings, commands and status
  cfg_t                          cfg;
  capture_cfg_t                  capture_cfg;
  acq_cmd_t                      acq_cmd;
  ingress_status_t               ingress_status;
  ted_status_t                   ted_status;
  adapt_status_t                 adapt_status;
  foe_status_t                   foe_status;
  cpr_status_t                   cpr_status;
  frame_status_t                 frame_status;
  slip_status_t                  slip_status;
  output_status_t                output_status;
  monitor_status_t               monitor_status;
  acq_status_t                   acq_status;

  // ingress output
  meta_t                         ingress_meta;
  sample_beat_t                  ingress_sample;

  // equalizer output and coefficient path
  meta_t                         eq_meta;
  meta_t                         eq_out_meta;
  modulation_e                   eq_modulation;
  sym_beat_t                     eq_sym;
  logic                          coef_load;
  coef_bank_t                    coef_bank;
  logic                          bank_swap;
  logic                          eq_block;

  // frequency offset output
  meta_t                         foe_meta;
  sym_beat_t                     foe_sym;

  // carrier recovery output
  meta_t                         cpr_meta;
  sym_beat_t                     cpr_z;
  decision_beat_t                cpr_decision;
  decision_beat_t                cpr_tentative;
  phasor_beat_t                  cpr_phasor;
  logic            [  LANES-1:0] cpr_sf_start;
  logic                          cpr_framed;
  quadrant_t       [   POLS-1:0] slip_quadrant;

  // frame output
  meta_t                         frame_meta;
  sym_beat_t                     frame_z;
  decision_beat_t                frame_decision;
  logic                          preamble_quadrant_valid;
  quadrant_t       [   POLS-1:0] preamble_quadrant;

  // slip output
  meta_t                         slip_meta;
  sym_beat_t                     slip_z;
  decision_beat_t                slip_decision;

  // demapper output
  meta_t                         demap_meta;
  llr_beat_t                     demap_llr;

  // gearbox input
  meta_t                         gearbox_meta;
  logic                          gearbox_locked;

  // gearbox to skid
  logic                          push;
  logic            [TDATA_W-1:0] push_data;
  logic                          push_last;
  logic            [TUSER_W-1:0] push_user;
  logic                          push_close;
  logic                          skid_full;
  logic                          skid_reserve_free;

  // capture access
  logic                          capture_arm;
  logic                          capture_trigger;
  logic                          capture_read;
  logic            [       11:0] capture_read_addr;
  logic            [       31:0] capture_read_data;
  logic                          capture_armed;
  logic                          capture_filling;
  logic                          capture_done;

  // register file
  mkb_regs u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .prdata_o           (prdata_o),
      .pready_o           (pready_o),
      .pslverr_o          (pslverr_o),
      .irq_o              (irq_o),
      .srst_o             (srst),
      .boundary_i         (frame_status.sf_boundary),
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
      .ingress_status_i   (ingress_status),
      .ted_status_i       (ted_status),
      .adapt_status_i     (adapt_status),
      .foe_status_i       (foe_status),
      .cpr_status_i       (cpr_status),
      .frame_status_i     (frame_status),
      .slip_status_i      (slip_status),
      .output_status_i    (output_status),
      .monitor_status_i   (monitor_status),
      .acq_status_i       (acq_status)
  );

  // row swap to the frame search
  // A swapped bank needs longer than a superframe to reach the frame unit's
  // search at 64 lanes, so acquisition control holds the search off for this
  // long to avoid judging preambles of the old rows as swapped again.
  localparam int unsigned SWAP_LOAD_LATENCY = 3;
  localparam int unsigned BLOCK_BEATS = BLOCK_LEN / LANES;
  localparam int unsigned EQ_LATENCY = $clog2(POLS * NTAPS + 1) + 4;
  localparam int unsigned FOE_LATENCY = 7;
  localparam int unsigned CPR_LATENCY = mkb_cpr_pkg::STAGE_OUT + 1;
  localparam int unsigned FRAME_SEARCH_STAGE = (LANES + PREAMBLE_LEN - 2) / LANES + 6;
  localparam int unsigned SWAP_HOLD = SWAP_LOAD_LATENCY + BLOCK_BEATS + EQ_LATENCY + FOE_LATENCY +
      CPR_LATENCY + FRAME_SEARCH_STAGE;

  // DD update delay to the carrier recovery output
  // The first DD block ends within two blocks of the entry to DD, and the
  // first block filtered with its taps leaves the carrier recovery one block
  // plus the loop's clocks rounded up to blocks after it.
  localparam int unsigned DD_LOAD_LATENCY = 18 + $clog2(GRAD_LANES);
  localparam int unsigned DD_LOOP_CLOCKS = EQ_LATENCY + FOE_LATENCY + CPR_LATENCY + DD_LOAD_LATENCY;
  localparam int unsigned DD_SETTLE = 3 + (DD_LOOP_CLOCKS + BLOCK_BEATS - 1) / BLOCK_BEATS;

  // acquisition control
  mkb_acq #(
      .SWAP_HOLD(SWAP_HOLD),
      .DD_SETTLE(DD_SETTLE)
  ) u_acq (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .srst_i          (srst.acq),
      .cfg_i           (cfg.acq),
      .modulation_i    (cfg.modulation),
      .block_i         (eq_block),
      .ingress_status_i(ingress_status),
      .ted_status_i    (ted_status),
      .adapt_status_i  (adapt_status),
      .foe_status_i    (foe_status),
      .cpr_status_i    (cpr_status),
      .frame_status_i  (frame_status),
      .slip_status_i   (slip_status),
      .cmd_o           (acq_cmd),
      .status_o        (acq_status)
  );

  // ingress
  mkb_ingress u_ingress (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_n),
      .srst_i     (srst.ingress),
      .adc_valid_i(adc_valid_i),
      .adc_xi_i   (adc_xi_i),
      .adc_xq_i   (adc_xq_i),
      .adc_yi_i   (adc_yi_i),
      .adc_yq_i   (adc_yq_i),
      .cfg_i      (cfg.ingress),
      .cmd_i      (acq_cmd),
      .meta_o     (ingress_meta),
      .sample_o   (ingress_sample),
      .status_o   (ingress_status)
  );

  // timing recovery
  mkb_ted u_ted (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_n),
      .srst_i     (srst.ted),
      .meta_i     (ingress_meta),
      .sample_i   (ingress_sample),
      .cfg_i      (cfg.ted),
      .enable_i   (acq_cmd.ted_enable),
      .freq_word_o(pll_freq_word_o),
      .status_o   (ted_status)
  );

  // equalizer
  mkb_mimo_eq u_mimo_eq (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_n),
      .srst_i     (srst.mimo_eq),
      .meta_i     (ingress_meta),
      .sample_i   (ingress_sample),
      .coef_load_i(coef_load),
      .coef_i     (coef_bank),
      .bank_swap_o(bank_swap),
      .block_o    (eq_block),
      .meta_o     (eq_meta),
      .sym_o      (eq_sym)
  );

  // every beat from the equalizer output on carries its modulation
  always_comb begin
    eq_out_meta = eq_meta;
    eq_out_meta.modulation = eq_modulation;
  end

  // equalizer adaptation
  mkb_eq_adapt u_eq_adapt (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .srst_i        (srst.eq_adapt),
      .eq_in_meta_i  (ingress_meta),
      .eq_in_sample_i(ingress_sample),
      .eq_out_meta_i (eq_out_meta),
      .eq_out_sym_i  (eq_sym),
      .cpr_meta_i    (cpr_meta),
      .cpr_z_i       (cpr_z),
      .cpr_decision_i(cpr_decision),
      .cpr_phasor_i  (cpr_phasor),
      .bank_swap_i   (bank_swap),
      .cfg_i         (cfg.adapt),
      .cmd_i         (acq_cmd),
      .coef_load_o   (coef_load),
      .coef_o        (coef_bank),
      .status_o      (adapt_status)
  );

  // frequency offset
  mkb_foe u_foe (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .srst_i           (srst.foe),
      .meta_i           (eq_out_meta),
      .sym_i            (eq_sym),
      .cfg_i            (cfg.foe),
      .freeze_i         (acq_cmd.foe_freeze),
      .average_restart_i(acq_cmd.foe_restart),
      .meta_o           (foe_meta),
      .sym_o            (foe_sym),
      .status_o         (foe_status)
  );

  // carrier phase recovery
  mkb_cpr u_cpr (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .srst_i         (srst.cpr),
      .meta_i         (foe_meta),
      .sym_i          (foe_sym),
      .quadrant_i     (slip_quadrant),
      .sf_start_i     (cpr_sf_start),
      .framed_i       (cpr_framed),
      .cfg_i          (cfg.cpr),
      .joint_allowed_i(acq_cmd.cpr_joint_allowed),
      .meta_o         (cpr_meta),
      .z_o            (cpr_z),
      .decision_o     (cpr_decision),
      .tentative_o    (cpr_tentative),
      .phasor_o       (cpr_phasor),
      .status_o       (cpr_status)
  );

  // frame synchronization
  mkb_frame u_frame (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .srst_i                   (srst.frame),
      .meta_i                   (cpr_meta),
      .z_i                      (cpr_z),
      .decision_i               (cpr_decision),
      .cpr_in_meta_i            (foe_meta),
      .eq_meta_i                (eq_meta),
      .modulation_i             (cfg.modulation),
      .cfg_i                    (cfg.frame),
      .search_i                 (acq_cmd.frame_search),
      .meta_o                   (frame_meta),
      .z_o                      (frame_z),
      .decision_o               (frame_decision),
      .cpr_sf_start_o           (cpr_sf_start),
      .cpr_framed_o             (cpr_framed),
      .eq_modulation_o          (eq_modulation),
      .preamble_quadrant_valid_o(preamble_quadrant_valid),
      .preamble_quadrant_o      (preamble_quadrant),
      .status_o                 (frame_status)
  );

  // cycle slip correction
  mkb_slip u_slip (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .srst_i                   (srst.slip),
      .meta_i                   (frame_meta),
      .z_i                      (frame_z),
      .decision_i               (frame_decision),
      .preamble_quadrant_valid_i(preamble_quadrant_valid),
      .preamble_quadrant_i      (preamble_quadrant),
      .cfg_i                    (cfg.slip),
      .quadrant_o               (slip_quadrant),
      .meta_o                   (slip_meta),
      .z_o                      (slip_z),
      .decision_o               (slip_decision),
      .status_o                 (slip_status)
  );

  // soft demapper
  mkb_demap u_demap (
      .clk_i     (clk_i),
      .rst_ni    (rst_sync_n),
      .srst_i    (srst.demap),
      .meta_i    (slip_meta),
      .z_i       (slip_z),
      .decision_i(slip_decision),
      .cfg_i     (cfg.demap),
      .scale_x_i (monitor_status.llr_scale_x),
      .scale_y_i (monitor_status.llr_scale_y),
      .meta_o    (demap_meta),
      .llr_o     (demap_llr)
  );

  // a beat that reaches the gearbox after acquisition has left LOCKED carries the lock-lost flag
  always_comb begin
    gearbox_meta = demap_meta;
    gearbox_meta.lock_lost = !acq_cmd.locked;
  end

  assign gearbox_locked = frame_status.locked && acq_cmd.locked;

  // output packing
  mkb_gearbox u_gearbox (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .srst_i             (srst.gearbox),
      .meta_i             (gearbox_meta),
      .llr_i              (demap_llr),
      .locked_i           (gearbox_locked),
      .skid_full_i        (skid_full),
      .skid_reserve_free_i(skid_reserve_free),
      .push_o             (push),
      .push_data_o        (push_data),
      .push_last_o        (push_last),
      .push_user_o        (push_user),
      .push_close_o       (push_close),
      .status_o           (output_status)
  );

  // output buffer, outside the software reset
  mkb_skid u_skid (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .push_i         (push),
      .push_data_i    (push_data),
      .push_last_i    (push_last),
      .push_user_i    (push_user),
      .push_close_i   (push_close),
      .full_o         (skid_full),
      .reserve_free_o (skid_reserve_free),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tuser_o (m_axis_tuser_o)
  );

  // monitor, on the framed beats so that pilots and preambles are marked
  mkb_monitor u_monitor (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .srst_i          (srst.monitor),
      .cfg_i           (cfg.monitor),
      .cpr_window_i    (cfg.cpr.window),
      .cpr_meta_i      (cpr_meta),
      .cpr_phasor_i    (cpr_phasor),
      .frame_meta_i    (frame_meta),
      .frame_z_i       (frame_z),
      .frame_decision_i(frame_decision),
      .slip_meta_i     (slip_meta),
      .slip_z_i        (slip_z),
      .slip_decision_i (slip_decision),
      .slip_status_i   (slip_status),
      .status_o        (monitor_status)
  );

  // capture buffer
  mkb_capture u_capture (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .srst_i             (srst.capture),
      .cfg_i              (capture_cfg),
      .arm_i              (capture_arm),
      .trigger_software_i (capture_trigger),
      .trigger_slip_i     (|slip_status.slip_event),
      .trigger_lock_loss_i(acq_status.lock_lost),
      .eq_meta_i          (eq_meta),
      .eq_sym_i           (eq_sym),
      .cpr_meta_i         (cpr_meta),
      .cpr_z_i            (cpr_z),
      .read_i             (capture_read),
      .read_addr_i        (capture_read_addr),
      .read_data_o        (capture_read_data),
      .armed_o            (capture_armed),
      .filling_o          (capture_filling),
      .done_o             (capture_done)
  );

  `MKB_ASSERT_KNOWN(tvalid_known, m_axis_tvalid_o, clk_i, rst_sync_n)
  `MKB_ASSERT(abort_only_on_last,
              m_axis_tvalid_o && m_axis_tuser_o[TUSER_ABORT] |-> m_axis_tlast_o, clk_i, rst_sync_n)
  `MKB_ASSERT_KNOWN(flags_known, m_axis_tvalid_o ? m_axis_tuser_o[TUSER_LOCK_LOST:TUSER_ABORT] : '0,
                    clk_i, rst_sync_n)
  `MKB_ASSERT_KNOWN(pready_known, pready_o, clk_i, rst_sync_n)
  `MKB_ASSERT_KNOWN(irq_known, irq_o, clk_i, rst_sync_n)

endmodule
