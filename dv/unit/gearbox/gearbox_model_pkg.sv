package gearbox_model_pkg;

  import mkb_pkg::*;

  localparam int unsigned UNIT_W = 4 * LLR_W;
  localparam int unsigned UNITS = 2 * LANES;

  typedef struct {
    logic [UNIT_W-1:0] data;
    tag_t tag;
  } unit_s;

  typedef struct {
    bit valid;
    bit stop;
    bit framed;
    bit lock_lost;
    bit sf_start;
    bit locked;
    modulation_e modulation;
    unit_s unit_list[$];
  } input_beat_s;

  typedef struct packed {
    logic [TDATA_W-1:0] data;
    logic last;
    logic [TUSER_W-1:0] user;
  } output_beat_s;

  typedef enum int {
    MODEL_IDLE,
    MODEL_OPEN,
    MODEL_DROP
  } model_state_e;

  // behavioural output stage written from the gearbox chapter: a unit queue
  // instead of the packing register and a beat queue for the skid buffer
  class gearbox_model;
    int unsigned payload_symbols;
    input_beat_s prefix_stage;
    input_beat_s compact_stage;
    model_state_e state;
    unit_s packing[$];
    int unsigned beat_count;
    bit lock_lost_sf;
    output_beat_s skid[$];
    bit skid_closing[$];
    int unsigned ordinary;
    bit closing;

    // statistics
    int unsigned accepted;
    int unsigned data_pushes;
    int unsigned closing_pushes;
    int unsigned overflow_beats;
    int unsigned dropped_superframes;
    int unsigned finished_superframes;

    output_status_t status;

    function new(int unsigned payload_symbols);
      this.payload_symbols = payload_symbols;
      prefix_stage = idle_beat();
      compact_stage = idle_beat();
      state = MODEL_IDLE;
      beat_count = 0;
      lock_lost_sf = 0;
      ordinary = 0;
      closing = 0;
      accepted = 0;
      data_pushes = 0;
      closing_pushes = 0;
      overflow_beats = 0;
      dropped_superframes = 0;
      finished_superframes = 0;
      status = '0;
    endfunction

    static function input_beat_s idle_beat();
      input_beat_s beat;
      beat.valid = 0;
      beat.stop = 0;
      beat.framed = 0;
      beat.lock_lost = 0;
      beat.sf_start = 0;
      beat.locked = 0;
      beat.modulation = MOD_QPSK;
      beat.unit_list.delete();
      return beat;
    endfunction

    // payload units of one input beat, lane 0 first, x before y
    static function input_beat_s from_ports(meta_t meta, llr_beat_t llr, modulation_e modulation,
                                            bit locked);
      input_beat_s beat;
      beat = idle_beat();
      beat.valid = meta.valid;
      beat.stop = meta.stop;
      beat.framed = meta.framed;
      beat.lock_lost = meta.lock_lost;
      beat.sf_start = |meta.sf_start;
      beat.locked = locked;
      beat.modulation = modulation;
      if (meta.valid && meta.framed) begin
        for (int lane = 0; lane < LANES; lane++) begin
          unit_s unit;
          if (meta.preamble[lane] || meta.pilot[lane]) continue;
          unit.tag = meta.tag + tag_t'(lane);
          if (modulation == MOD_QAM16) begin
            unit.data = {llr[0][lane][3], llr[0][lane][2], llr[0][lane][1], llr[0][lane][0]};
            beat.unit_list.push_back(unit);
            unit.data = {llr[1][lane][3], llr[1][lane][2], llr[1][lane][1], llr[1][lane][0]};
            beat.unit_list.push_back(unit);
          end else begin
            unit.data = {llr[1][lane][1], llr[1][lane][0], llr[0][lane][1], llr[0][lane][0]};
            beat.unit_list.push_back(unit);
          end
        end
      end
      return beat;
    endfunction

    function bit tvalid();
      return skid.size() != 0;
    endfunction

    function output_beat_s head();
      return skid[0];
    endfunction

    function bit full();
      return ordinary == SKID_DEPTH;
    endfunction

    function bit idle();
      return state == MODEL_IDLE;
    endfunction

    // one clock cycle with the inputs present before the edge
    function void clock(input_beat_s incoming, bit srst, bit tready);
      input_beat_s beat;
      bit full_now;
      bit reserve_free;
      bit pop;
      bit push;
      bit push_closing;
      output_beat_s pushed;
      bit active;
      bit complete;
      bit final_beat;
      bit lock_lost_now;
      bit start;
      bit unframed;
      bit close;
      bit accept;
      int unsigned total;
      model_state_e next_state;

      beat = compact_stage;
      full_now = full();
      reserve_free = !closing;
      pop = tvalid() && tready;
      push = 0;
      push_closing = 0;
      pushed = '0;

      active = (state != MODEL_IDLE);
      if (active) begin
        foreach (beat.unit_list[index]) packing.push_back(beat.unit_list[index]);
      end
      total = (beat.modulation == MOD_QAM16) ? payload_symbols / LANES :
                                               payload_symbols / (2 * LANES);
      complete = (packing.size() >= UNITS);
      final_beat = complete && (beat_count == total - 1);
      lock_lost_now = lock_lost_sf || (beat.valid && beat.lock_lost);
      start = beat.valid && beat.sf_start && !srst;
      unframed = beat.valid && !beat.framed;
      close = (state == MODEL_OPEN) &&
              (srst || beat.stop || unframed || (start && !final_beat) || (complete && full_now));
      accept = start && beat.framed && beat.locked && reserve_free && !close;

      status.overflow_event = complete && !srst &&
                              (((state == MODEL_OPEN) && full_now) || (state == MODEL_DROP));
      status.abort_event = close;
      status.sf_dropped = start && beat.framed && beat.locked && !accept;
      if (status.overflow_event) overflow_beats++;
      if (status.sf_dropped) dropped_superframes++;

      if (close) begin
        push = 1;
        push_closing = 1;
        pushed.data = '0;
        pushed.last = 1;
        pushed.user = '0;
        pushed.user[TUSER_ABORT] = 1;
        pushed.user[TUSER_LOCK_LOST] = lock_lost_now;
        closing_pushes++;
      end else if ((state == MODEL_OPEN) && complete) begin
        push = 1;
        for (int unit = 0; unit < UNITS; unit++) begin
          pushed.data[unit*UNIT_W+:UNIT_W] = packing[unit].data;
        end
        pushed.last = final_beat;
        pushed.user = '0;
        pushed.user[TAG_W-1:0] = packing[0].tag;
        pushed.user[TUSER_LOCK_LOST] = lock_lost_now;
        data_pushes++;
        if (final_beat) finished_superframes++;
      end

      if (complete) begin
        repeat (UNITS) void'(packing.pop_front());
        beat_count++;
      end
      if (active) lock_lost_sf = lock_lost_now;

      next_state = state;
      if (srst || beat.stop || unframed || final_beat) begin
        next_state = MODEL_IDLE;
      end else if (close) begin
        next_state = MODEL_DROP;
      end
      if (start) next_state = accept ? MODEL_OPEN : MODEL_IDLE;
      if (next_state == MODEL_IDLE) begin
        packing.delete();
        beat_count   = 0;
        lock_lost_sf = 0;
      end
      if (accept) begin
        packing.delete();
        beat_count   = 0;
        lock_lost_sf = beat.lock_lost;
        accepted++;
      end
      state = next_state;

      // skid buffer
      if (pop) begin
        if (skid_closing[0]) closing = 0;
        else ordinary--;
        void'(skid.pop_front());
        void'(skid_closing.pop_front());
      end
      if (push) begin
        skid.push_back(pushed);
        skid_closing.push_back(push_closing);
        if (push_closing) closing = 1;
        else ordinary++;
      end

      // pipeline ahead of the output stage, cleared by the software reset
      compact_stage = srst ? idle_beat() : prefix_stage;
      prefix_stage  = srst ? idle_beat() : incoming;
    endfunction
  endclass

endpackage
