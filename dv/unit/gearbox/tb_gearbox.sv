module tb_gearbox;

  import mkb_pkg::*;
  import gearbox_model_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned BEATS_QAM16 = PAYLOAD_LEN / LANES;
  localparam int unsigned BEATS_QPSK = PAYLOAD_LEN / (2 * LANES);
  localparam longint unsigned CYCLE_LIMIT = 4_000_000;
  localparam int unsigned HANDSHAKE_TIMEOUT = 20_000;

  typedef enum int {
    READY_HIGH,
    READY_LOW,
    READY_RANDOM
  } ready_mode_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // stimulus
  meta_t meta;
  llr_beat_t llr;
  modulation_e modulation = MOD_QAM16;
  logic locked = 1'b0;
  logic srst = 1'b0;
  logic tready = 1'b1;

  // gearbox to skid
  logic push;
  logic [TDATA_W-1:0] push_data;
  logic push_last;
  logic [TUSER_W-1:0] push_user;
  logic push_close;
  logic skid_full;
  logic skid_reserve_free;
  output_status_t status;

  // stream
  logic [TDATA_W-1:0] tdata;
  logic tvalid;
  logic tlast;
  logic [TUSER_W-1:0] tuser;

  mkb_gearbox u_gearbox (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .srst_i             (srst),
      .meta_i             (meta),
      .llr_i              (llr),
      .locked_i           (locked),
      .skid_full_i        (skid_full),
      .skid_reserve_free_i(skid_reserve_free),
      .push_o             (push),
      .push_data_o        (push_data),
      .push_last_o        (push_last),
      .push_user_o        (push_user),
      .push_close_o       (push_close),
      .status_o           (status)
  );

  mkb_skid u_skid (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .push_i         (push),
      .push_data_i    (push_data),
      .push_last_i    (push_last),
      .push_user_i    (push_user),
      .push_close_i   (push_close),
      .full_o         (skid_full),
      .reserve_free_o (skid_reserve_free),
      .m_axis_tdata_o (tdata),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tlast_o (tlast),
      .m_axis_tuser_o (tuser)
  );

  // stream protocol
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("tvalid withdrawn before its handshake");
  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ))
  else $error("payload changed while waiting for tready");
  a_abort_has_last :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && tuser[TUSER_ABORT] |-> tlast)
  else $error("closing beat without tlast");
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("tvalid unknown");

  // frame generator state
  tag_t symbol_count = '0;
  int unsigned frame_shift = 0;
  bit valid_on = 0;
  bit framed_on = 0;
  bit lock_lost_on = 0;
  bit previous_valid = 0;
  ready_mode_e ready_mode = READY_HIGH;
  int unsigned ready_percent = 100;
  longint unsigned cycle = 0;
  int unsigned starts_sent = 0;

  // A beat takes the stimulus modulation only after a valid beat that held a
  // superframe start or was not framed, as the input contract allows, and
  // each beat's modulation is kept by epoch and tag for the stream checks.
  modulation_e beat_modulation = MOD_QAM16;
  bit modulation_may_change = 1;
  modulation_e sent_modulation[longint unsigned];
  int unsigned epoch = 0;

  function automatic longint unsigned beat_key(int unsigned beat_epoch, tag_t tag);
    return {32'(beat_epoch), 32'(tag - tag % LANES)};
  endfunction

  function automatic int unsigned position(tag_t tag);
    return (int'(tag % SF_LEN) + int'(frame_shift)) % SF_LEN;
  endfunction

  function automatic bit next_beat_starts();
    for (int lane = 0; lane < LANES; lane++) begin
      if (position(symbol_count + tag_t'(lane)) == 0) return 1;
    end
    return 0;
  endfunction

  // inputs change on the falling edge
  always @(negedge clk) begin
    meta_t next_meta;
    next_meta = META_IDLE;
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int bit_index = 0; bit_index < BITS_PER_SYM; bit_index++) begin
          llr[pol][lane][bit_index] <= llr_t'($urandom);
        end
      end
    end
    if (!rst_n || srst) begin
      symbol_count <= '0;
    end
    if (!rst_n || srst) modulation_may_change = 1;
    if (modulation_may_change) beat_modulation = modulation;
    next_meta.modulation = beat_modulation;
    if (rst_n && !srst && valid_on) begin
      next_meta.valid = 1'b1;
      next_meta.tag = symbol_count;
      next_meta.framed = framed_on;
      next_meta.lock_lost = lock_lost_on;
      if (framed_on) begin
        next_meta.sf_pos = sf_pos_t'(position(symbol_count));
        for (int lane = 0; lane < LANES; lane++) begin
          int unsigned pos;
          pos = position(symbol_count + tag_t'(lane));
          next_meta.sf_start[lane] = (pos == 0);
          next_meta.preamble[lane] = (pos < PREAMBLE_LEN);
          next_meta.pilot[lane] = (pos >= PREAMBLE_LEN) &&
                                  ((pos - PREAMBLE_LEN) % PILOT_PERIOD == 0);
        end
        if (next_meta.sf_start != '0) starts_sent++;
      end
      modulation_may_change = !framed_on || next_meta.sf_start != '0;
      sent_modulation[beat_key(epoch, symbol_count)] = beat_modulation;
      symbol_count <= symbol_count + tag_t'(LANES);
    end else if (rst_n && !srst && previous_valid) begin
      next_meta.stop = 1'b1;
    end
    previous_valid <= rst_n && !srst && valid_on;
    meta <= next_meta;
    case (ready_mode)
      READY_HIGH: tready <= 1'b1;
      READY_LOW: tready <= 1'b0;
      default: tready <= ($urandom_range(99) < ready_percent);
    endcase
  end

  // reference model and checks
  gearbox_model model;
  int unsigned errors = 0;
  int unsigned compared = 0;
  int unsigned tlast_seen = 0;
  int unsigned closing_seen = 0;
  int unsigned lock_lost_seen = 0;
  int unsigned finished_seen = 0;
  int unsigned overflow_seen = 0;
  int unsigned abort_seen = 0;
  int unsigned dropped_seen = 0;
  int unsigned srst_closes = 0;
  int unsigned stop_closes = 0;
  int unsigned quiet_cycles = 0;
  bit stream_open = 0;
  modulation_e stream_modulation = MOD_QAM16;
  int unsigned modulation_changes_seen = 0;
  int unsigned last_epoch = 0;
  int unsigned epoch_queue[$];
  tag_t last_tag = '0;
  int unsigned beats_in_superframe = 0;

  task automatic fail(string message);
    errors++;
    $display("error at cycle %0d: %s", cycle, message);
    if (errors >= 20) $fatal(1, "FAIL tb_gearbox: too many errors");
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model = new(PAYLOAD_LEN);
      stream_open = 0;
      epoch_queue.delete();
      tlast_seen = 0;
      beats_in_superframe = 0;
    end else begin
      output_beat_s expected;
      output_beat_s actual;
      cycle++;
      if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL tb_gearbox: cycle watchdog");

      // output, cycle for cycle
      if (tvalid !== model.tvalid()) begin
        fail($sformatf("tvalid %b, model %b", tvalid, model.tvalid()));
      end else if (tvalid) begin
        expected = model.head();
        actual   = '{data: tdata, last: tlast, user: tuser};
        if (actual !== expected) begin
          fail($sformatf(
               "beat differs: last %b/%b user %h/%h data %h/%h",
               tlast,
               expected.last,
               tuser,
               expected.user,
               tdata,
               expected.data
               ));
        end
        compared++;
      end

      // stream rules, independent of the model; tags restart after a software reset
      if (push) epoch_queue.push_back(epoch);
      if (srst) epoch++;
      if (tvalid && tready) begin
        int unsigned beat_epoch;
        beat_epoch   = epoch_queue.pop_front();
        quiet_cycles = 0;
        if (tuser[TUSER_LOCK_LOST]) lock_lost_seen++;
        if (tuser[TUSER_ABORT]) begin
          closing_seen++;
          if (tdata != '0 || tuser[TAG_W-1:0] != '0) fail("closing beat carries data");
        end else begin
          if (stream_open && tuser[TAG_W-1:0] <= last_tag) fail("tag did not increase");
          if (!stream_open && beat_epoch == last_epoch && tuser[TAG_W-1:0] <= last_tag &&
              tlast_seen != 0) begin
            fail("superframe tag not above the previous one");
          end
          if (!stream_open) begin
            modulation_e first;
            first = sent_modulation.exists(beat_key(beat_epoch, tuser[TAG_W-1:0])) ?
                sent_modulation[beat_key(beat_epoch, tuser[TAG_W-1:0])] : stream_modulation;
            if (first != stream_modulation && tlast_seen != 0) modulation_changes_seen++;
            stream_modulation = first;
          end
          last_tag   = tuser[TAG_W-1:0];
          last_epoch = beat_epoch;
          beats_in_superframe++;
        end
        if (tlast) begin
          tlast_seen++;
          if (!tuser[TUSER_ABORT]) begin
            finished_seen++;
            if (beats_in_superframe != ((stream_modulation == MOD_QAM16) ? BEATS_QAM16 : BEATS_QPSK)) begin
              fail($sformatf("superframe of %0d beats", beats_in_superframe));
            end
          end
          beats_in_superframe = 0;
          stream_open = 0;
        end else begin
          stream_open = 1;
        end
      end else if (tready && tvalid) begin
        quiet_cycles = 0;
      end else begin
        quiet_cycles++;
        if (tready && quiet_cycles > HANDSHAKE_TIMEOUT && model.tvalid()) begin
          fail("no handshake with tready high");
        end
      end

      // model step and status
      model.clock(gearbox_model::from_ports(meta, llr, meta.modulation, locked), srst, tready);
      if (status !== model.status) begin
        fail($sformatf("status %b, model %b", status, model.status));
      end
      if (status.overflow_event) overflow_seen++;
      if (status.abort_event) begin
        abort_seen++;
        if (srst) srst_closes++;
        if (u_gearbox.in_stop) stop_closes++;
      end
      if (status.sf_dropped) dropped_seen++;
    end
  end

  // scenario helpers
  task automatic cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic superframes(int unsigned count);
    int unsigned target;
    target = starts_sent + count;
    while (starts_sent < target) @(negedge clk);
  endtask

  task automatic wait_start_at_input();
    while (!(valid_on && framed_on && next_beat_starts())) @(negedge clk);
  endtask

  task automatic wait_abort();
    @(posedge clk);
    while (!status.abort_event) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic reframe();
    framed_on = 0;
    cycles($urandom_range(40, 5));
    frame_shift = $urandom_range(SF_LEN - 1);
    framed_on   = 1;
  endtask

  task automatic software_reset(int unsigned length);
    srst = 1;
    cycles(length);
    srst = 0;
    framed_on = 0;
    cycles($urandom_range(10, 2));
    frame_shift = $urandom_range(SF_LEN - 1);
    framed_on   = 1;
  endtask

  task automatic hardware_reset();
    rst_n = 0;
    cycles(3);
    rst_n = 1;
  endtask

  task automatic drain_and_check(string phase);
    valid_on   = 0;
    ready_mode = READY_HIGH;
    cycles(4 * SKID_DEPTH + 20);
    if (tvalid) fail({phase, ": stream not drained"});
    if (stream_open) fail({phase, ": a superframe was left open"});
    if (!model.idle()) fail({phase, ": model still has an open superframe"});
    if (tlast_seen != model.finished_superframes + model.closing_pushes) begin
      fail($sformatf(
           "%s: %0d tlast beats, model %0d",
           phase,
           tlast_seen,
           model.finished_superframes + model.closing_pushes
           ));
    end
    if (model.accepted != model.finished_superframes + model.closing_pushes) begin
      fail($sformatf(
           "%s: %0d superframes accepted, %0d closed",
           phase,
           model.accepted,
           model.finished_superframes + model.closing_pushes
           ));
    end
    $display(
        "%s: cycle %0d, %0d beats compared, %0d tlast, %0d finished, %0d closing, %0d overflow beats, %0d dropped superframes",
        phase, cycle, compared, tlast_seen, finished_seen, closing_seen, overflow_seen,
        dropped_seen);
    valid_on = 1;
  endtask

  initial begin
    int unsigned seed;
    int unsigned offset;
    meta = META_IDLE;
    llr  = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycles(4);
    rst_n = 1;
    cycles(4);

    // normal traffic, output starts at the first locked superframe
    locked   = 1;
    valid_on = 1;
    reframe();
    superframes(3);
    drain_and_check("normal");

    // random tready
    reframe();
    ready_mode = READY_RANDOM;
    ready_percent = 97;
    superframes(3);
    ready_percent = 80;
    superframes(2);
    drain_and_check("random ready");

    // long stall across a superframe end
    reframe();
    superframes(1);
    cycles(PAYLOAD_LEN / LANES - 3 * SKID_DEPTH);
    ready_mode = READY_LOW;
    cycles(300);
    ready_mode = READY_HIGH;
    superframes(2);
    drain_and_check("stall across end");

    // a second abort while the reserved entry still holds the first closing beat
    for (offset = 0; offset < 7; offset++) begin
      reframe();
      superframes(1);
      cycles(PAYLOAD_LEN / (2 * LANES));
      ready_mode = READY_LOW;
      wait_abort();
      wait_start_at_input();
      cycles(offset);
      ready_mode = READY_HIGH;
      cycles(1);
      ready_mode = READY_LOW;
      cycles(40);
      if (offset % 2 == 1) software_reset(1);
      cycles(20);
      ready_mode = READY_HIGH;
      superframes(2);
    end
    drain_and_check("double abort");

    // software reset inside a superframe, between superframes and while blocked
    reframe();
    superframes(1);
    cycles(PAYLOAD_LEN / (2 * LANES));
    ready_mode = READY_RANDOM;
    ready_percent = 90;
    software_reset(1);
    superframes(2);
    cycles(PAYLOAD_LEN / (3 * LANES));
    software_reset(3);
    superframes(1);
    valid_on = 0;
    cycles(10);
    software_reset(2);
    valid_on = 1;
    superframes(2);
    drain_and_check("software reset");

    // end mark inside a superframe, then a gap and a new lock
    reframe();
    superframes(1);
    cycles(PAYLOAD_LEN / (2 * LANES));
    valid_on = 0;
    cycles(50);
    framed_on = 0;
    valid_on  = 1;
    reframe();
    superframes(2);
    cycles(7);
    valid_on = 0;
    cycles(1);
    valid_on = 1;
    superframes(2);
    drain_and_check("end mark");

    // lock lost inside a superframe, lock missing at a start, framing lost
    reframe();
    superframes(1);
    cycles(PAYLOAD_LEN / (2 * LANES));
    lock_lost_on = 1;
    cycles(3);
    lock_lost_on = 0;
    superframes(1);
    locked = 0;
    superframes(1);
    locked = 1;
    superframes(1);
    cycles(PAYLOAD_LEN / (2 * LANES));
    framed_on = 0;
    cycles(20);
    reframe();
    superframes(2);
    drain_and_check("lock lost");

    // qpsk, changed under the software reset
    modulation = MOD_QPSK;
    software_reset(2);
    superframes(2);
    ready_mode = READY_RANDOM;
    ready_percent = 45;
    superframes(3);
    ready_mode = READY_HIGH;
    superframes(1);
    drain_and_check("qpsk");
    modulation = MOD_QAM16;
    software_reset(2);

    // modulation rewritten while framed and locked, taken at superframe starts
    begin
      int unsigned changes_before;
      changes_before = modulation_changes_seen;
      for (int change = 0; change < 6; change++) begin
        cycles($urandom_range(SF_LEN / LANES + 40, 20));
        modulation = modulation == MOD_QAM16 ? MOD_QPSK : MOD_QAM16;
      end
      superframes(2);
      drain_and_check("modulation changes");
      if (modulation_changes_seen < changes_before + 3) begin
        fail($sformatf("%0d modulation changes on the stream", modulation_changes_seen - changes_before));
      end
      modulation = MOD_QAM16;
      software_reset(2);
    end

    // random mixture
    for (int round = 0; round < 12; round++) begin
      ready_mode = READY_RANDOM;
      ready_percent = $urandom_range(100, 60);
      case ($urandom_range(
          5
      ))
        0: software_reset($urandom_range(3, 1));
        1: begin
          valid_on = 0;
          cycles($urandom_range(30, 1));
          valid_on = 1;
          reframe();
        end
        2: begin
          lock_lost_on = 1;
          cycles($urandom_range(5, 1));
          lock_lost_on = 0;
        end
        3: begin
          ready_mode = READY_LOW;
          cycles($urandom_range(200, 20));
        end
        4: reframe();
        default: cycles($urandom_range(500, 1));
      endcase
      cycles($urandom_range(3000, 100));
    end
    superframes(2);
    drain_and_check("random");

    // hardware reset in mid-traffic
    ready_mode = READY_RANDOM;
    ready_percent = 70;
    superframes(1);
    cycles(PAYLOAD_LEN / (2 * LANES));
    hardware_reset();
    if (tvalid) fail("tvalid high in the first cycle after reset");
    reframe();
    superframes(2);
    drain_and_check("hardware reset");

    // every case must have been reached
    if (overflow_seen == 0) fail("no overflow seen");
    if (dropped_seen == 0) fail("no superframe dropped behind a busy reserved entry");
    if (srst_closes == 0) fail("no closing beat from a software reset");
    if (stop_closes == 0) fail("no closing beat from an end mark");
    if (lock_lost_seen == 0) fail("no lock-lost flag seen");
    if (finished_seen == 0) fail("no superframe finished");

    if (errors == 0) begin
      $display("PASS tb_gearbox lanes %0d seed %0d: %0d cycles, %0d beats compared", LANES, seed,
               cycle, compared);
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("FAIL tb_gearbox lanes %0d seed %0d: %0d errors", LANES, seed, errors);
      $fatal(1);
    end
  end

endmodule
