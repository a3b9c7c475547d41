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
  localparam longint SEARCH_CYCLES = 256;
  localparam longint STEP_CYCLES = 8;
  localparam longint SEARCH_COUNTED = 191;
  localparam longint END_CLOSE = 2;
  localparam int SEARCH_EVERY = 16;
  localparam longint RESUME_CYCLES = (SEARCH_EVERY - 1) * STEP_CYCLES + SEARCH_CYCLES;
  localparam int REPORT_NONE = 0;
  localparam int REPORT_OPEN = 1;
  localparam int REPORT_CLOSED = 2;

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
    bit replaced;
    longint unsigned count;
  } edge_t;

  typedef struct {
    logic [63:0] words[8];
    string what;
  } record_t;

  // the decision cycle of a series edge, with its start and reference for a late one
  typedef struct {
    longint cycle;
    bit late;
    logic [95:0] time_value;
    longint start;
    logic [66:0] reference;
  } decision_t;

  typedef struct {
    longint pin_cycle;
    real true_time;
    logic [66:0] position;
  } mark_t;

  typedef struct {
    logic [63:0] words[8];
    longint cycle;
  } port_record_t;

  typedef struct {
    longint unsigned first;
    longint unsigned count;
    bit fired;
    int record;
  } span_t;

  edge_t edges[$];
  mark_t marks[$];
  port_record_t port_log[$];
  logic [63:0] port_words[8];
  int port_beat = 0;
  string run_mode = "all";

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
  logic [95:0] series_next;
  logic [95:0] series_period;
  bit restart_pending = 0;
  longint restart_cycle = -1;
  decision_t decisions[$];
  int report_state = REPORT_NONE;
  longint last_report_decision = -1;
  logic [95:0] report_time;
  longint unsigned report_count;
  int report_late = 0;
  int report_owner = 0;
  longint report_ready = 0;
  longint report_search_start = -1;
  longint unsigned report_search_extra = 0;
  logic [95:0] ended_time;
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
  int reports_given = 0;
  int reports_before_fire = 0;
  int reports_ended = 0;
  int reports_forced = 0;
  int forced_lost = 0;
  int reports_joined = 0;
  int reports_reopened = 0;
  int reports_split = 0;
  int searches = 0;
  int steps = 0;
  int series_reports_lost = 0;
  int decisions_dropped = 0;
  int bus_jumps = 0;
  longint unsigned skipped_edges = 0;
  longint unsigned longest_run = 0;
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

  // edges skipped by the search after a late edge: the smallest m of at least 1 whose edge lies at or
  // after the earliest time that is not late against the reference 256 cycles on
  function automatic longint unsigned search_count(logic [66:0] reference, logic [95:0] time_value,
                                                   logic [95:0] period);
    logic [66:0] resume;
    logic [95:0] earliest;
    logic [95:0] distance;
    resume = reference + 67'(SEARCH_CYCLES + LEAD);
    earliest = {resume, 29'd0} - 96'h1000_0000;
    distance = earliest - time_value;
    return 64'((distance - 96'd1) / period) + 64'd1;
  endfunction

  // an edge starts its check in cycle a with the position of that cycle
  // late when bit 66 of the edge minus the position plus LEAD is set, modulo 2^67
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
    item.replaced = 0;
    item.count = 1;
    ahead = item.edge_position - reference - 67'(LEAD);
    late = ahead[66];
    if (series) begin
      decision_t decision;
      decision.cycle = start + 4;
      decision.late = late;
      decision.time_value = time_value;
      decision.start = start;
      decision.reference = reference;
      decisions.push_back(decision);
      if (late) return;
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
      record = empty_record(8'h21, item.replaced ? "replaced series skipped" :
                                   item.series ? "series skipped" : "skipped");
      record.words[1] = skip_index;
      record.words[4] = item.count;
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
      if (record.what == "series skipped") series_reports_lost++;
      if (record.what == "replaced series skipped") forced_lost++;
      lost_total[source]++;
      lost_flag[source] = 1;
      if (lost_count[source] != LOST_MAX) lost_count[source]++;
    end
  endtask

  // the skipped record of the closed report, pulsed in the next cycle
  task automatic give_report(bit replaced);
    edge_t item;
    item.kind = KIND_SKIP;
    item.cycle = cycle + 1;
    item.due = item.cycle;
    item.start = cycle;
    item.time_value = report_time;
    item.edge_position = edge_of(report_time);
    item.qerr = qerr_of(report_time);
    item.owner = report_owner;
    item.series = 1;
    item.replaced = replaced;
    item.count = report_count;
    edges.push_back(item);
    report_state = REPORT_NONE;
    last_report_decision = cycle;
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
      port_beat = 0;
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
      decisions.delete();
      report_state = REPORT_NONE;
      report_late = 0;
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
            if (item.series) begin
              reports_given++;
              skipped_edges += item.count;
              if (item.count > longest_run) longest_run = item.count;
              if (series_fired_since_arm == 0) reports_before_fire++;
            end
          end
          pushed[SOURCE_PPS] = 1;
          pushed_record[SOURCE_PPS] = pps_record(item, sample_index);
          if (item.owner == owner) begin
            armed_expected = 0;
            if (item.series && series_active && item.kind == KIND_FIRE) begin
              restart_pending = 1;
              restart_cycle   = cycle + 3;
              series_next     = item.time_value + series_period;
              series_fired++;
              series_fired_since_arm++;
            end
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

      // event port as written, for the series accounts
      if (m_evt_valid === 1'b1 && m_evt_ready) begin
        port_words[port_beat] = m_evt_data;
        if (m_evt_last === 1'b1 || port_beat == 7) begin
          port_record_t record;
          record.words = port_words;
          record.cycle = cycle;
          port_log.push_back(record);
          port_beat = 0;
        end else begin
          port_beat++;
        end
      end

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
      // inputs of this cycle
      mode_change = (pps_mode != mode_before);
      arm = pps_arm && (pps_mode == MODE_FREE || pps_mode == MODE_STEERED);

      // decisions of series edges: one that is not late closes the open report in its cycle
      if (!arm && !mode_change) begin
        foreach (decisions[k]) begin
          if (decisions[k].cycle == cycle && !decisions[k].late && report_state == REPORT_OPEN) begin
            report_state = REPORT_CLOSED;
            report_ready = cycle;
          end
        end
      end

      // a closed report goes to an empty queue, clear of a firing edge and of a late steered command
      if (report_state == REPORT_CLOSED && cycle >= report_ready && size_now[SOURCE_PPS] == 0 &&
          !want_fired && !want_skipped && !arm && !mode_change) begin
        bit due_near;
        due_near = 0;
        foreach (edges[k]) begin
          if (edges[k].kind == KIND_FIRE && (edges[k].due == cycle || edges[k].due == cycle - 1))
            due_near = 1;
          if (edges[k].kind == KIND_SKIP && !edges[k].series && edges[k].cycle == cycle + 1)
            due_near = 1;
        end
        if (!due_near) give_report(0);
      end

      // a late decision opens a report, or joins the one still waiting, after the report of this cycle
      // is given; the late edges of a report are numbered from 1, every 16th starts a search and
      // every other steps to the next edge eight cycles on
      if (!arm && !mode_change) begin
        foreach (decisions[k]) begin
          if (decisions[k].cycle == cycle && decisions[k].late) begin
            longint unsigned count;
            logic [127:0] advance;
            // the waiting report of a replaced series goes out now, whatever the queue holds
            if (report_state == REPORT_CLOSED && report_owner != owner) begin
              give_report(1);
              reports_forced++;
            end
            if (report_state == REPORT_NONE) begin
              report_owner = owner;
              report_time = decisions[k].time_value;
              report_count = 0;
              report_late = 0;
              if (cycle == last_report_decision) reports_split++;
            end else if (report_state == REPORT_CLOSED) begin
              reports_reopened++;
            end else begin
              reports_joined++;
            end
            report_state = REPORT_OPEN;
            report_late++;
            if (report_late % SEARCH_EVERY == 0) begin
              count = search_count(decisions[k].reference, decisions[k].time_value, series_period);
              restart_cycle = decisions[k].start + SEARCH_CYCLES;
              report_search_start = decisions[k].start;
              report_search_extra = count - 1;
              searches++;
            end else begin
              count = 1;
              restart_cycle = decisions[k].start + STEP_CYCLES;
              report_search_start = -1;
              steps++;
            end
            report_count += count;
            advance = 128'(count) * {32'd0, series_period};
            series_next = decisions[k].time_value + advance[95:0];
            restart_pending = 1;
          end
        end
      end
      for (int k = decisions.size() - 1; k >= 0; k--) begin
        if (decisions[k].cycle <= cycle) decisions.delete(k);
      end

      // a new command or mode change drops the search and every decision still to come, uncounted,
      // and closes an open report two cycles on; a search counts its m only from 191 cycles after
      // its start, else its late edge alone
      if (arm || mode_change) begin
        decisions_dropped += decisions.size();
        decisions.delete();
        if (report_state == REPORT_OPEN) begin
          if (report_search_start >= 0 && cycle < report_search_start + SEARCH_COUNTED)
            report_count -= report_search_extra;
          report_state = REPORT_CLOSED;
          report_ready = cycle + END_CLOSE;
          reports_ended++;
          ended_time = report_time;
        end
        report_search_start = -1;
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
        series_time = series_next;
        start_edge(cycle, position_of_cycle, series_time, 1);
      end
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

  function automatic bit fire_within(longint cycles);
    foreach (edges[k]) begin
      if (edges[k].kind == KIND_FIRE && edges[k].cycle <= cycle + cycles) return 1;
    end
    return 0;
  endfunction

  function automatic bit edge_armed();
    foreach (edges[k]) begin
      if (edges[k].kind == KIND_FIRE) return 1;
    end
    return 0;
  endfunction

  // sample bus, advanced one slot per cycle and fast-forwarded between epochs on request; a
  // jump never passes an edge in its check or armed, which would then never fire
  always @(negedge clk) begin
    if (fast_forward && epochs_running && bus_position[2:0] == 3'd0 && !edge_armed() &&
        bus_position[66:3] != decided_epoch && next_epoch - longint'(bus_position[66:3]) > APPROACH) begin
      bus_position = {next_epoch - APPROACH, 3'd0};
      bus_jumps++;
    end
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

  // cycles of the fired pulses with the position the edge stands for, Q(f) + 2
  longint fire_cycles[$];
  logic [66:0] fire_positions[$];

  always @(posedge clk) begin
    if (rst_n && pps_fired === 1'b1) begin
      fire_cycles.push_back(cycle);
      fire_positions.push_back({sample_index, slot} + 67'd2);
    end
  end

  function automatic bit fired_at_position(logic [66:0] position);
    foreach (fire_positions[k]) begin
      if (fire_positions[k] == position) return 1;
    end
    return 0;
  endfunction

  // Every edge of a series from edge 0 up to its last record is in exactly one record, a fired
  // record of its own or the run of a skipped record, from the records the port wrote since
  // from_record. Gaps of at most lost_allowed edges in all are allowed for fired records lost
  // in a full queue. Each fired record must have fired at its own position.
  task automatic account_series(input string what, input logic [95:0] first,
                                     input logic [95:0] period, input int from_record,
                                     input int lost_allowed, output longint unsigned fired,
                                     output longint unsigned skipped, output int runs);
    span_t spans[$];
    longint unsigned next_edge;
    int gaps;
    fired = 0;
    skipped = 0;
    runs = 0;
    gaps = 0;
    for (int r = from_record; r < port_log.size(); r++) begin
      logic [95:0] offset;
      logic [7:0] code;
      span_t span;
      code = port_log[r].words[0][23:16];
      if (port_log[r].words[0][3:0] != 4'd4 || (code != 8'h20 && code != 8'h21)) continue;
      offset = {port_log[r].words[2], port_log[r].words[3][31:0]} - first;
      if (offset % period != 96'd0 || offset / period >= (96'd1 << 62)) continue;
      span.first = 64'(offset / period);
      span.fired = (code == 8'h20);
      span.count = span.fired ? 64'd1 : port_log[r].words[4];
      span.record = r;
      if (span.fired) begin
        logic [66:0] position;
        position = edge_of({port_log[r].words[2], port_log[r].words[3][31:0]});
        if (port_log[r].words[1] != position[66:3] || port_log[r].words[4] != 64'(position[2:0]))
          fail($sformatf("%s: fired record of edge %0d names edge %h.%0d, its time gives %h.%0d",
                         what, span.first, port_log[r].words[1], port_log[r].words[4][2:0],
                         position[66:3], position[2:0]));
        if (!fired_at_position(position))
          fail($sformatf("%s: edge %0d never fired at its position", what, span.first));
      end else if (span.count == 64'd0) begin
        fail($sformatf("%s: skipped record of edge %0d carries a count of 0", what, span.first));
      end
      spans.push_back(span);
    end
    spans.sort() with (item.first);
    next_edge = 0;
    foreach (spans[k]) begin
      if (spans[k].first < next_edge) begin
        fail($sformatf("%s: edge %0d is in two records (%0d and an earlier one)", what,
                       spans[k].first, spans[k].record));
      end else if (spans[k].first > next_edge) begin
        if (spans[k].first - next_edge <= 64'(lost_allowed - gaps)) begin
          gaps += int'(spans[k].first - next_edge);
        end else begin
          fail($sformatf("%s: edges %0d to %0d are in no record", what, next_edge,
                         spans[k].first - 1));
        end
      end
      if (spans[k].fired) fired++;
      else begin
        skipped += spans[k].count;
        runs++;
      end
      next_edge = spans[k].first + spans[k].count;
    end
  endtask

  // arm a command in a chosen cycle, or in the next one when that has passed
  task automatic arm_in_cycle(logic [95:0] time_value, longint at_cycle);
    while (cycle < at_cycle) next_cycle();
    pps_time = time_value;
    pps_arm  = 1'b1;
    next_cycle();
    pps_arm = 1'b0;
  endtask

  // The time of a series armed with the bus at reference whose first behind edges are late.
  // Up to 15 they are stepped through, eight cycles apart, and the period must then be whole
  // samples. From 16 on the 16th late edge, 120 cycles after the arm, searches, and edge
  // behind lies slack positions after the earliest edge that can fire 256 cycles later.
  function automatic logic [95:0] behind_time(logic [66:0] reference, longint unsigned behind,
                                              logic [95:0] period, int slack);
    logic [66:0] edge_position;
    logic [127:0] back;
    if (behind < SEARCH_EVERY) begin
      longint unsigned gain;
      gain = longint'(period[95:29]) - STEP_CYCLES;
      edge_position = reference + 67'(LEAD) - 67'((behind - 1) * gain) -
                      67'($urandom_range(1, int'(gain)));
      return {edge_position, 29'd0} - 96'h1000_0000 + 96'($urandom_range(0, 32'h1fff_ffff));
    end
    edge_position = reference + 67'((SEARCH_EVERY - 1) * STEP_CYCLES + SEARCH_CYCLES + LEAD) +
                    67'(slack);
    back = 128'(behind) * {32'd0, period};
    return {edge_position, 29'($urandom_range(0, 32'h0fff_ffff))} - back[95:0];
  endfunction

  // a series armed behind edges late, checked until it has fired some edges after its one
  // skipped record
  task automatic series_behind(longint unsigned behind, logic [31:0] period, bit ready);
    logic [95:0] step;
    logic [95:0] first;
    longint arm_cycle;
    int from_record;
    longint unsigned fired;
    longint unsigned skipped;
    int runs;
    int given_before;
    set_mode(MODE_FREE);
    pps_period = period;
    pps_period_frac = behind < SEARCH_EVERY ? 32'd0 : $urandom;
    pps_width = 32'($urandom_range(0, 3));
    step = period_of(pps_period, pps_period_frac);
    ready_random = !ready;
    wait_cycles(8);
    from_record = port_log.size();
    given_before = reports_given;
    next_cycle();
    arm_cycle = cycle;
    first = behind_time({sample_index, slot}, behind, step, $urandom_range(0, 40));
    pps_time = first;
    pps_arm = 1'b1;
    next_cycle();
    pps_arm = 1'b0;
    wait_cycles(RESUME_CYCLES + 40 + 6 * 8 * int'(period));
    ready_random = 0;
    m_evt_ready = 1'b1;
    set_mode(MODE_STEERED);
    drain();
    account_series($sformatf("series %0d behind", behind), first, step, from_record, 0, fired,
                   skipped, runs);
    if (skipped != behind || runs != 1 || fired < 5)
      fail($sformatf("series %0d behind: %0d edges in %0d skipped records, %0d fired", behind,
                     skipped, runs, fired));
    if (reports_given != given_before + 1) fail("testbench: the model gave no single report");
    $display("tb_pps: series %0d edges behind armed in cycle %0d: %0d skipped in %0d record, %0d fired",
             behind, arm_cycle, skipped, runs, fired);
  endtask

  // a series that fires, then falls behind when the bus jumps ahead between a fired edge and
  // the start of the next; with jump_again the bus jumps once more during the search
  task automatic series_jump(longint unsigned jump_edges, bit jump_again, bit hold);
    logic [95:0] step;
    logic [95:0] first;
    int from_record;
    longint unsigned fired;
    longint unsigned skipped;
    int runs;
    int lost_before;
    int fired_before;
    set_mode(MODE_FREE);
    pps_period = 32'($urandom_range(16, 30));
    pps_period_frac = $urandom;
    pps_width = 32'd1;
    step = period_of(pps_period, pps_period_frac);
    wait_cycles(8);
    from_record = port_log.size();
    lost_before = lost_total[SOURCE_PPS];
    next_cycle();
    first = {{sample_index, slot} + 67'd100, 29'($urandom)};
    pps_time = first;
    pps_arm = 1'b1;
    next_cycle();
    pps_arm = 1'b0;
    repeat (3) begin
      fired_before = fired_count;
      while (fired_count == fired_before) next_cycle();
    end
    if (hold) m_evt_ready = 1'b0;
    wait_cycles($urandom_range(0, 1));
    bus_position = bus_position + 67'(jump_edges * 8 * longint'(pps_period)) +
                   67'($urandom_range(0, 300));
    bus_jumps++;
    if (jump_again) begin
      wait_cycles($urandom_range(20, 200));
      if (report_state != REPORT_OPEN) fail("testbench: the jump started no search");
      bus_position = bus_position + 67'($urandom_range(300, 3000));
      bus_jumps++;
    end
    wait_cycles(2 * RESUME_CYCLES + 40 + 4 * 8 * int'(pps_period));
    m_evt_ready = 1'b1;
    // with the port held most fired records are lost, so give the series five more edges
    wait_cycles(100 + (hold ? 5 * 8 * int'(pps_period) : 0));
    set_mode(MODE_STEERED);
    drain();
    account_series($sformatf("series jumping %0d edges", jump_edges), first, step, from_record,
                   lost_total[SOURCE_PPS] - lost_before, fired, skipped, runs);
    // a whole-sample jump of jump_edges periods passes fewer edges of a fractional period
    if (runs != 1 || skipped * (longint'(pps_period) + 1) < jump_edges * longint'(pps_period) || fired < 5)
      fail($sformatf("series jumping %0d edges: %0d edges in %0d skipped records, %0d fired",
                     jump_edges, skipped, runs, fired));
    $display("tb_pps: series jumping %0d edges%s%s: %0d skipped in %0d record, %0d fired",
             jump_edges, jump_again ? " twice" : "", hold ? " with the port held" : "", skipped,
             runs, fired);
  endtask

  // a closed report waits behind a held port while the bus jumps again after a fired edge:
  // the late edge joins the waiting report, which then counts edges that are not consecutive
  task automatic series_rejoin();
    int reopened_before;
    reopened_before = reports_reopened;
    set_mode(MODE_FREE);
    pps_period = 32'($urandom_range(16, 24));
    pps_period_frac = $urandom;
    pps_width = 32'd1;
    wait_cycles(8);
    next_cycle();
    pps_time = {{sample_index, slot} + 67'd100, 29'($urandom)};
    pps_arm = 1'b1;
    next_cycle();
    pps_arm = 1'b0;
    while (fired_count == 0 || !pps_fired) next_cycle();
    m_evt_ready = 1'b0;
    bus_position = bus_position + 67'(5000 + $urandom_range(0, 300));
    bus_jumps++;
    while (report_state != REPORT_CLOSED) next_cycle();
    while (!pps_fired) next_cycle();
    bus_position = bus_position + 67'(7000 + $urandom_range(0, 300));
    bus_jumps++;
    wait_cycles(RESUME_CYCLES + 200);
    m_evt_ready = 1'b1;
    wait_cycles(300);
    set_mode(MODE_STEERED);
    drain();
    if (reports_reopened == reopened_before) fail("testbench: no late edge joined a waiting report");
  endtask

  // a new command or a mode change at a chosen cycle after the arm of a series far behind:
  // in the late decision of its first edge, just after it, in the steps, in the search, at
  // the restart, in the decision of the resumed edge, and in the cycle of the report's pulse.
  // The series' one skipped record must carry edge 0 and the edges decided late before the
  // drop, the whole search once the drop comes 191 cycles after the search's start, and no
  // edge of the series may fire.
  task automatic search_dropped(bit by_mode, int offset);
    longint arm_cycle;
    longint unsigned behind;
    longint unsigned expected;
    longint unsigned fired;
    longint unsigned skipped;
    logic [95:0] first;
    logic [95:0] step;
    int runs;
    int from_record;
    int ended_before;
    int given_before;
    int decisions_before;
    ended_before = reports_ended;
    given_before = reports_given;
    decisions_before = decisions_dropped;
    set_mode(MODE_FREE);
    pps_period = 32'($urandom_range(16, 40));
    pps_period_frac = $urandom;
    step = period_of(pps_period, pps_period_frac);
    wait_cycles(8);
    from_record = port_log.size();
    next_cycle();
    arm_cycle = cycle;
    behind = 64'd1 << $urandom_range(5, 40);
    first = behind_time({sample_index, slot}, behind, step, $urandom_range(0, 40));
    pps_time = first;
    pps_arm = 1'b1;
    next_cycle();
    pps_arm = 1'b0;
    while (cycle < arm_cycle + longint'(offset)) next_cycle();
    if (by_mode) begin
      pps_mode = MODE_STEERED;
      next_cycle();
      arm_at_lead(60, random_fraction());
    end else begin
      arm_in_cycle({{sample_index, slot} + 67'd200, 29'($urandom)}, cycle);
    end
    wait_cycles(300);
    set_mode(MODE_STEERED);
    drain();

    // late decisions come 4, 12, ..., 124 cycles after the arm, the last one searching
    if (offset <= 4) expected = 0;
    else if (offset >= int'(STEP_CYCLES) * (SEARCH_EVERY - 1) + int'(SEARCH_COUNTED)) expected = behind;
    else if (offset > int'(STEP_CYCLES) * (SEARCH_EVERY - 1) + 4) expected = SEARCH_EVERY;
    else expected = 64'((offset - 5) / int'(STEP_CYCLES) + 1);
    account_series($sformatf("series dropped %0d cycles after its arm", offset), first, step,
                   from_record, 0, fired, skipped, runs);
    $display("tb_pps: %s %0d cycles after the arm: %0d closed, %0d given of %0d edges, %0d decisions dropped",
             by_mode ? "mode change" : "new command", offset, reports_ended - ended_before,
             reports_given - given_before, skipped, decisions_dropped - decisions_before);
    // the resumed edge fires from about 390 cycles after the arm, so a later drop can follow it
    if (fired > (offset > int'(RESUME_CYCLES) + 4 ? 1 : 0) || skipped != expected ||
        runs != (expected != 0 ? 1 : 0))
      fail($sformatf("%s %0d cycles after the arm: %0d edges in %0d skipped records and %0d fired, expected %0d in %0d",
                     by_mode ? "mode change" : "new command", offset, skipped, runs, fired, expected,
                     expected != 0 ? 1 : 0));
    if (reports_given != given_before + (expected != 0 ? 1 : 0))
      fail($sformatf("the model gave %0d reports", reports_given - given_before));
    if (offset > 4 && offset <= int'(RESUME_CYCLES) + 4 && reports_ended != ended_before + 1)
      fail($sformatf("testbench: the model closed %0d reports at the drop", reports_ended - ended_before));
  endtask

  task automatic skip_verdict();
    $display("tb_pps: %0d fired, %0d skipped pulses, %0d records checked, %0d bus jumps",
             fired_count, skipped_count, records_checked, bus_jumps);
    $display("tb_pps: %0d steps, %0d searches, %0d series reports of %0d edges (longest %0d), %0d closed by a drop",
             steps, searches, reports_given, skipped_edges, longest_run, reports_ended);
    $display("tb_pps: %0d waiting reports given at a late decision of a new series, %0d of them lost",
             reports_forced, forced_lost);
    $display("tb_pps: late edges in open reports %0d, reopened %0d, split %0d; %0d decisions dropped",
             reports_joined, reports_reopened, reports_split, decisions_dropped);
    if (series_reports_lost != 0) fail($sformatf("%0d series reports lost", series_reports_lost));
    if (errors == 0) $display("TEST PASSED");
    else $error("tb_pps failed");
    $finish;
  endtask

  task automatic skip_cases(string mode);
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    set_mode(MODE_FREE);
    wait_cycles(20);
    case (mode)
      "behind": begin
        series_behind(1, 32'($urandom_range(16, 60)), 1);
        series_behind(2, 32'($urandom_range(16, 40)), 1);
        series_behind(15, 32'($urandom_range(16, 40)), 1);
        series_behind(16, 32'($urandom_range(38, 60)), 1);
        series_behind(17, 32'($urandom_range(19, 40)), 1);
        series_behind(1000, 32'($urandom_range(16, 40)), 1);
        series_behind(64'd1 << 32, 32'd16, 1);
        series_behind(64'd1 << 32, 32'($urandom_range(16, 1000)), 1);
        series_behind(64'd1 << 40, 32'($urandom_range(16, 1000)), 0);
        series_behind(1000, 32'($urandom_range(16, 40)), 0);
        for (int k = 0; k < 6; k++)
          series_behind(64'($urandom_range(1, 3000)), 32'($urandom_range(38, 200)), k % 2);
      end
      "jump": begin
        series_jump(1, 0, 0);
        series_jump(2, 0, 0);
        series_jump(1000, 0, 0);
        series_jump(64'd1 << 32, 0, 0);
        series_jump(64'($urandom_range(3, 500)), 1, 0);
        series_jump(64'($urandom_range(3, 500)), 1, 0);
      end
      "rearm", "mode": begin
        int offsets[$] = '{3, 4, 5, 6, 8, 12, 13, 100, 123, 124, 125, 200, 310, 311, 312, 375, 376,
                           377, 379, 380, 381, 382, 420};
        foreach (offsets[k]) search_dropped(mode == "mode", offsets[k]);
        for (int k = 0; k < 8; k++) search_dropped(mode == "mode", $urandom_range(5, 382));
        if (reports_ended < 10) fail("too few reports closed by a drop");
      end
      "held": begin
        series_jump(64'($urandom_range(3, 500)), 0, 1);
        series_jump(64'($urandom_range(3, 500)), 1, 1);
        for (int k = 0; k < 3; k++) series_rejoin();
        series_behind(64'($urandom_range(3, 5000)), 32'($urandom_range(16, 40)), 0);
        series_behind(64'd1 << 32, 32'd16, 0);
      end
      default: fail($sformatf("unknown mode %s", mode));
    endcase
    skip_verdict();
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
    if ($value$plusargs("mode=%s", run_mode)) skip_cases(run_mode);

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
    // they catch up: the one skip report goes into the empty queue ahead of the first fired
    // edge, which fires in its cycle
    set_mode(MODE_FREE);
    for (int round = 0; round < 12; round++) begin
      int lost_pps;
      longint unsigned skipped_before;
      int before_fire;
      lost_pps = lost_total[SOURCE_PPS];
      skipped_before = skipped_edges;
      before_fire = reports_before_fire;
      pps_period = 32'd16 + $urandom_range(0, 8);
      pps_period_frac = $urandom;
      pps_width = 32'd1;
      // the port is held with no record waiting and no edge of the last series about to fire
      next_cycle();
      while (writer_valid || source_queue[SOURCE_PPS].size() != 0 || fire_within(12)) next_cycle();
      ready_random = (round % 2 == 1);
      m_evt_ready  = 1'b0;
      arm_time({{sample_index, slot} - 67'(pps_period * 8 * (2 + round)) -
                67'($urandom_range(0, 200)), 29'($urandom)});
      while (series_fired_since_arm == 0) next_cycle();
      ready_random = 0;
      m_evt_ready  = 1'b1;
      wait_cycles(4 * 24 * 8);
      if (skipped_edges - skipped_before < 64'(2 + round))
        fail($sformatf("past series skipped %0d edges", skipped_edges - skipped_before));
      if (reports_before_fire != before_fire + 1)
        fail($sformatf("round %0d gave %0d reports before its first fired edge", round,
                       reports_before_fire - before_fire));
      if (lost_total[SOURCE_PPS] != lost_pps) fail("past series with a held port lost a record");
      if (report_state != REPORT_NONE) fail("a skip report still waits");
    end
    set_mode(MODE_STEERED);
    wait_cycles(40);
    drain();

    // a new command and a mode change close a search with its open report, and leave a closed
    // report that waits behind a held port waiting; each is written once, and nothing is lost.
    // In rounds 4 and 5 a new series far behind replaces the one whose report waits, and its
    // first late decision gives that report at once, into a queue of one record and then into a
    // full queue, where it is lost and flagged by the next record.
    for (int round = 0; round < 6; round++) begin
      int flagged_before;
      int given_before;
      int lost_before;
      int forced_before;
      int forced_lost_before;
      logic [95:0] series_first;
      flagged_before = lost_flagged[SOURCE_PPS];
      given_before = reports_given;
      lost_before = lost_total[SOURCE_PPS];
      forced_before = reports_forced;
      forced_lost_before = forced_lost;
      m_evt_ready = 1'b0;
      if (round >= 2) begin
        set_mode(MODE_STEERED);
        wait_cycles(4);
        arm_time(past_time());
        wait_cycles(10);
        if (round == 5) begin
          arm_time(past_time());
          wait_cycles(10);
        end
      end
      set_mode(MODE_FREE);
      pps_period = 32'd16;
      wait_cycles(4);
      series_first = far_past_time();
      arm_time(series_first);
      // in round 4 the replacement comes before the resumed edge fires into the queue
      if (round == 4) begin
        wait_cycles(300);
        while (report_state != REPORT_CLOSED) next_cycle();
      end else begin
        wait_cycles(round >= 2 ? 450 : 100);
      end
      if (round >= 2 && report_state != REPORT_CLOSED) fail("testbench: no closed report waits");
      if (round < 2 && report_state != REPORT_OPEN) fail("testbench: no search runs");
      if (round >= 4) arm_time(far_past_time());
      else if (round % 2 == 0) arm_at_lead(200, random_fraction());
      else set_mode(MODE_STEERED);
      wait_cycles(5);
      if (round >= 4 && reports_forced != forced_before + 1)
        fail("testbench: the late decision of the new series gave no waiting report");
      if (round < 4 && report_state != REPORT_CLOSED && reports_given == given_before)
        fail("the report closed by a new command or mode change is neither waiting nor given");
      if (round >= 4) wait_cycles(450);
      m_evt_ready = 1'b1;
      if (round % 2 == 1 && round < 4) arm_at_lead(100, random_fraction());
      wait_cycles(300);
      if (round < 4 && (reports_given != given_before + 1 || lost_total[SOURCE_PPS] != lost_before))
        fail($sformatf("round %0d: %0d reports given and %0d records lost after a %s", round,
                       reports_given - given_before, lost_total[SOURCE_PPS] - lost_before,
                       round % 2 == 0 ? "new command" : "mode change"));
      if (round == 4 && (reports_given != given_before + 2 || forced_lost != forced_lost_before))
        fail("the report given at the late decision of a new series was not written");
      if (round == 5 && (forced_lost != forced_lost_before + 1 || lost_flagged[SOURCE_PPS] == flagged_before))
        fail("the report given into a full queue was not counted and flagged as lost");
      if (round < 2 && ended_time !== series_first)
        fail("the closed report does not carry the time of the first skipped edge");
      set_mode(MODE_STEERED);
      wait_cycles(40);
    end
    set_mode(MODE_STEERED);
    wait_cycles(40);
    drain();

    // a free-running series far in the past catches up while epochs are dropped, and falls
    // behind again at every jump of the bus towards the next epoch; no record is lost while
    // the port is ready
    begin
      int lost_pps;
      int lost_drop;
      int flagged_drop;
      int given_before;
      lost_pps = lost_total[SOURCE_PPS];
      lost_drop = lost_total[SOURCE_DROP];
      flagged_drop = lost_flagged[SOURCE_DROP];
      given_before = reports_given;
      // one position more than 16 samples, so the fired edges move through every slot and the
      // bus finds a slot 0 with no edge armed
      set_mode(MODE_FREE);
      pps_period = 32'd16;
      pps_period_frac = 32'h2000_0000;
      wait_cycles(10);
      start_epochs();
      arm_time(far_past_time());
      wait_epochs(8);
      if (lost_total[SOURCE_PPS] != lost_pps || lost_total[SOURCE_DROP] != lost_drop)
        fail("records lost during the flood with the event port ready");
      if (reports_given == given_before)
        fail("the series gave no skip report");

      // the same with the event port held: dropped-epoch and fired records are lost and counted
      m_evt_ready = 1'b0;
      wait_epochs(5);
      ready_random = 1;
      wait_epochs(3);
      ready_random = 0;
      m_evt_ready  = 1'b1;
      wait_epochs(2);
      stop_epochs();
      if (series_reports_lost != 0) fail("a series lost a skip report");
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
    $display("tb_pps: %0d steps, %0d searches, %0d series reports of %0d edges (longest %0d), %0d closed by a drop",
             steps, searches, reports_given, skipped_edges, longest_run, reports_ended);
    $display("tb_pps: %0d waiting reports given at a late decision of a new series, %0d of them lost",
             reports_forced, forced_lost);
    $display("tb_pps: late edges in open reports %0d, reopened %0d, split %0d; %0d decisions dropped",
             reports_joined, reports_reopened, reports_split, decisions_dropped);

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
