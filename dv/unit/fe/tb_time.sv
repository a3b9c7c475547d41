`ifndef TB_ENGINES
`define TB_ENGINES 4
`endif

module tb_time;

  parameter ENGINES = `TB_ENGINES;
  localparam CHANNELS = 8 * ENGINES;
  localparam longint PERIOD_MIN = 562500;
  localparam longint PERIOD_MAX = 56250000;
  localparam longint LEAD = 64;
  localparam longint APPROACH = 300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sample_valid = 1'b0;
  logic [63:0] sample_index = 64'd0;
  logic [2:0] slot = 3'd0;
  logic meas_start = 1'b0;
  logic [63:0] meas_origin = 64'd0;
  logic [63:0] meas_index = 64'd0;
  logic meas_stop = 1'b0;
  logic global_pending = 1'b0;
  logic [31:0] global_period = 32'd0;
  logic global_applied;
  logic latch_now;
  logic [ENGINES-1:0] latch_valid = '0;
  logic [5*ENGINES-1:0] latch_channel = '0;
  logic [64*ENGINES-1:0] latch_sample_index = '0;
  logic [256*ENGINES-1:0] latch_data = '0;
  logic [16*CHANNELS-1:0] trk_status = '0;
  logic [63:0] fe_sample_index = 64'd0;
  logic [2:0] fe_slot = 3'd0;
  logic latch_epoch;
  logic [63:0] epoch_index;
  logic epoch_armed;
  logic ifm_record = 1'b0;
  logic [6:0] ifm_rec_flags = 7'd0;
  logic [383:0] ifm_rec_words = '0;
  logic m_rec_valid;
  logic m_rec_ready = 1'b1;
  logic [63:0] m_rec_data;
  logic m_rec_last;
  logic m_evt_valid;
  logic m_evt_ready = 1'b1;
  logic [63:0] m_evt_data;
  logic m_evt_last;
  logic meas_epoch;
  logic meas_dropped;
  logic meas_late;
  logic [31:0] meas_epoch_number;
  logic [15:0] meas_dropped_count;
  logic meas_running;
  logic meas_busy;
  logic pps;
  logic pps_armed;
  logic pps_fired;
  logic pps_skipped;
  logic [31:0] pps_qerr;
  logic tm_valid;
  logic [95:0] tm_time;
  logic [7:0] tm_missed;

  dm_time #(
      .ENGINES(ENGINES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .sample_valid      (sample_valid),
      .sample_index      (sample_index),
      .slot              (slot),
      .fe_sample_index   (fe_sample_index),
      .fe_slot           (fe_slot),
      .meas_start        (meas_start),
      .meas_origin       (meas_origin),
      .meas_index        (meas_index),
      .meas_stop         (meas_stop),
      .global_pending    (global_pending),
      .global_period     (global_period),
      .global_applied    (global_applied),
      .latch_now         (latch_now),
      .latch_epoch       (latch_epoch),
      .epoch_index       (epoch_index),
      .epoch_armed       (epoch_armed),
      .ifm_record        (ifm_record),
      .ifm_rec_flags     (ifm_rec_flags),
      .ifm_rec_words     (ifm_rec_words),
      .latch_valid       (latch_valid),
      .latch_channel     (latch_channel),
      .latch_sample_index(latch_sample_index),
      .latch_data        (latch_data),
      .trk_status        (trk_status),
      .m_rec_valid       (m_rec_valid),
      .m_rec_ready       (m_rec_ready),
      .m_rec_data        (m_rec_data),
      .m_rec_last        (m_rec_last),
      .m_evt_valid       (m_evt_valid),
      .m_evt_ready       (m_evt_ready),
      .m_evt_data        (m_evt_data),
      .m_evt_last        (m_evt_last),
      .meas_epoch        (meas_epoch),
      .meas_dropped      (meas_dropped),
      .meas_late         (meas_late),
      .meas_epoch_number (meas_epoch_number),
      .meas_dropped_count(meas_dropped_count),
      .meas_running      (meas_running),
      .meas_busy         (meas_busy),
      .pps_mode          (2'd0),
      .pps_time          (96'd0),
      .pps_arm           (1'b0),
      .pps_period        (32'd0),
      .pps_period_frac   (32'd0),
      .pps_width         (32'd0),
      .time_mark_sync    (1'b0),
      .pps               (pps),
      .pps_armed         (pps_armed),
      .pps_fired         (pps_fired),
      .pps_skipped       (pps_skipped),
      .pps_qerr          (pps_qerr),
      .tm_valid          (tm_valid),
      .tm_time           (tm_time),
      .tm_missed         (tm_missed)
  );

  always #1 clk = ~clk;

  // reference state
  typedef struct {
    longint index;
    int unsigned number;
    int unsigned dropped;
    int unsigned period;
    logic [255:0] data[CHANNELS];
    logic [15:0] status[CHANNELS];
    bit front;
    logic [6:0] front_flags;
    logic [383:0] front_words;
  } epoch_t;

  epoch_t accepted[$];
  bit model_running = 0;
  int start_stage = 0;
  longint start_cycle = 0;
  bit start_late = 0;
  longint start_origin = 0;
  longint next_epoch = 0;
  longint decided_index = -1;
  int unsigned active_period = 56250000;
  int unsigned epoch_number = 0;
  int unsigned dropped = 0;
  bit last_fill = 1;
  int bank_records[2];
  longint bank_epoch[2];
  bit drop_unflagged = 0;
  bit record_flag = 0;

  // expectations for the cycle after an edge
  bit want_latch_rise = 0;
  bit want_epoch = 0;
  bit want_drop = 0;
  bit want_applied = 0;
  bit want_late = 0;

  longint cycle = 0;
  int errors = 0;
  int epochs_seen = 0;
  int drops_seen = 0;
  int records_seen = 0;
  int flagged_seen = 0;
  int late_seen = 0;
  int applied_seen = 0;
  int cancelled_seen = 0;
  int stopped_in_latch_seen = 0;
  int taken_at_epoch_seen = 0;
  int front_seen = 0;
  int front_skipped = 0;
  longint decision_cycle = -100;

  // dm_ifm stand-in: RECORD at random, and new record fields at every epoch
  int record_pct = 50;
  bit front_latch = 0;
  bit front_accepted = 0;

  // record collection
  logic [63:0] beats[8];
  int beat_count = 0;
  int record_epoch = 0;
  int record_channel = 0;
  bit beat0_appeared = 0;

  // dropped-epoch event records, compared whole
  logic [63:0] event_beats[8];
  int event_beat_count = 0;
  logic [63:0] event_expected[$][8];
  int event_records_seen = 0;

  // engine stubs
  int engine_delay[ENGINES];
  int engine_sent[ENGINES];
  longint latch_rise_cycle = -100;
  bit latch_now_before = 0;
  int latch_high = 0;

  // stimulus controls, applied after the next falling edge
  int ready_mode = 0;
  bit request_start = 0;
  longint request_lead = 0;
  bit request_stop = 0;
  bit request_global = 0;
  logic [31:0] request_period = 0;
  bit request_index = 0;
  longint request_index_value = 0;

  task automatic fail(string text);
    errors++;
    if (errors < 25) $display("tb_time: FAIL cycle %0d %s", cycle, text);
  endtask

  function automatic int unsigned clamp(logic [31:0] value);
    if (value < PERIOD_MIN) return PERIOD_MIN;
    if (value > PERIOD_MAX) return PERIOD_MAX;
    return value;
  endfunction

  function automatic logic [63:0] expected_word(int w, epoch_t ep, int channel, bit flag);
    logic [255:0] d = ep.data[channel];
    logic [ 63:0] word = 64'd0;
    // front-end record after the channels of its epoch
    if (channel == CHANNELS) begin
      case (w)
        0: begin
          word[3:0] = 4'd6;
          word[9] = flag;
          word[14:10] = ep.front_flags[4:0];
          word[17:16] = ep.front_flags[6:5];
        end
        1: word = ep.index;
        default: word = ep.front_words[64*(w-2)+:64];
      endcase
      return word;
    end
    case (w)
      0: begin
        word[3:0] = 4'd1;
        word[9] = flag;
        word[10] = d[192];
        word[11] = d[193];
        word[23:16] = 8'(channel);
      end
      1: word = ep.index;
      2: word = d[63:0];
      3: word = {d[191:184], d[183:176], d[111:64]};
      4: word = {d[175:144], d[143:112]};
      5: word = {ep.status[channel], 16'(ep.dropped), 32'(ep.number)};
      6: word = {32'd0, 32'(ep.period)};
      default: word = 64'd0;
    endcase
    return word;
  endfunction

  // checks and reference, at the rising edge
  always @(posedge clk) begin
    bit decision;
    bit take;
    cycle++;

    if (!rst_n) begin
      accepted.delete();
      model_running = 0;
      start_stage = 0;
      active_period = 56250000;
      epoch_number = 0;
      dropped = 0;
      last_fill = 1;
      bank_records[0] = 0;
      bank_records[1] = 0;
      drop_unflagged = 0;
      beat_count = 0;
      record_epoch = 0;
      record_channel = 0;
      beat0_appeared = 0;
      event_beat_count = 0;
      event_expected.delete();
      want_latch_rise = 0;
      want_epoch = 0;
      want_drop = 0;
      want_applied = 0;
      want_late = 0;
      latch_rise_cycle = -100;
      for (int e = 0; e < ENGINES; e++) engine_sent[e] = 8;
    end else begin
      // outputs of this cycle against last edge's expectations
      if ((latch_now && !latch_now_before) != want_latch_rise) fail("latch_now rise");
      if (latch_now && !latch_now_before && !(sample_valid && sample_index == accepted[$].index))
        fail($sformatf(
             "latch_now not on the epoch sample (valid %0d index %0d epoch %0d)",
             sample_valid,
             sample_index,
             accepted[$].index
             ));
      if (meas_epoch != want_epoch) fail("meas_epoch");
      if (meas_dropped != want_drop) fail("meas_dropped");
      if (global_applied != want_applied) fail("global_applied");
      if (meas_late != want_late) fail("meas_late");
      if (meas_epoch && meas_epoch_number != epoch_number - 1) fail("meas_epoch_number");
      if (meas_dropped_count != 16'(dropped))
        fail($sformatf("meas_dropped_count %0d wanted %0d", meas_dropped_count, dropped));
      if (m_evt_valid && m_evt_ready) begin
        event_beats[event_beat_count] = m_evt_data;
        if (m_evt_last != (event_beat_count == 7)) fail("m_evt_last");
        event_beat_count++;
        if (event_beat_count == 8) begin
          event_beat_count = 0;
          event_records_seen++;
          if (event_expected.size() == 0) begin
            fail("event record with no dropped epoch");
          end else begin
            for (int w = 0; w < 8; w++) begin
              if (event_beats[w] !== event_expected[0][w])
                fail($sformatf(
                     "dropped-epoch record word %0d %h wanted %h",
                     w,
                     event_beats[w],
                     event_expected[0][w]
                     ));
            end
            void'(event_expected.pop_front());
          end
        end
      end
      if (latch_now) latch_high++;
      else if (latch_now_before && latch_high != 8)
        fail($sformatf("latch_now high %0d cycles", latch_high));
      if (!latch_now) latch_high = 0;
      if (latch_epoch != meas_epoch) fail("latch_epoch");
      if (epoch_armed != meas_running) fail("epoch_armed");
      if (model_running && epoch_armed && cycle > decision_cycle + 3 && epoch_index != next_epoch)
        fail($sformatf("epoch_index %0d wanted %0d", epoch_index, next_epoch));
      if (meas_epoch) begin
        front_latch = 1;
        front_accepted = latch_now && !latch_now_before;
      end
      if (latch_now && !latch_now_before) begin
        accepted[$].front = ifm_record;
        latch_rise_cycle  = cycle;
        for (int e = 0; e < ENGINES; e++) begin
          engine_delay[e] = $urandom_range(1, 6);
          engine_sent[e]  = 0;
        end
      end
      epochs_seen += meas_epoch;
      drops_seen += meas_dropped;
      late_seen += meas_late;
      applied_seen += global_applied;
      want_latch_rise = 0;
      want_epoch = 0;
      want_drop = 0;
      want_applied = 0;
      want_late = 0;

      // cases that the directed commands must reach
      if (model_running && slot == 3'd7 && sample_index + 1 == next_epoch &&
          (meas_stop || meas_start))
        cancelled_seen++;
      if (meas_stop && latch_now) stopped_in_latch_seen++;

      // start and stop
      if (meas_stop) begin
        model_running = 0;
        start_stage   = 0;
      end else if (meas_start) begin
        model_running = 0;
        start_stage = 1;
        start_cycle = cycle;
        start_origin = meas_origin;
        start_late = (meas_origin < meas_index) || (meas_origin - meas_index < LEAD);
      end else if (start_stage != 0) begin
        if (cycle == start_cycle + 3 && start_late) begin
          start_stage = 0;
          want_late   = 1;
        end else if (cycle == start_cycle + 5) begin
          start_stage = 0;
          model_running = 1;
          next_epoch = start_origin;
          epoch_number = 0;
          dropped = 0;
        end
      end

      // epoch decision in slot 7 of the sample before the epoch
      decision = model_running && slot == 3'd7 && sample_index + 1 == next_epoch && !meas_stop &&
                 !meas_start;
      take = global_pending && !global_applied &&
             (decision || (!model_running && start_stage == 0));
      if (take) begin
        if (decision) taken_at_epoch_seen++;
        want_applied  = 1;
        active_period = clamp(global_period);
      end
      if (decision) begin
        bit other;
        other = !last_fill;
        want_epoch = 1;
        epoch_number++;
        if (bank_records[other] == 0) begin
          epoch_t ep;
          ep.index   = next_epoch;
          ep.number  = epoch_number - 1;
          ep.dropped = dropped;
          ep.period  = active_period;
          for (int c = 0; c < CHANNELS; c++) ep.status[c] = trk_status[16*c+:16];
          accepted.push_back(ep);
          bank_records[other] = CHANNELS;
          bank_epoch[other] = accepted.size() - 1;
          last_fill = other;
          want_latch_rise = 1;
        end else begin
          logic [63:0] words[8];
          want_drop = 1;
          if (dropped != 65535) dropped++;
          for (int w = 0; w < 8; w++) words[w] = 64'd0;
          words[0][3:0] = 4'd4;
          words[0][23:16] = 8'h23;
          words[1] = next_epoch;
          words[2][31:0] = epoch_number - 1;
          event_expected.push_back(words);
        end
        decided_index = next_epoch;
        next_epoch += active_period;
        decision_cycle = cycle;
      end

      // record beats; a drop flags the first record whose word 0 appears after the drop pulse
      if (m_rec_valid && beat_count == 0 && !beat0_appeared) begin
        beat0_appeared = 1;
        record_flag = drop_unflagged;
        drop_unflagged = 0;
      end
      if (meas_dropped) drop_unflagged = 1;
      if (m_rec_valid && m_rec_ready) begin
        beats[beat_count] = m_rec_data;
        if (m_rec_last != (beat_count == 7)) fail("m_rec_last");
        beat_count++;
        if (beat_count == 8) begin
          bit flag;
          epoch_t ep;
          beat_count = 0;
          beat0_appeared = 0;
          records_seen++;
          flag = record_flag;
          flagged_seen += flag;
          if (record_epoch >= accepted.size()) begin
            fail("record without an epoch");
          end else begin
            ep = accepted[record_epoch];
            for (int w = 0; w < 8; w++) begin
              logic [63:0] want;
              want = expected_word(w, ep, record_channel, flag);
              if (beats[w] !== want)
                fail($sformatf(
                     "epoch %0d channel %0d word %0d %h wanted %h",
                     record_epoch,
                     record_channel,
                     w,
                     beats[w],
                     want
                     ));
            end
          end
          if (record_channel == CHANNELS) front_seen++;
          record_channel++;
          if (record_channel == CHANNELS && !ep.front) begin
            front_skipped++;
            record_channel++;
          end
          if (record_channel > CHANNELS) begin
            record_channel = 0;
            for (int b = 0; b < 2; b++)
            if (bank_records[b] != 0 && bank_epoch[b] == record_epoch) bank_records[b] = 0;
            record_epoch++;
          end
        end
      end
    end
    latch_now_before = latch_now;
  end

  // engine beats, sample bus and stimulus after the edge
  always @(negedge clk) begin
    latch_valid = '0;
    for (int e = 0; e < ENGINES; e++) begin
      if (engine_sent[e] < 8 && cycle >= latch_rise_cycle + engine_delay[e] + engine_sent[e] &&
          $urandom_range(
              0, 3
          ) != 0) begin
        int channel;
        logic [255:0] d;
        channel = 8 * e + engine_sent[e];
        for (int k = 0; k < 8; k++) d[32*k+:32] = $urandom;
        latch_valid[e] = 1'b1;
        latch_channel[5*e+:5] = 5'(channel);
        latch_sample_index[64*e+:64] = accepted[$].index;
        latch_data[256*e+:256] = d;
        accepted[$].data[channel] = d;
        engine_sent[e]++;
      end
    end
    for (int k = 0; k < CHANNELS / 2; k++) trk_status[32*k+:32] = $urandom;
    ifm_record = (int'($urandom_range(99, 0)) < record_pct);
    if (front_latch) begin
      // the fields of the epoch sample, from the cycle after latch_epoch
      ifm_rec_flags = 7'($urandom);
      if (ifm_rec_flags[6:5] == 2'd3) ifm_rec_flags[6:5] = 2'd2;
      for (int k = 0; k < 12; k++) ifm_rec_words[32*k+:32] = $urandom;
      if (front_accepted) begin
        accepted[$].front_flags = ifm_rec_flags;
        accepted[$].front_words = ifm_rec_words;
      end
      front_latch = 0;
    end
    case (ready_mode)
      0: m_rec_ready = 1'b1;
      1: m_rec_ready = ($urandom_range(0, 1) == 0);
      default: m_rec_ready = 1'b0;
    endcase
    if (global_applied) global_pending = 1'b0;
    if (request_global) begin
      global_pending = 1'b1;
      global_period  = request_period;
      request_global = 0;
    end
    meas_start = 1'b0;
    meas_stop = 1'b0;

    // capture bus, any distance ahead of the sample bus, for the PPS only
    fe_slot = fe_slot + 1'b1;
    if (fe_slot == 3'd0) fe_sample_index = fe_sample_index + 64'd1;

    // sample bus, fast-forwarded between epochs
    sample_valid = 1'b0;
    slot = slot + 1'b1;
    if (slot == 3'd0) begin
      longint next;
      next = sample_index + 1;
      if (model_running && next != decided_index && next_epoch - next > APPROACH)
        next = next_epoch - APPROACH;
      if (request_index) next = request_index_value;
      request_index = 0;
      sample_index  = next;
      sample_valid  = 1'b1;
    end
    if (request_start) begin
      meas_start = 1'b1;
      meas_index = sample_index;
      meas_origin = sample_index + request_lead;
      request_start = 0;
    end
    if (request_stop) begin
      meas_stop = 1'b1;
      request_stop = 0;
    end
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > 400000) begin
      $display("tb_time: FAIL watchdog at cycle %0d", cycle);
      $error("tb_time watchdog");
      $finish;
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // commands are driven after an edge, as registered outputs are
  task automatic start(longint lead);
    @(posedge clk);
    request_lead  = lead;
    request_start = 1;
    @(posedge clk);
  endtask

  task automatic stop();
    @(posedge clk);
    request_stop = 1;
    @(posedge clk);
  endtask

  task automatic set_global(logic [31:0] period);
    @(posedge clk);
    request_period = period;
    request_global = 1;
    @(posedge clk);
  endtask

  // returns after the edge that ends slot 6 of the sample before an epoch, so a
  // request made now is driven in the decision cycle
  task automatic before_decision();
    do @(posedge clk); while (!(model_running && slot == 3'd6 && sample_index + 1 == next_epoch));
  endtask

  task automatic wait_epochs(int n);
    int target = epochs_seen + n;
    while (epochs_seen < target) @(posedge clk);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    sample_index = 64'd5000;
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(20);

    // global settings apply at once while stopped, clamped
    set_global(32'd1000);
    wait_cycles(10);

    // a start one sample short of the lead is refused
    start(LEAD - 1);
    wait_cycles(40);
    if (meas_running) fail("late start left epochs running");

    // epochs at the minimum period from the shortest lead, then a clamped long period
    start(LEAD);
    wait_epochs(3);
    set_global(32'hffffffff);
    wait_epochs(2);
    set_global(32'd700001);
    wait_epochs(2);

    // backpressure over several epochs: two banks fill, the rest are dropped; the
    // dropped count is preset near its limit, which a test cannot reach otherwise
    @(negedge clk);
    dut.meas_dropped_count = 16'hfffe;
    dropped = 65534;
    ready_mode = 2;
    wait_epochs(5);
    ready_mode = 1;
    wait_epochs(4);
    ready_mode = 0;
    wait_epochs(2);
    stop();
    wait_cycles(3000);
    if (meas_busy) fail("busy after stop and drain");

    // epochs whose sample index crosses 2^32, started well ahead
    @(posedge clk);
    request_index_value = 64'h0000_0000_ffff_0000 - 3 * 562500;
    request_index = 1;
    wait_cycles(10);
    set_global(32'd562500);
    wait_cycles(20);
    start(LEAD + 5 + $urandom_range(0, 3000));
    wait_epochs(5);

    // commands that meet an epoch decision: a global apply is taken there, a
    // restart and a stop cancel the epoch, and a stop one cycle later leaves
    // the latch and its records to complete
    before_decision();
    request_period = 32'd600000;
    request_global = 1;
    wait_epochs(2);
    before_decision();
    request_lead  = 200;
    request_start = 1;
    wait_epochs(2);
    before_decision();
    request_stop = 1;
    wait_cycles(3000);
    start(LEAD + 7);
    wait_epochs(1);
    before_decision();
    @(posedge clk);
    request_stop = 1;
    wait_cycles(3000);
    start(LEAD + 9);
    wait_epochs(2);

    // reset in mid-record, then a start right after it
    ready_mode = 1;
    wait_epochs(1);
    wait_cycles(40);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    ready_mode = 0;
    start(LEAD + 10);
    wait_epochs(3);
    stop();
    wait_cycles(3000);

    if (beat_count != 0 || record_epoch != accepted.size()) fail("records missing at the end");
    if (event_beat_count != 0 || event_expected.size() != 0)
      fail("dropped-epoch records missing at the end");
    if (event_records_seen != drops_seen)
      fail($sformatf("%0d dropped-epoch records for %0d drops", event_records_seen, drops_seen));
    if (cancelled_seen != 2 || stopped_in_latch_seen < 1 || taken_at_epoch_seen < 3)
      fail($sformatf(
           "directed cases missed: %0d cancelled, %0d stopped in a latch, %0d taken at an epoch",
           cancelled_seen,
           stopped_in_latch_seen,
           taken_at_epoch_seen
           ));
    if (front_seen < 3 || front_skipped < 3)
      fail($sformatf("front-end records: %0d written, %0d banks without", front_seen, front_skipped
           ));
    if (epochs_seen < 20 || drops_seen < 2 || flagged_seen < 1 || late_seen != 1 ||
        applied_seen != 5 || records_seen < 12 * CHANNELS)
      fail($sformatf(
           "too little activity: %0d epochs, %0d drops, %0d flagged, %0d late, %0d applied, %0d records",
           epochs_seen,
           drops_seen,
           flagged_seen,
           late_seen,
           applied_seen,
           records_seen
           ));
    $display(
        "tb_time: %0d epochs, %0d dropped, %0d records (%0d front end, %0d banks without), %0d event records, %0d errors",
        epochs_seen, drops_seen, records_seen, front_seen, front_skipped, event_records_seen,
        errors);
    if (errors == 0) $display("TEST PASSED");
    if (errors != 0) $error("tb_time failed");
    $finish;
  end

endmodule
