  // ring layout, as firmware programmed it
  localparam int RINGS = 4;
  localparam int RING_REGS = 'h10600;
  localparam int RING_STRIDE = 'h40;
  localparam int RING_BASE_LO = 'h00;
  localparam int RING_BASE_HI = 'h04;
  localparam int RING_SIZE = 'h08;
  localparam int RING_CTRL = 'h0C;
  localparam int RING_CONS = 'h10;
  localparam int RING_PROD = 'h14;
  localparam int RING_ALLOC = 'h18;
  localparam int RING_DROPS = 'h1C;
  localparam int RING_STATUS = 'h20;
  localparam int RING_FAIL = 'h24;
  localparam int MISMATCH_LINES = 40;

  longint unsigned ring_base[RINGS];
  int ring_log2[RINGS];
  int ring_checked[RINGS];
  int ring_compared[RINGS];
  int ring_drops_expected[RINGS];
  bit ring_drop_flag[RINGS];
  bit ring_exact_sequence[RINGS];
  longint ring_last_sequence[RINGS];
  int record_mismatches;
  int word_mismatches;
  int mismatch_lines;

  // published records kept for the replay of the code NCO
  typedef struct {
    int channel;
    longint unsigned first;
    longint unsigned length;
    logic [63:0] position;
    logic [63:0] phase;
    logic [31:0] code_rate;
    bit gps;
  } dump_seen_t;

  typedef struct {
    int channel;
    longint unsigned epoch;
    logic [63:0] phase;
  } latch_seen_t;

  dump_seen_t dumps_seen[$];
  latch_seen_t latches_seen[$];
  int replayed;

  function automatic int ring_slot_bytes(input int ring);
    return ring == 1 ? 128 : 64;
  endfunction

  function automatic int ring_words(input int ring);
    return ring == 1 ? 16 : 8;
  endfunction

  task automatic ring_write(input int ring, input int offset, input logic [31:0] data);
    int address = RING_REGS + RING_STRIDE * ring + offset;
    void'(model_reg_write(address, int'(data), 'hf));
    host.write32(17'(address), data);
  endtask

  task automatic ring_read(input int ring, input int offset, output logic [31:0] data);
    host.read32(17'(RING_REGS + RING_STRIDE * ring + offset), data);
  endtask

  task automatic ring_expect(input int ring, input int offset, input logic [31:0] expected, input string what);
    logic [31:0] seen;
    ring_read(ring, offset, seen);
    if (seen !== expected) fail($sformatf("ring %0d %s reads %0d, expected %0d", ring, what, seen, expected));
  endtask

  task automatic ring_setup(input int ring, input longint unsigned base, input int log2_slots);
    ring_base[ring] = base;
    ring_log2[ring] = log2_slots;
    ring_checked[ring] = 0;
    ring_compared[ring] = 0;
    ring_drops_expected[ring] = 0;
    ring_drop_flag[ring] = 0;
    ring_exact_sequence[ring] = 1;
    ring_last_sequence[ring] = -1;
    ring_write(ring, RING_BASE_LO, 32'(base) & 32'hffff_f000);
    ring_write(ring, RING_BASE_HI, 32'(base >> 32) & 32'hff);
    ring_write(ring, RING_SIZE, 32'(log2_slots));
    ring_write(ring, RING_CONS, 32'd0);
    ring_write(ring, RING_CTRL, 32'd1);
  endtask

  function automatic void mismatch(input string line);
    word_mismatches++;
    if (mismatch_lines < MISMATCH_LINES) $display("mismatch: %s", line);
    mismatch_lines++;
  endfunction

  // mitigation records as they are published: the front-end record after its epoch's channel records, and the
  // mitigation events by kind and sample index
  typedef struct {
    int code;
    int channel;
    longint unsigned index;
  } ifm_event_seen_t;

  int meas_records_at[longint unsigned];
  bit front_end_at[longint unsigned];
  longint unsigned front_end_epochs[$];
  ifm_event_seen_t ifm_events_seen[$];
  int front_end_order_errors;

  function automatic void keep_mitigation(input int ring, input logic [63:0] words[16]);
    if (ring == 0 && words[0][3:0] == 4'd1) begin
      if (front_end_at.exists(words[1])) begin
        front_end_order_errors++;
        $display("mitigation: a measurement record of epoch %0d follows its front-end record", words[1]);
      end
      if (!meas_records_at.exists(words[1])) meas_records_at[words[1]] = 0;
      meas_records_at[words[1]]++;
    end
    if (ring == 0 && words[0][3:0] == 4'd6) begin
      front_end_at[words[1]] = 1;
      front_end_epochs.push_back(words[1]);
    end
    if (ring == 3 && words[0][3:0] == 4'd4 && words[0][23:16] >= 8'h50 && words[0][23:16] <= 8'h53) begin
      ifm_event_seen_t seen;
      seen.code = int'(words[0][23:16]);
      seen.channel = int'(words[0][31:24]);
      seen.index = words[1];
      ifm_events_seen.push_back(seen);
    end
  endfunction

  function automatic void keep_for_replay(input int ring, input logic [63:0] words[16]);
    keep_mitigation(ring, words);
    if (ring == 1) begin
      dump_seen_t dump;
      dump.channel = int'(words[0][23:16]);
      dump.first = words[1];
      dump.length = longint'(words[2][17:0]);
      dump.position = words[2];
      dump.phase = words[4];
      dump.code_rate = words[3][31:0];
      dump.gps = words[0][30];
      dumps_seen.push_back(dump);
    end
    if (ring == 0 && words[0][10]) begin
      latch_seen_t latch;
      latch.channel = int'(words[0][23:16]);
      latch.epoch = words[1];
      latch.phase = words[2];
      latches_seen.push_back(latch);
    end
  endfunction

  // compare one published record with the model's record of the same key
  task automatic check_record(input int ring, input int index);
    longint unsigned address;
    logic [63:0] words[16];
    int match;
    int differs = 0;
    int slot = index & ((1 << ring_log2[ring]) - 1);
    longint sequence_number;

    address = ring_base[ring] + longint'(slot) * longint'(ring_slot_bytes(ring));
    for (int w = 0; w < ring_words(ring); w++) begin
      if (!memory.written(address + 8 * w)) begin
        fail($sformatf("ring %0d record %0d word %0d was published but never written", ring, index, w));
      end
      words[w] = memory.read64(address + 8 * w);
    end

    sequence_number = longint'(words[0][63:32]);
    if (ring_exact_sequence[ring] && sequence_number != longint'(32'(index))) begin
      fail($sformatf("ring %0d record %0d carries sequence number %0d", ring, index, sequence_number));
    end
    if (!ring_exact_sequence[ring] && sequence_number <= ring_last_sequence[ring]) begin
      fail($sformatf("ring %0d record %0d carries sequence number %0d after %0d", ring, index, sequence_number,
                     ring_last_sequence[ring]));
    end
    ring_last_sequence[ring] = sequence_number;
    if (words[0][8] !== ring_drop_flag[ring]) begin
      fail($sformatf("ring %0d record %0d has DROP %0d, expected %0d", ring, index, words[0][8],
                     ring_drop_flag[ring]));
    end
    ring_drop_flag[ring] = 0;

    words[0][63:32] = 32'd0;
    words[0][8] = 1'b0;
    match = model_find_record(ring, longint'(words[0]), longint'(words[1]));
    if (match < 0) begin
      record_mismatches++;
      mismatch($sformatf("ring %0d record %0d (header %h, index %0d) is not in the model", ring, index, words[0],
                         words[1]));
    end else begin
      for (int w = 0; w < ring_words(ring); w++) begin
        if (model_word_ok(ring, match, w, longint'(words[w])) == 0) begin
          differs++;
          mismatch($sformatf("ring %0d record %0d channel %0d index %0d word %0d: seen %h, model %h", ring, index,
                             words[0][23:16], words[1], w, words[w], 64'(model_expected_word(ring, match, w))));
        end
      end
      if (differs != 0) record_mismatches++;
      model_mark_matched(ring, match);
    end
    keep_for_replay(ring, words);
    ring_compared[ring]++;
  endtask

  // check every record published since the last call and hand the slots back
  task automatic ring_drain(input int ring);
    logic [31:0] producer;
    logic [31:0] status;
    ring_read(ring, RING_PROD, producer);
    while (ring_checked[ring] != int'(producer)) begin
      check_record(ring, ring_checked[ring]);
      ring_checked[ring]++;
    end
    ring_write(ring, RING_CONS, producer);
    ring_expect(ring, RING_DROPS, 32'(ring_drops_expected[ring]), "RING_DROPS");
    ring_read(ring, RING_STATUS, status);
    if (status[0] !== 1'b0) fail($sformatf("ring %0d status %h, expected not halted", ring, status));
  endtask

  // the code phase of every latched running channel from the dump that holds its epoch sample
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [63:0] replay_phase(input dump_seen_t dump, input longint unsigned epoch);
    longint unsigned chips_per_code = dump.gps ? 1023 : 4092;
    longint unsigned codes_per_second = dump.gps ? 20 : 25;
    longint unsigned total = longint'(dump.phase[31:0]) + (epoch - dump.first) * longint'(dump.code_rate);
    longint unsigned chip = longint'(dump.phase[43:32]) + (total >> 32);
    longint unsigned code = longint'(dump.position[44:40]) + chip / chips_per_code;
    longint unsigned second = longint'(dump.position[63:48]) + code / codes_per_second;
    logic [63:0] phase;
    phase[31:0] = total[31:0];
    phase[43:32] = 12'(chip % chips_per_code);
    phase[48:44] = 5'(code % codes_per_second);
    phase[63:49] = second[14:0];
    return phase;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic void replay_check(input int expected_minimum);
    int unreplayed = 0;
    replayed = 0;
    foreach (latches_seen[k]) begin
      bit found = 0;
      foreach (dumps_seen[d]) begin
        if (dumps_seen[d].channel == latches_seen[k].channel && dumps_seen[d].first <= latches_seen[k].epoch &&
            latches_seen[k].epoch < dumps_seen[d].first + dumps_seen[d].length) begin
          logic [63:0] phase = replay_phase(dumps_seen[d], latches_seen[k].epoch);
          found = 1;
          replayed++;
          if (phase !== latches_seen[k].phase) begin
            word_mismatches++;
            record_mismatches++;
            $display("replay: channel %0d epoch %0d latched phase %h, NCO replay %h", latches_seen[k].channel,
                     latches_seen[k].epoch, latches_seen[k].phase, phase);
          end
        end
      end
      unreplayed += int'(!found);
    end
    $display("replay: %0d latched code phases replayed from the dumps, %0d without a published dump", replayed,
             unreplayed);
    if (replayed < expected_minimum) begin
      fail($sformatf("only %0d latched code phases replayed, expected at least %0d", replayed, expected_minimum));
    end
  endfunction

  function automatic void scoreboard_verdict();
    if (model_fe_faults() != 0) fail($sformatf("reference model: %s", model_fe_fault_reason()));
    if (record_mismatches != 0) begin
      fail($sformatf("%0d records differ from the model in %0d words", record_mismatches, word_mismatches));
    end
  endfunction

  // pps against the model in every cycle while a test asks for it
  import "DPI-C" function int model_pps_level(input longint cycle);
  import "DPI-C" function int model_pps_fired();
  import "DPI-C" function int model_pps_rises();
  import "DPI-C" function int model_pps_skipped();
  import "DPI-C" function longint model_pps_origin();

  bit pps_check;
  longint pps_cycles_checked;
  int pps_rises;
  logic pps_before;

  always @(negedge clk) begin
    if (pps_check && rst_n) begin
      automatic int expected = model_pps_level(longint'(cycle));
      if (pps !== 1'(expected)) begin
        fail($sformatf("pps is %b in cycle %0d (sample %0d, slot %0d), model %0d", pps, cycle,
                       (longint'(cycle) - model_pps_origin()) >>> 3, (longint'(cycle) - model_pps_origin()) & 7,
                       expected));
      end
      if (pps === 1'b1 && pps_before !== 1'b1) pps_rises <= pps_rises + 1;
      pps_cycles_checked <= pps_cycles_checked + 1;
    end
    pps_before <= pps;
  end

  // a record of a ring as it stands in memory
  task automatic ring_record(input int ring, input int index, output logic [63:0] words[16]);
    int slot = index & ((1 << ring_log2[ring]) - 1);
    longint unsigned address = ring_base[ring] + longint'(slot) * longint'(ring_slot_bytes(ring));
    foreach (words[w]) words[w] = w < ring_words(ring) ? memory.read64(address + 8 * w) : 64'd0;
  endtask

  // every time-mark stamp against the true time of its mark: 0 <= stamp - t < 1/8 sample
  typedef struct {
    longint stamp_edge;
    real time_cycles;
  } mark_sent_t;

  mark_sent_t marks_sent[$];
  int marks_bounded;
  int marks_scanned;

  task automatic check_mark_stamps();
    logic [63:0] words[16];
    while (marks_scanned < ring_checked[3]) begin
      ring_record(3, marks_scanned, words);
      if (words[0][3:0] == 4'd4 && words[0][23:16] == 8'h22) begin
        longint edge_cycle = model_pps_origin() + 8 * longint'(words[1]) + longint'(words[3][31:29]);
        bit found = 0;
        if (words[2] !== words[1] || words[3][28:0] != 29'd0 || words[3][63:32] != 32'd0) begin
          fail($sformatf("time-mark record %0d has words %h %h %h", marks_scanned, words[1], words[2], words[3]));
        end
        foreach (marks_sent[k]) begin
          if (marks_sent[k].stamp_edge == edge_cycle) begin
            real late = real'(edge_cycle) - marks_sent[k].time_cycles;
            found = 1;
            if (late < 0.0 || late >= 1.0) begin
              fail($sformatf("time-mark stamp %0d.%0d/8 is %0.4f sample after its mark", words[1], words[3][31:29],
                             late / 8.0));
            end
            marks_bounded++;
          end
        end
        if (!found) fail($sformatf("time-mark record %0d stamps cycle %0d, where no mark was sent", marks_scanned, edge_cycle));
      end
      marks_scanned++;
    end
  endtask

  `include "scoreboard_chan.svh"
