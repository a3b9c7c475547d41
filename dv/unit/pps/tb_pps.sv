module tb_pps;

  localparam int HALF_PERIOD = 1000;
  localparam int GUARD = 60;
  localparam longint LEAD = 16;
  localparam int MARK_GAP = 16;
  localparam logic [1:0] MODE_OFF = 2'd0;
  localparam logic [1:0] MODE_FREE = 2'd1;
  localparam logic [1:0] MODE_STEERED = 2'd2;
  localparam logic [1:0] MODE_MARK = 2'd3;
  localparam int KIND_FIRE = 0;
  localparam int KIND_SKIP = 1;
  localparam int SOURCES = 3;
  localparam int SOURCE_PPS = 0;
  localparam int SOURCE_MARK = 1;
  localparam int SOURCE_DROP = 2;
  localparam int QUEUE_DEPTH = 2;
  localparam int LOST_MAX = 65535;
  localparam longint EPOCH_PERIOD = 562500;
  localparam longint APPROACH = 40;
  localparam longint WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sample_valid = 1'b0;
  logic meas_start = 1'b0;
  logic [63:0] meas_origin = 64'd0;
  logic [63:0] meas_index = 64'd0;
  logic meas_stop = 1'b0;
  logic global_pending = 1'b0;
  logic [31:0] global_period = 32'd0;
  logic latch_valid = 1'b0;
  logic [4:0] latch_channel = 5'd0;
  logic [63:0] latch_sample_index = 64'd0;
  logic [255:0] latch_data = 256'd0;
  logic m_rec_ready = 1'b1;
  logic [63:0] sample_index = 64'd0;
  logic [2:0] slot = 3'd0;
  logic global_applied;
  logic latch_now;
  logic m_rec_valid;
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
  logic [1:0] pps_mode = 2'd0;
  logic [95:0] pps_time = 96'd0;
  logic pps_arm = 1'b0;
  logic [31:0] pps_period = 32'd0;
  logic [31:0] pps_period_frac = 32'd0;
  logic [31:0] pps_width = 32'd0;
  logic time_mark = 1'b0;
  logic time_mark_sync;
  logic pps;
  logic pps_armed;
  logic pps_fired;
  logic pps_skipped;
  logic [31:0] pps_qerr;
  logic tm_valid;
  logic [95:0] tm_time;
  logic [7:0] tm_missed;

  dm_sync2 u_time_mark_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (time_mark),
      .q    (time_mark_sync)
  );

  dm_time #(
      .ENGINES(1)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .sample_valid      (sample_valid),
      .sample_index      (sample_index),
      .slot              (slot),
      .fe_sample_index   (sample_index),
      .fe_slot           (slot),
      .meas_start        (meas_start),
      .meas_origin       (meas_origin),
      .meas_index        (meas_index),
      .meas_stop         (meas_stop),
      .global_pending    (global_pending),
      .global_period     (global_period),
      .global_applied    (global_applied),
      .latch_now         (latch_now),
      .latch_epoch       (),
      .epoch_index       (),
      .epoch_armed       (),
      .ifm_record        (1'b0),
      .ifm_rec_flags     (7'd0),
      .ifm_rec_words     (384'd0),
      .latch_valid       (latch_valid),
      .latch_channel     (latch_channel),
      .latch_sample_index(latch_sample_index),
      .latch_data        (latch_data),
      .trk_status        (128'd0),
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
      .pps_mode          (pps_mode),
      .pps_time          (pps_time),
      .pps_arm           (pps_arm),
      .pps_period        (pps_period),
      .pps_period_frac   (pps_period_frac),
      .pps_width         (pps_width),
      .time_mark_sync    (time_mark_sync),
      .pps               (pps),
      .pps_armed         (pps_armed),
      .pps_fired         (pps_fired),
      .pps_skipped       (pps_skipped),
      .pps_qerr          (pps_qerr),
      .tm_valid          (tm_valid),
      .tm_time           (tm_time),
      .tm_missed         (tm_missed)
  );

  always #(HALF_PERIOD) clk = ~clk;

  // reference model of the interface and unit rules
  typedef struct {
    int kind;
    longint cycle;
    longint due;
    longint start;
    logic [95:0] time_value;
    logic [66:0] edge_position;
    logic [31:0] qerr;
    int owner;
    bit series;
  } edge_t;

  typedef struct {
    logic [63:0] words[8];
    string what;
  } record_t;

  typedef struct {
    logic [95:0] time_value;
    longint decided;
  } report_t;

  typedef struct {
    longint cycle;
    int amount;
  } lost_add_t;

  typedef struct {
    longint pin_cycle;
    real true_time;
    logic [66:0] position;
  } mark_t;

  edge_t edges[$];
  mark_t marks[$];

  longint cycle = 0;
  int errors = 0;
  logic [66:0] bus_position = 67'd0;
  logic [66:0] position_of_cycle;
  bit ready_random = 0;

  logic [1:0] mode_before = 2'd0;
  int owner = 0;
  bit owner_steered = 0;
  bit series_active = 0;
  logic [95:0] series_time;
  logic [95:0] series_period;
  bit restart_pending = 0;
  longint restart_cycle = -1;
  report_t backlog[$];
  lost_add_t lost_adds[$];
  longint pps_until = 0;
  logic [31:0] width_before = 32'd0;
  bit armed_expected = 0;
  logic [31:0] qerr_expected = 32'd0;
  logic [95:0] stamp_expected = 96'd0;
  int missed_expected = 0;
  longint stored_rise = -1;
  longint mark_valid_cycle[$];
  logic [95:0] mark_valid_stamp[$];

  // event writer: a queue per source, served round robin by whole records
  record_t source_queue[SOURCES][$];
  int lost_count[SOURCES];
  bit lost_flag[SOURCES];
  int lost_total[SOURCES];
  bit writer_valid = 0;
  int writer_beat = 0;
  int writer_source = 0;
  int last_served = SOURCE_DROP;
  record_t writer_record;

  // measurement epochs, with banks that are never drained while epochs run
  bit epochs_running = 0;
  bit start_checking = 0;
  longint start_cycle = 0;
  longint start_origin = 0;
  longint next_epoch = 0;
  longint decided_epoch = -1;
  int unsigned epoch_number = 0;
  int banks_used = 0;
  bit want_epoch = 0;
  bit want_drop = 0;
  record_t drop_record;
  bit fast_forward = 0;
  longint latch_index;
  int latch_sent = 8;
  longint latch_rise = 0;
  bit latch_now_before = 0;

  // coverage of the cases the stimulus must reach
  int fired_count = 0;
  int skipped_count = 0;
  int tie_fired = 0;
  int lead_fired[3];
  int lead_skipped[3];
  int past_skipped = 0;
  int replaced_count = 0;
  int kept_at_replace = 0;
  int series_fired = 0;
  int stamped_slot[8];
  int marks_missed = 0;
  int records_checked = 0;
  int records_of[SOURCES];
  int lost_flagged[SOURCES];
  int backlog_peak = 0;
  int reports_after_fire = 0;
  int backlog_dropped = 0;
  int series_fired_since_arm = 0;
  int carry_fired = 0;
  int wrap_fired = 0;
  int wrap_skipped = 0;
  int before_carry = 0;
  real worst_stamp_error = 0.0;

  task automatic fail(string text);
    errors++;
    if (errors < 30) $display("tb_pps: FAIL cycle %0d %s", cycle, text);
  endtask

  // firing edge in eighths, round(8 T) with ties up, and T - edge / 8 in 2^-32 sample
  function automatic logic [66:0] edge_of(logic [95:0] time_value);
    logic [127:0] scaled;
    scaled = ({32'd0, time_value} << 3) + (128'd1 << 31);
    return scaled[98:32];
  endfunction

  function automatic logic [31:0] qerr_of(logic [95:0] time_value);
    logic [127:0] difference;
    difference = {32'd0, time_value} - ({61'd0, edge_of(time_value)} << 29);
    return difference[31:0];
  endfunction

  function automatic logic [95:0] period_of(logic [31:0] period, logic [31:0] fraction);
    if (period < 32'd16) return {32'd0, 32'd16, 32'd0};
    return {32'd0, period, fraction};
  endfunction

  // an edge starts its check in cycle a with the position of that cycle
  // late when the edge is less than LEAD positions ahead, modulo 2^67 and signed
  task automatic start_edge(longint start, logic [66:0] reference, logic [95:0] time_value,
                            bit series);
    edge_t item;
    logic [66:0] ahead;
    bit late;
    item.start = start;
    item.time_value = time_value;
    item.edge_position = edge_of(time_value);
    item.qerr = qerr_of(time_value);
    item.owner = owner;
    item.series = series;
    ahead = item.edge_position - reference;
    late = ahead[66] || ahead < 67'(LEAD);
    if (series && late) begin
      // a late edge of a series joins the backlog, and the next edge follows eight cycles on
      report_t report;
      report.time_value = time_value;
      report.decided = start + 4;
      backlog.push_back(report);
      restart_pending = 1;
      restart_cycle = start + 8;
      return;
    end
    if (late) begin
      item.kind  = KIND_SKIP;
      item.cycle = start + 5;
      item.due   = item.cycle;
    end else begin
      item.kind  = KIND_FIRE;
      item.cycle = start + longint'(item.edge_position - 67'd2 - reference);
      item.due   = item.cycle - 2;
    end
    edges.push_back(item);
  endtask

  function automatic record_t empty_record(logic [7:0] code, string what);
    record_t record;
    for (int w = 0; w < 8; w++) record.words[w] = 64'd0;
    record.words[0][3:0] = 4'd4;
    record.words[0][23:16] = code;
    record.what = what;
    return record;
  endfunction

  function automatic record_t pps_record(edge_t item, logic [63:0] skip_index);
    record_t record;
    if (item.kind == KIND_FIRE) begin
      record = empty_record(8'h20, "fired");
      record.words[1] = item.edge_position[66:3];
      record.words[3][63:32] = item.qerr;
      record.words[4][2:0] = item.edge_position[2:0];
    end else begin
      record = empty_record(8'h21, "skipped");
      record.words[1] = skip_index;
    end
    record.words[2] = item.time_value[95:32];
    record.words[3][31:0] = item.time_value[31:0];
    return record;
  endfunction

  // a pulse enters its queue when the queue held fewer than two records in that cycle
  task automatic offer(int source, record_t record, int size_now);
    if (size_now < QUEUE_DEPTH) begin
      record.words[0][9] = lost_flag[source];
      record.words[7][15:0] = 16'(lost_count[source]);
      lost_flag[source] = 0;
      source_queue[source].push_back(record);
    end else begin
      lost_total[source]++;
      lost_flag[source] = 1;
      if (lost_count[source] != LOST_MAX) lost_count[source]++;
    end
  endtask

  // checks of cycle t's outputs, then cycle t's inputs into the model
  always @(posedge clk) begin
    bit want_fired;
    bit want_skipped;
    bit want_mark;
    bit mode_change;
    bit arm;
    bit decision;
    int size_now[SOURCES];
    bit pushed[SOURCES];
    record_t pushed_record[SOURCES];
    position_of_cycle = {sample_index, slot};

    if (!rst_n) begin
      edges.delete();
      mark_valid_cycle.delete();
      mark_valid_stamp.delete();
      for (int s = 0; s < SOURCES; s++) begin
        source_queue[s].delete();
        lost_count[s] = 0;
        lost_flag[s]  = 0;
      end
      writer_valid = 0;
      writer_beat = 0;
      last_served = SOURCE_DROP;
      mode_before = 2'd0;
      series_active = 0;
      restart_pending = 0;
      backlog.delete();
      lost_adds.delete();
      if (pps_until > cycle + 1) pps_until = cycle + 1;
      armed_expected = 0;
      qerr_expected = 32'd0;
      stamp_expected = 96'd0;
      missed_expected = 0;
      stored_rise = -1;
      epochs_running = 0;
      start_checking = 0;
      banks_used = 0;
      want_epoch = 0;
      want_drop = 0;
      latch_sent = 8;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        size_now[s] = source_queue[s].size();
        pushed[s]   = 0;
      end

      want_fired   = 0;
      want_skipped = 0;
      for (int k = edges.size() - 1; k >= 0; k--) begin
        if (edges[k].cycle == cycle) begin
          edge_t item;
          item = edges[k];
          edges.delete(k);
          if (item.kind == KIND_FIRE) begin
            want_fired = 1;
            qerr_expected = item.qerr;
            pps_until = cycle + 8 * ((width_before == 0) ? 1 : longint'(width_before));
            fired_count++;
            if (item.qerr == 32'hf000_0000) tie_fired++;
            if (item.edge_position[66:35] == 32'd1) carry_fired++;
            else before_carry++;
          end else begin
            want_skipped = 1;
            skipped_count++;
          end
          pushed[SOURCE_PPS] = 1;
          pushed_record[SOURCE_PPS] = pps_record(item, sample_index);
          if (item.owner == owner) begin
            armed_expected = 0;
            if (item.series && series_active) begin
              restart_pending = 1;
              restart_cycle   = cycle + 3;
              if (item.kind == KIND_FIRE) begin
                series_fired++;
                series_fired_since_arm++;
              end
            end
          end
          if (item.kind == KIND_SKIP && !item.series && series_active &&
              series_fired_since_arm != 0) begin
            reports_after_fire++;
          end
        end
      end

      if (pps_fired !== want_fired)
        fail($sformatf("pps_fired %b wanted %b", pps_fired, want_fired));
      if (pps_skipped !== want_skipped)
        fail($sformatf("pps_skipped %b wanted %b", pps_skipped, want_skipped));
      if (pps !== (cycle < pps_until)) fail($sformatf("pps %b wanted %b", pps, cycle < pps_until));
      if (pps_qerr !== qerr_expected)
        fail($sformatf("pps_qerr %h wanted %h", pps_qerr, qerr_expected));
      if (pps_armed !== armed_expected)
        fail($sformatf("pps_armed %b wanted %b", pps_armed, armed_expected));

      want_mark = 0;
      if (mark_valid_cycle.size() != 0 && mark_valid_cycle[0] == cycle) begin
        want_mark = 1;
        stamp_expected = mark_valid_stamp[0];
        void'(mark_valid_cycle.pop_front());
        void'(mark_valid_stamp.pop_front());
        pushed[SOURCE_MARK] = 1;
        pushed_record[SOURCE_MARK] = empty_record(8'h22, "time mark");
        pushed_record[SOURCE_MARK].words[1] = stamp_expected[95:32];
        pushed_record[SOURCE_MARK].words[2] = stamp_expected[95:32];
        pushed_record[SOURCE_MARK].words[3][31:0] = stamp_expected[31:0];
      end
      if (tm_valid !== want_mark) fail($sformatf("tm_valid %b wanted %b", tm_valid, want_mark));
      if (tm_time !== stamp_expected)
        fail($sformatf("tm_time %h wanted %h", tm_time, stamp_expected));
      if (tm_missed !== 8'(missed_expected))
        fail($sformatf("tm_missed %0d wanted %0d", tm_missed, missed_expected));

      // epoch pulses decided in the cycle before
      if (meas_epoch !== want_epoch)
        fail($sformatf("meas_epoch %b wanted %b", meas_epoch, want_epoch));
      if (meas_dropped !== want_drop)
        fail($sformatf("meas_dropped %b wanted %b", meas_dropped, want_drop));
      if (want_drop) begin
        pushed[SOURCE_DROP] = 1;
        pushed_record[SOURCE_DROP] = drop_record;
      end
      want_epoch = 0;
      want_drop  = 0;

      // event port, beat by beat
      if (m_evt_valid !== writer_valid) begin
        fail($sformatf("m_evt_valid %b wanted %b", m_evt_valid, writer_valid));
      end else if (writer_valid) begin
        if (m_evt_data !== writer_record.words[writer_beat])
          fail($sformatf(
               "%s record word %0d %h wanted %h",
               writer_record.what,
               writer_beat,
               m_evt_data,
               writer_record.words[writer_beat]
               ));
        if (m_evt_last !== (writer_beat == 7)) fail("m_evt_last");
        if (m_evt_ready && writer_beat == 7) begin
          records_checked++;
          records_of[writer_source]++;
          if (writer_record.words[0][9]) lost_flagged[writer_source]++;
        end
      end

      // writer step at the end of the cycle
      if (!writer_valid || m_evt_ready) begin
        if (writer_valid && writer_beat < 7) begin
          writer_beat++;
          if (writer_beat == 7) void'(source_queue[writer_source].pop_front());
        end else begin
          int chosen;
          chosen = -1;
          for (int k = 1; k <= SOURCES; k++) begin
            int s;
            s = (last_served + k) % SOURCES;
            if (chosen < 0 && size_now[s] != 0) chosen = s;
          end
          writer_valid = (chosen >= 0);
          if (chosen >= 0) begin
            writer_beat   = 0;
            writer_source = chosen;
            last_served   = chosen;
            writer_record = source_queue[chosen][0];
          end
        end
      end
      for (int s = 0; s < SOURCES; s++) begin
        if (pushed[s]) offer(s, pushed_record[s], size_now[s]);
      end
      // skip reports dropped with their series count as lost after the cycle's own pulse
      if (lost_adds.size() != 0 && lost_adds[0].cycle == cycle) begin
        lost_add_t add;
        add = lost_adds.pop_front();
        lost_total[SOURCE_PPS] += add.amount;
        lost_flag[SOURCE_PPS] = 1;
        lost_count[SOURCE_PPS] += add.amount;
        if (lost_count[SOURCE_PPS] > LOST_MAX) lost_count[SOURCE_PPS] = LOST_MAX;
      end

      // inputs of this cycle
      mode_change = (pps_mode != mode_before);
      arm = pps_arm && (pps_mode == MODE_FREE || pps_mode == MODE_STEERED);

      // the oldest skip report goes to an empty queue, clear of a firing edge
      if (backlog.size() != 0 && backlog[0].decided <= cycle && size_now[SOURCE_PPS] == 0 &&
          !want_fired && !want_skipped && !arm && !mode_change) begin
        bit due_near;
        due_near = 0;
        foreach (edges[k]) begin
          if (edges[k].kind == KIND_FIRE && (edges[k].due == cycle || edges[k].due == cycle - 1))
            due_near = 1;
        end
        if (!due_near) begin
          edge_t item;
          report_t report;
          report = backlog.pop_front();
          item.kind = KIND_SKIP;
          item.cycle = cycle + 1;
          item.due = item.cycle;
          item.start = cycle;
          item.time_value = report.time_value;
          item.edge_position = edge_of(report.time_value);
          item.qerr = qerr_of(report.time_value);
          item.owner = owner;
          item.series = 0;
          edges.push_back(item);
        end
      end

      // a new command or mode change drops the backlog, counted as lost a cycle later
      if (arm || mode_change) begin
        int dropped;
        dropped = 0;
        foreach (backlog[k]) begin
          if (backlog[k].decided < cycle) dropped++;
        end
        backlog.delete();
        if (dropped != 0) begin
          lost_add_t add;
          add.cycle = cycle + 1;
          add.amount = dropped;
          lost_adds.push_back(add);
          backlog_dropped += dropped;
        end
      end
      if (mode_change) begin
        edges.delete();
        series_active   = 0;
        restart_pending = 0;
        armed_expected  = 0;
        if (pps_until > cycle + 1) pps_until = cycle + 1;
      end
      if (arm) begin
        for (int k = edges.size() - 1; k >= 0; k--) begin
          if (edges[k].kind == KIND_SKIP || edges[k].due > cycle) begin
            edges.delete(k);
            replaced_count++;
          end else begin
            kept_at_replace++;
          end
        end
        owner++;
        owner_steered = (pps_mode == MODE_STEERED);
        armed_expected = owner_steered;
        series_active = (pps_mode == MODE_FREE);
        series_time = pps_time;
        series_period = period_of(pps_period, pps_period_frac);
        series_fired_since_arm = 0;
        restart_pending = 0;
        start_edge(cycle, position_of_cycle, pps_time, series_active);
      end else if (restart_pending && cycle >= restart_cycle && !mode_change) begin
        restart_pending = 0;
        series_time = series_time + series_period;
        start_edge(cycle, position_of_cycle, series_time, 1);
      end
      if (backlog.size() > backlog_peak) backlog_peak = backlog.size();
      mode_before  = pps_mode;
      width_before = pps_width;

      // time marks seen by the synchronizer in this cycle
      if (marks.size() != 0 && marks[0].pin_cycle + 2 == cycle) begin
        mark_t mark;
        mark = marks.pop_front();
        if (pps_mode == MODE_MARK) begin
          if (stored_rise < 0 || cycle - stored_rise >= MARK_GAP) begin
            logic [66:0] stamp;
            real error;
            stored_rise = cycle;
            // first clock edge at or after the mark
            stamp = mark.position + 67'd3;
            error = real'(stamp) / 8.0 - mark.true_time;
            if (error < 0.0 || error >= 0.125)
              fail($sformatf("stamp %0d is %f samples from the mark", stamp, error));
            if (error > worst_stamp_error) worst_stamp_error = error;
            stamped_slot[stamp[2:0]]++;
            mark_valid_cycle.push_back(cycle + 2);
            mark_valid_stamp.push_back({stamp, 29'd0});
          end else begin
            marks_missed++;
            if (missed_expected != 255) missed_expected++;
          end
        end
      end

      // measurement start, stop and epoch decisions
      if (meas_stop) begin
        epochs_running = 0;
        start_checking = 0;
      end else if (meas_start) begin
        epochs_running = 0;
        start_checking = 1;
        start_cycle = cycle;
        start_origin = meas_origin;
      end else if (start_checking && cycle == start_cycle + 6) begin
        start_checking = 0;
        epochs_running = 1;
        next_epoch = start_origin;
        epoch_number = 0;
      end
      decision = epochs_running && slot == 3'd7 && sample_index + 1 == next_epoch && !meas_stop &&
                 !meas_start;
      if (decision) begin
        want_epoch = 1;
        if (banks_used < 2) begin
          banks_used++;
        end else begin
          want_drop = 1;
          drop_record = empty_record(8'h23, "epoch dropped");
          drop_record.words[1] = next_epoch;
          drop_record.words[2][31:0] = epoch_number;
        end
        decided_epoch = next_epoch;
        epoch_number++;
        next_epoch += EPOCH_PERIOD;
      end
    end

    cycle++;
    if (cycle > WATCHDOG) begin
      $display("tb_pps: FAIL watchdog at cycle %0d", cycle);
      $error("tb_pps watchdog");
      $finish;
    end
  end

  // sample bus, advanced one slot per cycle and fast-forwarded between epochs on request
  always @(negedge clk) begin
    if (fast_forward && epochs_running && bus_position[2:0] == 3'd0 &&
        bus_position[66:3] != decided_epoch && next_epoch - longint'(bus_position[66:3]) > APPROACH)
      bus_position = {next_epoch - APPROACH, 3'd0};
    {sample_index, slot} = bus_position;
    sample_valid = (slot == 3'd0);
    bus_position = bus_position + 67'd1;
  end

  // one engine of latch records after each accepted epoch
  always @(negedge clk) begin
    latch_valid = 1'b0;
    if (!rst_n) begin
      latch_sent = 8;
    end else begin
      if (latch_now && !latch_now_before) begin
        latch_sent  = 0;
        latch_rise  = cycle;
        latch_index = decided_epoch;
      end
      if (latch_sent < 8 && cycle >= latch_rise + 2) begin
        latch_valid = 1'b1;
        latch_channel = 5'(latch_sent);
        latch_sample_index = latch_index;
        latch_data = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
        latch_sent++;
      end
    end
    latch_now_before = latch_now;
    if (global_applied) global_pending = 1'b0;
  end

  // random backpressure on the event port
  always @(negedge clk) begin
    if (ready_random) m_evt_ready = ($urandom_range(0, 3) != 0);
  end

  // stimulus is driven after the falling edge, so it belongs to that cycle
  task automatic next_cycle();
    @(negedge clk);
    #1;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) next_cycle();
    pps_arm = 1'b0;
  endtask

  // arm with a time whose edge is lead eighths after the handshake edge
  task automatic arm_at_lead(longint lead, logic [28:0] fraction);
    logic [66:0] target;
    next_cycle();
    target   = {sample_index, slot} + 67'(lead);
    pps_time = {target, 29'd0} + {67'd0, fraction} - 96'h1000_0000;
    if (fraction == 29'd0) pps_time = {target, 29'd0};
    pps_arm = 1'b1;
    next_cycle();
    pps_arm = 1'b0;
  endtask

  task automatic arm_time(logic [95:0] time_value);
    next_cycle();
    pps_time = time_value;
    pps_arm  = 1'b1;
    next_cycle();
    pps_arm = 1'b0;
  endtask

  task automatic set_mode(logic [1:0] mode);
    next_cycle();
    pps_mode = mode;
  endtask

  function automatic logic [28:0] random_fraction();
    return 29'($urandom);
  endfunction

  // the pin rises offset time units into cycle pin_cycle
  task automatic mark_pulse(longint pin_cycle, int offset, int high_cycles);
    mark_t mark;
    while (cycle < pin_cycle - 1) next_cycle();
    mark.position = {sample_index, slot} + 67'd1;
    @(posedge clk);
    #(offset);
    time_mark = 1'b1;
    mark.pin_cycle = pin_cycle;
    mark.true_time = (real'(mark.position) + 2.0 + real'(offset) / real'(2 * HALF_PERIOD)) / 8.0;
    marks.push_back(mark);
    repeat (high_cycles) @(posedge clk);
    #(GUARD);
    time_mark = 1'b0;
  endtask

  task automatic drain();
    wait_cycles(200);
    for (int s = 0; s < SOURCES; s++) begin
      if (source_queue[s].size() != 0)
        fail($sformatf("%0d records of source %0d not written", source_queue[s].size(), s));
    end
    if (writer_valid) fail("event record still in progress");
  endtask

  function automatic logic [95:0] past_time();
    return {{sample_index, slot} - 67'($urandom_range(100, 5000)), 29'($urandom)};
  endfunction

  // about 16 million samples behind the bus, which a series needs hours to catch up
  function automatic logic [95:0] far_past_time();
    return {{sample_index, slot} - (67'd1 << 30), 29'($urandom)};
  endfunction

  // measurement epochs at the shortest period, with the record port held so that
  // both banks stay full and every epoch from the third on is dropped
  task automatic start_epochs();
    next_cycle();
    global_period = 32'(EPOCH_PERIOD);
    global_pending = 1'b1;
    m_rec_ready = 1'b0;
    wait_cycles(4);
    meas_index  = sample_index;
    meas_origin = sample_index + 64'd200;
    meas_start  = 1'b1;
    next_cycle();
    meas_start   = 1'b0;
    fast_forward = 1;
  endtask

  task automatic stop_epochs();
    next_cycle();
    meas_stop = 1'b1;
    next_cycle();
    meas_stop = 1'b0;
    fast_forward = 0;
    m_rec_ready = 1'b1;
    wait_cycles(1000);
    if (meas_busy) fail("measurement banks not drained after the stop");
    banks_used = 0;
  endtask

  task automatic wait_epochs(int count);
    int unsigned target;
    target = epoch_number + count;
    while (epoch_number < target) next_cycle();
  endtask

  task automatic marks_apart(int count, int spacing);
    longint at;
    at = cycle + 30;
    for (int k = 0; k < count; k++) begin
      mark_pulse(at, $urandom_range(GUARD, 2 * HALF_PERIOD - GUARD), 2);
      at = at + spacing;
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // time base just below the 2^32 carry of the sample index
    bus_position = {64'h0000_0000_ffff_fe00, 3'd0};
    pps_mode = MODE_STEERED;
    pps_width = 32'd2;
    wait_cycles(4);

    // an arm in the first cycle after reset, under the mode seen in that cycle
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    pps_time = {{sample_index, slot} + 67'd40, 29'h0123_4567};
    pps_arm  = 1'b1;
    next_cycle();
    pps_arm = 1'b0;
    wait_cycles(80);

    // leads of K - 1, K and K + 1 from the handshake edge
    for (int round = 0; round < 6; round++) begin
      for (int lead = 15; lead <= 17; lead++) begin
        int fired_before;
        fired_before = fired_count;
        arm_at_lead(lead, (round % 2 == 0) ? 29'd0 : random_fraction());
        wait_cycles(40);
        if (fired_count != fired_before) lead_fired[lead-15]++;
        else lead_skipped[lead-15]++;
      end
    end

    // random steered commands across the carry, ties among them
    for (int k = 0; k < 40; k++) begin
      logic [66:0] target;
      logic [28:0] fraction;
      int lead;
      pps_width = $urandom_range(0, 3);
      lead = $urandom_range(18, 600);
      target = {sample_index, slot} + 67'(lead);
      fraction = (k % 4 == 0) ? 29'h1000_0000 : random_fraction();
      arm_time({target - 67'd1, 29'd0} + {67'd0, fraction});
      wait_cycles(lead + $urandom_range(5, 80));
    end
    wait_cycles(700);

    // commands whose time has passed
    for (int k = 0; k < 4; k++) begin
      int skipped_before;
      skipped_before = skipped_count;
      arm_time({{sample_index, slot} - 67'($urandom_range(1, 5000)), 29'($urandom)});
      wait_cycles(30);
      if (skipped_count != skipped_before) past_skipped++;
    end

    // replacement in the check, before the due cycle, and at it
    arm_at_lead(300, random_fraction());
    wait_cycles(2);
    arm_at_lead(200, random_fraction());
    wait_cycles(100);
    arm_at_lead(120, random_fraction());
    wait_cycles(30);
    for (int late_by = 0; late_by < 2; late_by++) begin
      logic [66:0] first_edge;
      next_cycle();
      first_edge = {sample_index, slot} + 67'd60;
      pps_time = {first_edge, 29'd0};
      pps_arm = 1'b1;
      next_cycle();
      pps_arm = 1'b0;
      while ({sample_index, slot} != first_edge - 67'd4 - 67'(late_by)) next_cycle();
      pps_time = {first_edge + 67'd400, 29'h0abc_0000};
      pps_arm  = 1'b1;
      next_cycle();
      pps_arm = 1'b0;
      wait_cycles(500);
    end
    drain();

    // random commands in both PPS modes, with mode changes and replacements
    for (int k = 0; k < 300; k++) begin
      int choice;
      longint lead;
      if ($urandom_range(0, 9) == 0) set_mode($urandom_range(0, 1) != 0 ? MODE_FREE : MODE_STEERED);
      pps_width = $urandom_range(0, 4);
      pps_period = $urandom_range(14, 40);
      pps_period_frac = $urandom;
      choice = $urandom_range(0, 19);
      if (choice < 4) lead = LEAD - 1 + $urandom_range(0, 2);
      else if (choice < 7) lead = longint'($urandom_range(0, 30)) - 15;
      else lead = $urandom_range(16, 400);
      if (lead < 0) arm_at_lead(0, random_fraction());
      else arm_at_lead(lead, ($urandom_range(0, 9) == 0) ? 29'd0 : random_fraction());
      wait_cycles($urandom_range(12, 300));
    end
    set_mode(MODE_STEERED);
    wait_cycles(40);
    drain();

    // free-running with a fractional period, pulses longer than the period at the end
    set_mode(MODE_FREE);
    pps_period = 32'd23;
    pps_period_frac = $urandom;
    pps_width = 32'd1;
    arm_at_lead(100, random_fraction());
    wait_cycles(150 * 23 * 8);
    pps_width = 32'd40;
    wait_cycles(10 * 23 * 8);
    pps_width = 32'd0;

    // a late first edge, then the series from T + P
    pps_period = 32'd17;
    pps_period_frac = 32'hfedc_ba98;
    arm_at_lead(10, random_fraction());
    wait_cycles(40 * 17 * 8);

    // a period below the minimum, then a mode change in mid-pulse
    pps_period = 32'd3;
    pps_width  = 32'd6;
    arm_at_lead(64, random_fraction());
    wait_cycles(30 * 16 * 8);
    while (!pps) next_cycle();
    wait_cycles(5);
    set_mode(MODE_STEERED);
    wait_cycles(40);
    pps_width = 32'd1;

    // a steered command dropped by a change to time-mark mode
    arm_at_lead(500, random_fraction());
    wait_cycles(100);
    set_mode(MODE_MARK);
    wait_cycles(600);
    drain();

    // time marks in every slot at random offsets, under backpressure
    for (int k = 0; k < 48; k++) begin
      longint at;
      logic [66:0] stamp;
      logic [2:0] shift;
      next_cycle();
      ready_random = (k >= 24);
      at = cycle + ((k >= 24) ? 45 : 25);
      stamp = {sample_index, slot} + 67'(at - cycle) + 67'd3;
      shift = 3'(k) - stamp[2:0];
      at = at + longint'(shift);
      mark_pulse(at, $urandom_range(GUARD, 2 * HALF_PERIOD - GUARD), $urandom_range(2, 6));
    end
    ready_random = 0;
    m_evt_ready  = 1'b1;
    wait_cycles(100);

    // marks closer than the minimum spacing, and exactly at it
    for (int gap = 8; gap <= 17; gap++) begin
      longint first;
      first = cycle + 30;
      mark_pulse(first, $urandom_range(GUARD, 2 * HALF_PERIOD - GUARD), 2);
      mark_pulse(first + gap, $urandom_range(GUARD, 2 * HALF_PERIOD - GUARD), 2);
      wait_cycles(40);
    end

    // marks are ignored outside time-mark mode
    set_mode(MODE_OFF);
    mark_pulse(cycle + 20, 500, 3);
    wait_cycles(40);
    drain();

    // past commands whose handshakes are five cycles apart: both skip records are written
    set_mode(MODE_STEERED);
    wait_cycles(40);
    for (int round = 0; round < 2; round++) begin
      int lost_before;
      lost_before = lost_total[SOURCE_PPS];
      arm_time(past_time());
      wait_cycles(3);
      arm_time(past_time());
      wait_cycles(60);
      if (lost_total[SOURCE_PPS] != lost_before) fail("back-to-back skips lost a record");
    end

    // a burst of past commands overflows the PPS queue, and the next record carries the
    // count; the count is preset near its limit, which a test cannot reach otherwise
    begin
      int lost_before;
      int flagged_before;
      next_cycle();
      dut.u_evt.lost_reg[SOURCE_PPS] = 16'(LOST_MAX - 1);
      lost_count[SOURCE_PPS] = LOST_MAX - 1;
      lost_before = lost_total[SOURCE_PPS];
      flagged_before = lost_flagged[SOURCE_PPS];
      for (int k = 0; k < 10; k++) begin
        arm_time(past_time());
        wait_cycles(3);
      end
      wait_cycles(100);
      arm_time(past_time());
      drain();
      if (lost_total[SOURCE_PPS] < lost_before + 2 || lost_flagged[SOURCE_PPS] == flagged_before)
        fail("burst of skips lost too little or flagged nothing");
      if (lost_count[SOURCE_PPS] != LOST_MAX) fail("lost count did not reach its limit");
    end

    // a third and a fourth skip around the cycle in which the queue head frees its entry
    for (int gap = 3; gap <= 9; gap++) begin
      arm_time(past_time());
      wait_cycles(3);
      arm_time(past_time());
      wait_cycles(3);
      arm_time(past_time());
      wait_cycles(gap - 2);
      arm_time(past_time());
      wait_cycles(80);
    end
    drain();

    // a pulse that fires and a past command written 0 to 6 cycles after it
    for (int gap = 0; gap <= 6; gap++) begin
      int lost_before;
      lost_before = lost_total[SOURCE_PPS];
      arm_at_lead(40, random_fraction());
      while (!pps_fired) next_cycle();
      wait_cycles(gap);
      arm_time(past_time());
      wait_cycles(60);
      if (lost_total[SOURCE_PPS] != lost_before) fail("fire then late re-arm lost a record");
    end
    drain();

    // series started a few periods in the past, with the event port held or slowed while
    // they catch up: the first edge that is not late fires in its cycle while the skip
    // reports still wait, and every report is written once the port moves
    set_mode(MODE_FREE);
    for (int round = 0; round < 12; round++) begin
      int lost_pps;
      int skipped_before;
      int after_before;
      lost_pps = lost_total[SOURCE_PPS];
      skipped_before = skipped_count;
      after_before = reports_after_fire;
      pps_period = 32'd16 + $urandom_range(0, 8);
      pps_period_frac = $urandom;
      pps_width = 32'd1;
      next_cycle();
      ready_random = (round % 2 == 1);
      m_evt_ready  = 1'b0;
      arm_time({{sample_index, slot} - 67'(pps_period * 8 * (2 + round)) -
                67'($urandom_range(0, 200)), 29'($urandom)});
      while (series_fired_since_arm == 0) next_cycle();
      ready_random = 0;
      m_evt_ready  = 1'b1;
      wait_cycles(4 * 24 * 8);
      if (skipped_count - skipped_before < 2 + round)
        fail($sformatf("past series skipped %0d edges", skipped_count - skipped_before));
      if (round % 2 == 0 && reports_after_fire == after_before)
        fail($sformatf("no skip report followed the first fired edge in round %0d", round));
      if (lost_total[SOURCE_PPS] != lost_pps) fail("past series with a held port lost a record");
      if (backlog.size() != 0) fail("skip reports still waiting");
    end
    set_mode(MODE_STEERED);
    wait_cycles(40);
    drain();

    // a new command and a mode change drop a series' waiting reports as lost records
    for (int round = 0; round < 2; round++) begin
      int flagged_before;
      int dropped_before;
      flagged_before = lost_flagged[SOURCE_PPS];
      dropped_before = backlog_dropped;
      set_mode(MODE_FREE);
      pps_period = 32'd16;
      wait_cycles(4);
      m_evt_ready = 1'b0;
      arm_time(far_past_time());
      wait_cycles(300);
      if (round == 0) arm_at_lead(200, random_fraction());
      else set_mode(MODE_STEERED);
      wait_cycles(5);
      m_evt_ready = 1'b1;
      if (round == 1) arm_at_lead(100, random_fraction());
      wait_cycles(300);
      if (backlog_dropped == dropped_before || lost_flagged[SOURCE_PPS] == flagged_before)
        fail("dropped skip reports were not counted and flagged");
    end
    set_mode(MODE_STEERED);
    wait_cycles(40);
    drain();

    // a free-running series far in the past floods skips while epochs are dropped; its
    // reports wait in the backlog, so no PPS record is lost
    begin
      int lost_pps;
      int lost_drop;
      int flagged_drop;
      int peak_before;
      lost_pps = lost_total[SOURCE_PPS];
      lost_drop = lost_total[SOURCE_DROP];
      flagged_drop = lost_flagged[SOURCE_DROP];
      peak_before = backlog_peak;
      backlog_peak = 0;
      set_mode(MODE_FREE);
      pps_period = 32'd16;
      pps_period_frac = 32'd0;
      wait_cycles(10);
      start_epochs();
      arm_time(far_past_time());
      wait_epochs(8);
      if (lost_total[SOURCE_PPS] != lost_pps || lost_total[SOURCE_DROP] != lost_drop)
        fail("records lost during the flood with the event port ready");
      if (backlog_peak < 20)
        fail($sformatf("the series' skip reports never piled up (%0d at most)", backlog_peak));

      // the same with the event port held: dropped-epoch records are lost and counted
      m_evt_ready = 1'b0;
      wait_epochs(5);
      ready_random = 1;
      wait_epochs(3);
      ready_random = 0;
      m_evt_ready  = 1'b1;
      wait_epochs(2);
      stop_epochs();
      if (lost_total[SOURCE_PPS] != lost_pps) fail("PPS records lost while the reports wait");
      if (backlog_peak < peak_before) backlog_peak = peak_before;
      if (lost_total[SOURCE_DROP] == lost_drop || lost_flagged[SOURCE_DROP] == flagged_drop)
        fail("held port lost no dropped-epoch record or flagged none");
    end

    // time marks after a flood: queued skip records and marks share the port
    begin
      int lost_mark;
      int flagged_mark;
      lost_mark = lost_total[SOURCE_MARK];
      arm_time(far_past_time());
      wait_cycles(100);
      set_mode(MODE_MARK);
      marks_apart(5, 16);
      wait_cycles(100);
      if (lost_total[SOURCE_MARK] != lost_mark) fail("marks 16 cycles apart lost a record");

      // with the port held, the third and later marks are lost and counted
      lost_mark = lost_total[SOURCE_MARK];
      flagged_mark = lost_flagged[SOURCE_MARK];
      set_mode(MODE_FREE);
      wait_cycles(4);
      arm_time(far_past_time());
      wait_cycles(40);
      m_evt_ready = 1'b0;
      wait_cycles(60);
      set_mode(MODE_MARK);
      marks_apart(5, 20);
      ready_random = 1;
      wait_cycles(150);
      ready_random = 0;
      m_evt_ready  = 1'b1;
      marks_apart(1, 20);
      drain();
      if (lost_total[SOURCE_MARK] == lost_mark || lost_flagged[SOURCE_MARK] == flagged_mark)
        fail("held port lost no mark or flagged none");
    end

    // reset in the middle of a record, then records start afresh
    set_mode(MODE_STEERED);
    wait_cycles(10);
    ready_random = 1;
    arm_time(past_time());
    wait_cycles(3);
    arm_time(past_time());
    while (!(writer_valid && writer_beat == 4)) next_cycle();
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    ready_random = 0;
    m_evt_ready = 1'b1;
    wait_cycles(20);
    arm_time(past_time());
    drain();

    // reset during a pulse, an arm in the first cycle after it
    set_mode(MODE_STEERED);
    pps_width = 32'd8;
    arm_at_lead(40, random_fraction());
    while (!pps) next_cycle();
    wait_cycles(10);
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    pps_time = {{sample_index, slot} + 67'd16, 29'd0};
    pps_arm = 1'b1;
    next_cycle();
    pps_arm = 1'b0;
    wait_cycles(100);
    drain();

    // commands and a series across the 2^67 wrap of the position
    set_mode(MODE_STEERED);
    pps_width = 32'd1;
    wait_cycles(20);
    for (int back = 1; back <= 21; back += 4) begin
      for (int k = 0; k < 5; k++) begin
        int lead;
        int fired_before;
        int skipped_before;
        lead = (k == 0) ? 3 : (k == 4) ? 40 : 14 + k;
        fired_before = fired_count;
        skipped_before = skipped_count;
        next_cycle();
        bus_position = 67'h7_ffff_ffff_ffff_ffff - 67'(back);
        arm_at_lead(lead, (k % 2 == 0) ? 29'd0 : random_fraction());
        wait_cycles(70);
        if (fired_count + skipped_count != fired_before + skipped_before + 1)
          fail($sformatf("command %0d ahead at %0d before the wrap gave %0d events", lead, back,
                         fired_count + skipped_count - fired_before - skipped_before));
        else if ((lead >= LEAD) != (fired_count != fired_before))
          fail($sformatf("command %0d ahead at %0d before the wrap decided wrongly", lead, back));
        else if (lead >= LEAD) wrap_fired++;
        else wrap_skipped++;
      end
    end
    set_mode(MODE_FREE);
    pps_period = 32'd16;
    pps_period_frac = $urandom;
    next_cycle();
    bus_position = 67'h7_ffff_ffff_ffff_ffff - 67'd1000;
    arm_at_lead(100, random_fraction());
    wait_cycles(12 * 16 * 8);
    set_mode(MODE_STEERED);
    wait_cycles(40);
    drain();
    if (wrap_fired != 18 || wrap_skipped != 12) fail("wrap cases");

    $display(
        "tb_pps: %0d fired (%0d ties, %0d before and %0d after the carry, %0d in series), %0d skipped",
        fired_count, tie_fired, before_carry, carry_fired, series_fired, skipped_count);
    $display("tb_pps: leads K-1/K/K+1 fired %0d/%0d/%0d skipped %0d/%0d/%0d", lead_fired[0],
             lead_fired[1], lead_fired[2], lead_skipped[0], lead_skipped[1], lead_skipped[2]);
    $display("tb_pps: %0d replaced, %0d kept at a replacement, %0d past commands skipped",
             replaced_count, kept_at_replace, past_skipped);
    $display("tb_pps: stamps per slot %0d %0d %0d %0d %0d %0d %0d %0d, worst error %f sample",
             stamped_slot[0], stamped_slot[1], stamped_slot[2], stamped_slot[3], stamped_slot[4],
             stamped_slot[5], stamped_slot[6], stamped_slot[7], worst_stamp_error);
    $display("tb_pps: %0d marks missed, %0d records checked, %0d errors", marks_missed,
             records_checked, errors);
    $display("tb_pps: records PPS/mark/dropped %0d/%0d/%0d, lost %0d/%0d/%0d, flagged %0d/%0d/%0d",
             records_of[SOURCE_PPS], records_of[SOURCE_MARK], records_of[SOURCE_DROP],
             lost_total[SOURCE_PPS], lost_total[SOURCE_MARK], lost_total[SOURCE_DROP],
             lost_flagged[SOURCE_PPS], lost_flagged[SOURCE_MARK], lost_flagged[SOURCE_DROP]);
    $display("tb_pps: skip reports: %0d at most waiting, %0d after a fired edge, %0d dropped",
             backlog_peak, reports_after_fire, backlog_dropped);

    if (lead_fired[0] != 0 || lead_skipped[0] != 6 || lead_fired[1] != 6 || lead_fired[2] != 6)
      fail("lead cases");
    if (past_skipped != 4) fail("commands after their time were not all skipped");
    if (tie_fired < 5 || carry_fired < 5 || before_carry < 5 || series_fired < 150 || replaced_count < 3 ||
        kept_at_replace < 1)
      fail("too few steered, tie, carry, series or replacement cases");
    for (int s = 0; s < 8; s++) begin
      if (stamped_slot[s] < 2) fail($sformatf("few stamps in slot %0d", s));
    end
    if (marks_missed < 8 || records_checked < 200) fail("too few missed marks or records");
    if (records_of[SOURCE_DROP] < 4) fail("too few dropped-epoch records");

    if (errors == 0) $display("TEST PASSED");
    else $error("tb_pps failed");
    $finish;
  end

endmodule
