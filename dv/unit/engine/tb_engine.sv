module tb_engine;

  import "DPI-C" function void model_reset();
  import "DPI-C" function void model_code(
    input int address,
    input int word
  );
  import "DPI-C" function int model_command(
    input int op,
    input int channel,
    input longint index,
    input longint start_index,
    input int second,
    input int epoch,
    input int chip,
    input int frac,
    input int carr,
    input int code_rate,
    input int carr_rate,
    input longint slew,
    input longint mode,
    input int entries,
    input longint since
  );
  import "DPI-C" function void model_update(
    input int channel,
    input int code_rate,
    input int carr_rate,
    input int jump,
    input longint not_before,
    input longint visible_from
  );
  import "DPI-C" function void model_sample(
    input longint index,
    input int sample_i,
    input int sample_q,
    input int latch
  );
  import "DPI-C" function int model_dump(
    output int channel,
    output longint first,
    output int length,
    output longint phase,
    output int epoch,
    output int second,
    output int jumps,
    output int slews,
    output int code_rate,
    output int carr_rate,
    output int flags,
    output int run,
    output int sums[12]
  );
  import "DPI-C" function int model_run(
    output int channel,
    output int tag
  );
  import "DPI-C" function int model_latch(
    output int channel,
    output longint index,
    output int words[8]
  );
  import "DPI-C" function int model_event(
    output int channel,
    output int code,
    output longint index
  );
  import "DPI-C" function int model_late_count(input int channel);
  import "DPI-C" function int model_late_pulse(output int channel);
  import "DPI-C" function int model_issue(input int channel);
  import "DPI-C" function int model_run_tag(input int channel);
  import "DPI-C" function int model_status(input int channel);
  import "DPI-C" function int model_next_boundary(
    input int channel,
    input longint index,
    output longint boundary,
    output int full
  );

  localparam ENGINE = 1;
  localparam CODE_WORDS = 13824;
  localparam longint FIRST_INDEX = 5000;
  localparam longint WORD_SPAN = 64'h1_0000_0000;
  localparam START_LEAD = 64;
  localparam SLEW_LEAD = 64;
  localparam [31:0] RATE_MAX = 32'h0800_0000;
  localparam TAIL_SAMPLES = 4;
  localparam GPS_EPOCH = 32736;
  localparam E1_EPOCH = 130944;
  localparam FETCH_BOUND = 70;

  // decision bits of model_command, above the four bits of the tag
  localparam DECIDE_ACCEPTED = 'h10;
  localparam DECIDE_LATE = 'h20;
  localparam DECIDE_REFUSED = 'h40;
  localparam DECIDE_RUNNING = 'h80;
  localparam DECIDE_PENDING = 'h100;
  localparam DECIDE_WAITING = 'h200;
  localparam DECIDE_ENTRY = 'h400;
  localparam DECIDE_AMBIGUOUS = 'h800;
  localparam DECIDE_MISMATCH = 'h1000;
  localparam DECIDE_LIVE = DECIDE_RUNNING | DECIDE_PENDING | DECIDE_WAITING | DECIDE_ENTRY;

  logic clk;
  logic rst_n;
  logic sample_valid;
  logic [5:0] sample_i;
  logic [5:0] sample_q;
  logic [63:0] sample_index;
  logic [2:0] slot;
  logic latch_now;
  logic cmd_valid;
  logic [4:0] cmd_channel;
  logic [2:0] cmd_op;
  logic [63:0] cmd_index;
  logic [63:0] cmd_start_index;
  logic [64:0] cmd_code_phase;
  logic [31:0] cmd_carr_phase;
  logic [31:0] cmd_code_rate;
  logic [31:0] cmd_carr_rate;
  logic [63:0] cmd_slew;
  logic [63:0] cmd_mode;
  logic upd_valid;
  logic [4:0] upd_channel;
  logic [31:0] upd_code_rate;
  logic [31:0] upd_carr_rate;
  logic [1:0] upd_jump;
  logic [63:0] upd_not_before;
  logic m_code_valid;
  logic m_code_ready;
  logic [13:0] m_code_addr;
  logic m_code_rvalid;
  logic [31:0] m_code_rdata;
  logic [31:0] ch_state;
  logic [63:0] ch_late_count;
  logic mode_applied_valid;
  logic [4:0] mode_applied_channel;
  logic start_late_valid;
  logic [4:0] start_late_channel;
  logic ev_valid;
  logic [4:0] ev_channel;
  logic [7:0] ev_code;
  logic [63:0] ev_index;
  logic latch_valid;
  logic [4:0] latch_channel;
  logic [63:0] latch_sample_index;
  logic [255:0] latch_data;
  logic dump_valid;
  logic [4:0] dump_channel;
  logic [383:0] dump_sums;
  logic [63:0] dump_first_index;
  logic [17:0] dump_length;
  logic [43:0] dump_code_phase;
  logic [4:0] dump_epoch;
  logic [15:0] dump_second;
  logic [7:0] dump_jumps;
  logic [7:0] dump_slews;
  logic [31:0] dump_code_rate;
  logic [31:0] dump_carr_rate;
  logic [7:0] dump_flags;
  logic [3:0] dump_run;
  logic run_valid;
  logic [4:0] run_channel;
  logic [3:0] run_tag;
  logic [79:0] trk_slot_tags;

  always #1 clk = ~clk;

  engine_pair #(
      .ENGINE(ENGINE)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sample_valid        (sample_valid),
      .sample_i            (sample_i),
      .sample_q            (sample_q),
      .sample_index        (sample_index),
      .slot                (slot),
      .latch_now           (latch_now),
      .cmd_valid           (cmd_valid),
      .cmd_channel         (cmd_channel),
      .cmd_op              (cmd_op),
      .cmd_index           (cmd_index),
      .cmd_start_index     (cmd_start_index),
      .cmd_code_phase      (cmd_code_phase),
      .cmd_carr_phase      (cmd_carr_phase),
      .cmd_code_rate       (cmd_code_rate),
      .cmd_carr_rate       (cmd_carr_rate),
      .cmd_slew            (cmd_slew),
      .cmd_mode            (cmd_mode),
      .upd_valid           (upd_valid),
      .upd_channel         (upd_channel),
      .upd_code_rate       (upd_code_rate),
      .upd_carr_rate       (upd_carr_rate),
      .upd_jump            (upd_jump),
      .upd_not_before      (upd_not_before),
      .trk_slot_tags       (trk_slot_tags),
      .m_code_valid        (m_code_valid),
      .m_code_ready        (m_code_ready),
      .m_code_addr         (m_code_addr),
      .m_code_rvalid       (m_code_rvalid),
      .m_code_rdata        (m_code_rdata),
      .ch_state            (ch_state),
      .ch_late_count       (ch_late_count),
      .mode_applied_valid  (mode_applied_valid),
      .mode_applied_channel(mode_applied_channel),
      .start_late_valid    (start_late_valid),
      .start_late_channel  (start_late_channel),
      .run_valid           (run_valid),
      .run_channel         (run_channel),
      .run_tag             (run_tag),
      .ev_valid            (ev_valid),
      .ev_channel          (ev_channel),
      .ev_code             (ev_code),
      .ev_index            (ev_index),
      .latch_valid         (latch_valid),
      .latch_channel       (latch_channel),
      .latch_sample_index  (latch_sample_index),
      .latch_data          (latch_data),
      .dump_valid          (dump_valid),
      .dump_channel        (dump_channel),
      .dump_sums           (dump_sums),
      .dump_first_index    (dump_first_index),
      .dump_length         (dump_length),
      .dump_code_phase     (dump_code_phase),
      .dump_epoch          (dump_epoch),
      .dump_second         (dump_second),
      .dump_jumps          (dump_jumps),
      .dump_slews          (dump_slews),
      .dump_code_rate      (dump_code_rate),
      .dump_carr_rate      (dump_carr_rate),
      .dump_flags          (dump_flags),
      .dump_run            (dump_run)
  );

  // test selection
  string test_mode;
  logic trace;
  string test_mode_fetch;
  int slow_fetch;
  int r2_jump;
  logic r2_e1;
  logic r2_apply;

  // scoreboard
  int errors;
  int dumps_seen;
  int latches_seen;
  int events_seen;
  int full_dumps;
  int jump_dumps;
  int slew_dumps;
  int late_dumps;
  int mode_dumps;
  int cap_dumps;
  int spanning_dumps;
  int carried_dumps;
  longint carry_index;
  longint jump_first[$];
  longint mode_first[$];
  int boundary_latches;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR: %s", what);
  endtask


  // code memory, in-order responses
  logic [31:0] code_memory[CODE_WORDS];
  longint response_due[$];
  logic [31:0] response_data[$];
  longint cycle;
  longint last_due;
  longint present_cycle;
  longint burst_start;
  longint busy_until;
  logic presenting;
  int stall_left;
  int fetch_late;
  longint fetches;

  always @(posedge clk) cycle <= cycle + 1;

  // The slow responder keeps the code memory's bound at its limit: a fetch is answered by
  // 70 cycles after the first presentation of its burst, or 3 cycles after its own
  // presentation when the burst is older than that. Not-ready runs of up to 54 cycles fill
  // the rest.
  always @(posedge clk) begin
    longint deadline;
    longint due;
    logic   accept;
    accept   = rst_n && m_code_valid && m_code_ready;
    deadline = 0;
    if (rst_n && m_code_valid && !presenting) begin
      present_cycle = cycle;
      if (response_due.size() == 0 && cycle > busy_until) burst_start = cycle;
    end
    if (m_code_valid) begin
      deadline = present_cycle + FETCH_BOUND;
      if (burst_start + FETCH_BOUND < deadline) deadline = burst_start + FETCH_BOUND;
      if (deadline < present_cycle + 3) deadline = present_cycle + 3;
    end
    if (!rst_n) begin
      response_due.delete();
      response_data.delete();
      presenting = 1'b0;
      stall_left = 0;
    end else if (accept) begin
      if (m_code_addr >= CODE_WORDS) fail($sformatf("code fetch outside memory: %0d", m_code_addr));
      fetches++;
      if (slow_fetch != 0) begin
        due = deadline - $urandom_range(0, 16);
        if (due < cycle + 2) due = cycle + 2;
      end else begin
        due = cycle + $urandom_range(2, 40);
      end
      if (due <= last_due) due = last_due + 1;
      if (slow_fetch != 0 && due > deadline) fetch_late++;
      last_due   = due;
      busy_until = due;
      response_due.push_back(due);
      response_data.push_back(code_memory[m_code_addr%CODE_WORDS]);
      presenting = 1'b0;
    end else begin
      presenting = m_code_valid;
    end

    if (slow_fetch == 0) begin
      m_code_ready <= ($urandom_range(0, 3) != 0);
    end else begin
      if (stall_left == 0 && $urandom_range(0, 15) == 0) stall_left = $urandom_range(16, 54);
      if (stall_left > 0) stall_left--;
      // the request in hand is taken in time for the burst to finish by its deadline
      if (m_code_valid && !accept && cycle + 18 >= deadline) stall_left = 0;
      m_code_ready <= (stall_left == 0) && ($urandom_range(
          0, 3
      ) != 0 || m_code_valid && !accept && cycle + 18 >= deadline);
    end
    m_code_rvalid <= 1'b0;
    if (rst_n && response_due.size() != 0 && response_due[0] <= cycle) begin
      void'(response_due.pop_front());
      m_code_rvalid <= 1'b1;
      m_code_rdata  <= response_data.pop_front();
    end
  end


  always @(posedge clk) begin
    int channel, length, epoch, second, jumps, slews, code_rate, carr_rate, flags, run;
    int sums [12];
    int words[ 8];
    int code;
    longint first, phase, index;
    if (rst_n && dump_valid) begin
      dumps_seen++;
      if (trace)
        $display(
            "trace: dump ch %0d first %0d len %0d flags %h jumps %0d slews %0d",
            dump_channel,
            dump_first_index,
            dump_length,
            dump_flags,
            dump_jumps,
            dump_slews
        );
      if (!model_dump(
              channel,
              first,
              length,
              phase,
              epoch,
              second,
              jumps,
              slews,
              code_rate,
              carr_rate,
              flags,
              run,
              sums
          )) begin
        fail($sformatf("unexpected dump of channel %0d at %0d", dump_channel, dump_first_index));
      end else begin
        if (dump_channel != 5'(ENGINE * 8 + channel) || dump_first_index != 64'(first) ||
            dump_length != 18'(length) || dump_code_phase != 44'(phase) ||
            dump_epoch != 5'(epoch) || dump_second != 16'(second) ||
            dump_jumps != 8'(jumps) || dump_slews != 8'(slews) ||
            dump_code_rate != 32'(code_rate) || dump_carr_rate != 32'(carr_rate) ||
            dump_flags != 8'(flags) || dump_run != 4'(run)) begin
          fail($sformatf(
               "dump header: seen ch %0d first %0d len %0d phase %h K %0d N %0d j %0d s %0d rates %h %h flags %h run %0d; expected ch %0d first %0d len %0d phase %h K %0d N %0d j %0d s %0d rates %h %h flags %h run %0d",
               dump_channel,
               dump_first_index,
               dump_length,
               dump_code_phase,
               dump_epoch,
               dump_second,
               dump_jumps,
               dump_slews,
               dump_code_rate,
               dump_carr_rate,
               dump_flags,
               dump_run,
               ENGINE * 8 + channel,
               first,
               length,
               phase[43:0],
               epoch,
               second,
               jumps,
               slews,
               code_rate,
               carr_rate,
               flags,
               run
               ));
        end
        for (int k = 0; k < 12; k++) begin
          if (dump_sums[k*32+:32] != 32'(sums[k])) begin
            fail($sformatf(
                 "dump sum %0d of channel %0d first %0d: seen %0d expected %0d",
                 k,
                 channel,
                 first,
                 $signed(
                     dump_sums[k*32+:32]
                 ),
                 sums[k]
                 ));
          end
        end
        if (!flags[0]) full_dumps++;
        if (flags[4]) jump_dumps++;
        if (flags[5]) slew_dumps++;
        if (flags[3]) late_dumps++;
        if (flags[2]) mode_dumps++;
        if (length == 262143) cap_dumps++;
        if (first < carry_index && first + longint'(length) > carry_index) spanning_dumps++;
        if (first >= carry_index) carried_dumps++;
      end
    end
    if (rst_n && latch_valid) begin
      latches_seen++;
      if (!model_latch(channel, index, words)) begin
        fail("unexpected latch record");
      end else if (latch_channel != 5'(ENGINE * 8 + channel) ||
                   latch_sample_index != 64'(index) ||
                   latch_data != {words[7], words[6], words[5], words[4], words[3], words[2],
                                  words[1], words[0]}) begin
        fail($sformatf(
             "latch of channel %0d at %0d: seen %h expected %h",
             channel,
             index,
             latch_data,
             {
               words[7], words[6], words[5], words[4], words[3], words[2], words[1], words[0]
             }
             ));
      end
    end
    if (rst_n && run_valid) begin
      if (!model_run(channel, run)) begin
        fail("unexpected run tag pulse");
      end else if (run_channel != 5'(ENGINE * 8 + channel) || run_tag != 4'(run)) begin
        fail($sformatf("run tag pulse: seen %0d %0d expected %0d %0d", run_channel, run_tag,
                       ENGINE * 8 + channel, run));
      end
    end
    if (rst_n && start_late_valid) begin
      if (!model_late_pulse(channel)) begin
        fail("unexpected start_late_valid pulse");
      end else if (start_late_channel != 5'(ENGINE * 8 + channel)) begin
        fail($sformatf("start_late_valid pulse: seen channel %0d expected %0d", start_late_channel,
                       ENGINE * 8 + channel));
      end
    end
    if (rst_n && ev_valid) begin
      events_seen++;
      if (!model_event(channel, code, index)) begin
        fail("unexpected event");
      end else if (ev_channel != 5'(ENGINE * 8 + channel) || ev_code != 8'(code) ||
                   ev_index != 64'(index)) begin
        fail($sformatf(
             "event: seen %0d %h %0d expected %0d %h %0d",
             ev_channel,
             ev_code,
             ev_index,
             ENGINE * 8 + channel,
             code,
             index
             ));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && dump_valid && dump_flags[4]) jump_first.push_back(dump_first_index);
    if (rst_n && dump_valid && dump_flags[2]) mode_first.push_back(dump_first_index);
  end

  // loop processor stand-in: one update after every full dump, some with jumps, some late
  longint pending_due[8];
  int pending_jump[8];
  longint pending_not_before[8];
  logic [31:0] channel_rate[8];
  logic loop_enable;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < 8; k++) pending_due[k] <= 0;
    end else if (loop_enable && dump_valid && !dump_flags[0]) begin
      int s;
      int draw;
      s = dump_channel[2:0];
      draw = $urandom_range(0, 99);
      pending_due[s] <= dump_first_index + dump_length + $urandom_range(2, 200);
      pending_jump[s] <= draw < 25 ? 1 : draw < 50 ? 2 : 0;
      pending_not_before[s] <= draw >= 90 ? dump_first_index : dump_first_index + dump_length + 64;
    end
  end


  // dm_trk stand-in: two dump entries per channel. A dump seen in cycle d is written in cycle
  // d + 1 and its entry is valid from d + 2, a read in cycle r frees the entry from r + 1, and
  // trk_slot_tags shows the entry state one cycle late. The stand-in's own reads are chosen
  // READ_LEAD cycles ahead, so when a command is planned the port value of its arrival cycle
  // is already fixed. Entry times are in values of the cycle counter.
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;
  localparam READ_LEAD = 4;
  localparam READ_SPACING = 16;
  localparam HOLD_LIMIT = 13248;

  typedef struct {
    longint from;
    longint to;
    longint due;
    int tag;
    logic start;
  } entry_t;
  entry_t entries[8][2][$];
  logic entry_hold[8];
  int entry_pick[8];
  longint last_read;
  int read_pointer;
  int entry_writes;
  int entry_reads;
  int entry_overruns;
  int entry_used[2];

  function automatic int entry_at(int s, int e, longint at);
    for (int k = 0; k < entries[s][e].size(); k++) begin
      if (entries[s][e][k].from <= at && at <= entries[s][e][k].to) return k;
    end
    return -1;
  endfunction

  function automatic logic [9:0] slot_tags_at(int s, longint at);
    logic [9:0] value = '0;
    for (int e = 0; e < 2; e++) begin
      int k = entry_at(s, e, at);
      if (k >= 0) value[5*e+:5] = {1'b1, 4'(entries[s][e][k].tag)};
    end
    return value;
  endfunction

  // the older entry that no read has been planned for yet
  function automatic int open_entry(int s, longint at, output int index);
    int pick = -1;
    index = -1;
    for (int e = 0; e < 2; e++) begin
      int k = entry_at(s, e, at);
      if (k >= 0 && entries[s][e][k].to == NEVER &&
          (pick < 0 || entries[s][e][k].from < entries[s][pick][index].from)) begin
        pick  = e;
        index = k;
      end
    end
    return pick;
  endfunction

  task automatic trk_write(input longint d, input int s, input int tag, input logic start);
    int free_entries[$];
    entry_t fresh;
    int e;
    fresh.from = d + 2;
    fresh.to = NEVER;
    fresh.due = d + 2 + $urandom_range(16, 400);
    fresh.tag = tag;
    fresh.start = start;
    for (int k = 0; k < 2; k++) begin
      if (entry_at(s, k, d + 1) < 0) free_entries.push_back(k);
    end
    if (free_entries.size() != 0) begin
      e = free_entries[$urandom_range(0, free_entries.size() - 1)];
      foreach (free_entries[k]) if (free_entries[k] == entry_pick[s]) e = entry_pick[s];
      entries[s][e].push_back(fresh);
      entry_writes++;
      entry_used[e]++;
      return;
    end
    entry_overruns++;
    if (!start) return;
    // a START dump replaces the newer entry that holds no START dump, or the newer one
    begin
      int k0 = entry_at(s, 0, d + 1);
      int k1 = entry_at(s, 1, d + 1);
      logic newer1 = entries[s][1][k1].from > entries[s][0][k0].from;
      logic start0 = entries[s][0][k0].start;
      logic start1 = entries[s][1][k1].start;
      int k;
      if (start0 != start1) e = start0 ? 1 : 0;
      else e = newer1 ? 1 : 0;
      k = e ? k1 : k0;
      if (entries[s][e][k].to != NEVER && entries[s][e][k].to > d + 1)
        fresh.to = entries[s][e][k].to;
      entries[s][e][k].to = d + 1;
      entries[s][e].push_back(fresh);
      entry_writes++;
    end
  endtask

  task automatic trk_read(input int s, input longint r);
    int index;
    int e = open_entry(s, r, index);
    if (e < 0) begin
      fail($sformatf("stand-in: no entry of channel %0d to read at %0d", s, r));
      return;
    end
    if (r - last_read < READ_SPACING && last_read - r < READ_SPACING)
      fail($sformatf("stand-in: reads at %0d and %0d are closer than %0d cycles", last_read, r,
                     READ_SPACING));
    entries[s][e][index].to = r;
    last_read = r;
    entry_reads++;
  endtask

  // one step per cycle, at the edge that ends cycle k
  task automatic trk_step(input longint k);
    logic [79:0] value;
    if (!rst_n) begin
      for (int s = 0; s < 8; s++) begin
        for (int e = 0; e < 2; e++) entries[s][e].delete();
      end
      trk_slot_tags <= '0;
      return;
    end
    for (int s = 0; s < 8; s++) begin
      for (int e = 0; e < 2; e++) begin
        for (int j = 0; j < entries[s][e].size(); j++) begin
          if (entries[s][e][j].to == NEVER && k - entries[s][e][j].from > HOLD_LIMIT)
            fail($sformatf("stand-in: dump of channel %0d waited past %0d cycles", s, HOLD_LIMIT));
        end
        while (entries[s][e].size() != 0 && entries[s][e][0].to < k - 8)
          void'(entries[s][e].pop_front());
      end
    end
    if (dump_valid) trk_write(k, int'(dump_channel[2:0]), int'(dump_run), dump_flags[1]);
    if (k + READ_LEAD - last_read >= READ_SPACING) begin
      for (int j = 0; j < 8; j++) begin
        int s = (read_pointer + j) % 8;
        int index;
        int e = open_entry(s, k + READ_LEAD, index);
        if (!entry_hold[s] && e >= 0 && entries[s][e][index].due <= k + READ_LEAD) begin
          trk_read(s, k + READ_LEAD);
          read_pointer = (s + 1) % 8;
          break;
        end
      end
    end
    for (int s = 0; s < 8; s++) value[10*s+:10] = slot_tags_at(s, k);
    trk_slot_tags <= value;
  endtask

  // stimulus
  int seed;
  longint first_index;
  int carry_commands;
  int zero_rate_channel;
  longint reset_rel;
  int reset_cycles;
  logic stepping;
  logic reset_next;
  longint next_index;
  longint current_index;
  longint end_index;
  longint start_at;
  longint r2_boundary;

  always @(posedge clk) begin
    if (rst_n && latch_valid && latch_sample_index == r2_boundary) boundary_latches++;
  end

  typedef struct {
    longint index;
    int op;
    int channel;
    longint start_index;
    int second;
    int epoch;
    int chip;
    int frac;
    int code_rate;
    longint slew;
    longint mode;
  } planned_t;
  planned_t planned[$];
  longint cluster_until[8];
  int clusters;

  function automatic longint mode_word(int pilot_replica, int data_replica, int pilot_slot,
                                       int data_slot, int early, int very);
    return longint'(pilot_replica) | (longint'(data_replica) << 2) | (longint'(pilot_slot) << 4) |
        (longint'(data_slot) << 12) | (longint'(early) << 20) | (longint'(very) << 36);
  endfunction

  // The register file puts a command on the bus two cycles after its handshake, and its index
  // is the sample of the handshake. Some commands take one cycle more, still within the sample's
  // window of t0(c) + 2 to t0(c) + 9, so that every arrival offset is exercised.
  typedef struct {
    longint at;
    int op;
    int channel;
    longint index;
    longint start_index;
    logic [64:0] phase;
    int carr;
    int code_rate;
    int carr_rate;
    longint slew;
    longint mode;
    longint arrival;
    int decision;
    logic [9:0] entries;
  } bus_command_t;
  bus_command_t bus_queue[$];
  bus_command_t arrivals[$];
  longint iteration;
  longint last_issue;
  longint strobe_iteration;
  logic exact_arrival;
  int read_gap;
  int decision_last;
  int arrivals_exact;
  int arrivals_seen;

  // the last cycle in which ch_state showed each channel running, in values of the cycle counter
  localparam longint LONG_AGO = -(64'sd1 <<< 40);
  longint running_seen[8];

  task automatic watch_running();
    for (int s = 0; s < 8; s++) begin
      if (!rst_n) running_seen[s] = LONG_AGO;
      else if (ch_state[4*s]) running_seen[s] = cycle;
    end
  endtask

  function automatic logic entry_live(logic [9:0] entries, int tag);
    return entries[4] && entries[3:0] == 4'(tag) || entries[9] && entries[8:5] == 4'(tag);
  endfunction

  task automatic command(input int op, input int channel, input longint start_index,
                         input int second, input int epoch, input int chip, input int frac,
                         input int carr, input int code_rate, input int carr_rate,
                         input longint slew, input longint mode);
    bus_command_t b;
    b.at = iteration + 2;
    if (!exact_arrival && iteration - strobe_iteration <= 6 && $urandom_range(0, 1) == 1) b.at++;
    b.op = op;
    b.channel = channel;
    b.index = current_index;
    b.start_index = start_index;
    b.phase = {16'(second), 5'(epoch), 12'(chip), 32'(frac)};
    b.carr = carr;
    b.code_rate = code_rate;
    b.carr_rate = carr_rate;
    b.slew = slew;
    b.mode = mode;

    // the entries that trk_slot_tags will show in the arrival cycle
    b.arrival = cycle + (b.at - iteration) + 1;
    if (read_gap > 0) trk_read(channel, b.arrival - read_gap);
    b.entries = slot_tags_at(channel, b.arrival - 1);

    decision_last = model_command(op, channel, current_index, start_index, second, epoch, chip,
                                  frac, carr, code_rate, carr_rate, slew, mode, int'(b.entries),
                                  b.arrival - running_seen[channel]);
    b.decision = decision_last;
    bus_queue.push_back(b);
    last_issue = iteration;
    if (trace)
      $display(
          "trace: cycle %0d slot %0d command %0d ch %0d index %0d start %0d slew %h mode %h decision %h entries %h",
          cycle,
          slot,
          op,
          channel,
          current_index,
          start_index,
          slew,
          mode,
          decision_last,
          b.entries
      );
    if ((decision_last & DECIDE_AMBIGUOUS) != 0)
      fail($sformatf(
           "command %0d of channel %0d at %0d: the refusal depends on the arrival cycle (decision %h)",
           op, channel, current_index, decision_last));
    if ((decision_last & DECIDE_MISMATCH) != 0)
      fail($sformatf(
           "command %0d of channel %0d at %0d: ch_state last showed the channel running %0d cycles before the arrival, which the model's samples do not allow (decision %h)",
           op, channel, current_index, b.arrival - running_seen[channel], decision_last));
  endtask

  // the port value that the model was given must be the one the command meets
  task automatic arrival_check();
    if (arrivals.size() != 0 && arrivals[0].arrival == cycle) begin
      bus_command_t b = arrivals.pop_front();
      logic [9:0] seen = trk_slot_tags[10*b.channel+:10];
      int tag = b.decision & 15;
      if (!cmd_valid)
        fail($sformatf("command of channel %0d not on the bus in cycle %0d", b.channel, cycle));
      if ((b.op == 1 || b.op == 2) && entry_live(seen, tag) != entry_live(b.entries, tag))
        fail($sformatf("trk_slot_tags of channel %0d in cycle %0d: planned %h seen %h, tag %0d",
                       b.channel, cycle, b.entries, seen, tag));
      if (seen == b.entries) arrivals_exact++;
      arrivals_seen++;
    end
  endtask

  task automatic update(input int s, input longint n, input int rate, input int jump,
                        input longint not_before);
    int carrier_rate = $urandom;
    if (trace)
      $display(
          "trace: cycle %0d update ch %0d index %0d jump %0d not before %0d",
          cycle,
          s,
          n,
          jump,
          not_before
      );
    upd_valid <= 1'b1;
    upd_channel <= 5'(ENGINE * 8 + s);
    upd_code_rate <= rate;
    upd_carr_rate <= carrier_rate;
    upd_jump <= 2'(jump);
    upd_not_before <= not_before;
    model_update(s, rate, carrier_rate, jump, not_before, s == 0 ? n + 1 : n);
  endtask

  function automatic longint random_mode(int s);
    int long_code = s < 5;
    int slot_number = long_code ? 100 + s : 2 * s;
    return mode_word(
        $urandom_range(
            0, 3
        ),
        $urandom_range(
            0, 3
        ),
        slot_number,
        long_code ? slot_number : slot_number + 1,
        $urandom_range(
            0, 16'h9000
        ),
        $urandom_range(
            0, 16'hffff)
    );
  endfunction

  task automatic start_channel(input int s, input longint at);
    int long_code = s < 5;
    int length = long_code ? 1023 : 4092;
    int period = long_code ? 20 : 25;
    int rate = (s == zero_rate_channel) ? 0 : int'(RATE_MAX) - $urandom_range(0, 4095);
    command(1, s, at, $urandom_range(0, 65535), period - 1, length - 1 - $urandom_range(0, 3),
            $urandom, $urandom, rate, $urandom_range(0, 32'h00ff_ffff) - 32'h0080_0000, 0,
            random_mode(s));
    channel_rate[s] = rate;
  endtask

  // Commands written in the last 64 samples before the index carries into bit 32, so that
  // their leads c + 4 and c + 64 carry into the high half.
  task automatic carry_stimulus(input longint n, output logic issued);
    longint to_carry = WORD_SPAN - n % WORD_SPAN;
    issued = 1'b1;
    case (to_carry)
      60: command(3, 0, 0, 0, 0, 0, 0, 0, 0, 0, {-32'sd5, 32'h4000_0000}, 0);
      50: start_channel(1, n + START_LEAD);
      40: begin
        longint mode = mode_word(
            $urandom_range(
                0, 3
            ),
            $urandom_range(
                0, 3
            ),
            122,
            122,
            $urandom_range(
                0, 32'h8000
            ),
            $urandom_range(
                0, 32'h8000)
        );
        command(4, 2, 0, 0, 0, 0, 0, 0, 0, 0, 0, mode);
      end
      4: start_channel(6, n + START_LEAD);
      3: command(2, 3, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
      2: command(1, 5, n + START_LEAD - 1, 0, 0, 0, 0, 0, int'(RATE_MAX), 0, 0, random_mode(5));
      1: command(3, 4, 0, 0, 0, 0, 0, 0, 0, 0, -64'sd2 * 1023 <<< 32, 0);
      default: issued = 1'b0;
    endcase
    if (issued) carry_commands++;
  endtask

  // one action per strobe at most, chosen from the sample index
  task automatic random_stimulus(input longint n);
    int s;
    longint rel = n - first_index;
    logic carried;
    carry_stimulus(n, carried);
    if (carried) return;
    for (s = 0; s < 8; s++) begin
      if (pending_due[s] != 0 && n >= pending_due[s]) begin
        int rate = channel_rate[s] + $urandom_range(0, 2000) - 1000;
        if (32'(rate) > RATE_MAX) rate = RATE_MAX;
        update(s, n, rate, pending_jump[s], pending_not_before[s]);
        pending_due[s] = 0;
        return;
      end
    end
    if (rel >= 10 && rel < 18) begin
      start_channel(int'(rel - 10), n + 70 + 13 * (rel - 10));
    end else if (reset_rel >= 0 && rel >= reset_rel + 10 && rel < reset_rel + 17) begin
      start_channel(int'(rel - reset_rel - 9), n + 70 + 13 * (rel - reset_rel - 10));
    end else if (rel == 40) begin
      command(1, 6, n + 63, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    end else if (rel == 20011) begin
      command(3, 5, 0, 0, 0, 0, 0, 0, 0, 0, {-32'sd3, 32'h9000_0000}, 0);
    end else if (rel == 35017) begin
      command(3, 6, 0, 0, 0, 0, 0, 0, 0, 0, -64'sd7 * 4092 <<< 32, 0);
    end else if (rel == 50023) begin
      command(3, 7, 0, 0, 0, 0, 0, 0, 0, 0, {-32'sd250000, 32'h0000_1234}, 0);
    end else if (rel == 65029) begin
      command(3, 4, 0, 0, 0, 0, 0, 0, 0, 0, {32'sd31000, 32'hffff_0000}, 0);
    end else if (rel == 140021) begin
      command(3, 4, 0, 0, 0, 0, 0, 0, 0, 0, {-32'sd2147483648, 32'h0}, 0);
    end else if (rel == 150013) begin
      command(4, 5, 0, 0, 0, 0, 0, 0, 0, 0, 0, mode_word(2, 3, 60, 61, 16'h4000, 16'h8000));
    end else if (rel % 3001 == 0 && rel > 0) begin
      s = $urandom_range(0, 3);
      case ($urandom_range(
          0, 5
      ))
        0:
        command(3, s, 0, 0, 0, 0, 0, 0, 0, 0, {32'($urandom_range(0, 2000)) - 32'd1000, $urandom},
                0);
        1:
        command(3, s, 0, 0, 0, 0, 0, 0, 0, 0, longint'($signed($urandom_range(0, 10)
                ) - 5) * (s < 5 ? 1023 : 4092) <<< 32, 0);
        2:
        command(4, s, 0, 0, 0, 0, 0, 0, 0, 0, 0, mode_word(
                $urandom_range(
                    0, 3
                ),
                $urandom_range(
                    0, 3
                ),
                s < 5 ? 100 + s : 2 * s,
                s < 5 ? 100 + s : 2 * s + 1,
                $urandom_range(
                    0, 16'hffff
                ),
                $urandom_range(
                    0, 16'hffff)
                ));
        3:
        command(4, s, 0, 0, 0, 0, 0, 0, 0, 0, 0, mode_word(
                $urandom_range(
                    0, 3
                ),
                $urandom_range(
                    0, 3
                ),
                s < 5 ? 110 + s : 2 * s + 40,
                s < 5 ? 110 + s : 2 * s + 41,
                $urandom_range(
                    0, 16'hffff
                ),
                $urandom_range(
                    0, 16'hffff)
                ));
        4: command(2, s, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        default: start_channel(s, n + 64 + $urandom_range(0, 300));
      endcase
    end
  endtask

  // R2: every channel crosses into chip 0 of both codes in the same sample, where a loop
  // update's jump applies on all eight. With code=e1 the codes are 4,092 chips long and that
  // sample is also the secondary-code wrap. With apply, an ordinary MODE of every channel is
  // due there too, in the sample of the measurement latch.
  function automatic longint r2_mode(int s);
    return mode_word(
        $urandom_range(
            0, 3
        ),
        $urandom_range(
            0, 3
        ),
        r2_e1 ? 20 + 2 * s : 100 + s,
        r2_e1 ? 21 + 2 * s : 116 + s,
        $urandom_range(
            0, 16'h8000
        ),
        16'h8000
    );
  endfunction

  task automatic r2_stimulus(input longint n);
    longint rel = n - first_index;
    int frac = -int'(RATE_MAX) - int'(RATE_MAX / 2);
    if (rel >= 10 && rel < 18) begin
      int s = int'(rel - 10);
      command(1, s, start_at, $urandom_range(0, 65535), r2_e1 ? 23 : $urandom_range(0, 19),
              r2_e1 ? 4091 : 1022, frac, $urandom, int'(RATE_MAX),
              $urandom_range(0, 32'h00ff_ffff) - 32'h0080_0000, 0, r2_mode(s));
    end else if (n >= r2_boundary - 48 && n < r2_boundary - 40) begin
      update(int'(n - (r2_boundary - 48)), n, int'(RATE_MAX), r2_jump, r2_boundary - 60);
    end else if (r2_apply && n >= r2_boundary - 32 && n < r2_boundary - 24) begin
      command(4, int'(n - (r2_boundary - 32)), 0, 0, 0, 0, 0, 0, 0, 0, 0,
              r2_mode(int'(n - (r2_boundary - 32))));
    end
  endtask

  // R1: backward slews of whole code periods across the secondary wrap, and fractional ones
  // at the code wrap, each applied at the end of a full integration
  longint wrap_slew [8][3];
  longint wrap_issue[8][3];

  task automatic wrap_plan();
    longint e1_first = start_at + 2 + E1_EPOCH;
    longint gps_first = start_at + 2 + GPS_EPOCH;
    for (int s = 0; s < 8; s++) begin
      for (int k = 0; k < 3; k++) wrap_issue[s][k] = -1;
    end
    wrap_slew[0][0] = -64'sd3 * 4092 <<< 32;
    wrap_slew[1][0] = -64'sd27 * 4092 <<< 32;
    wrap_slew[2][0] = {-32'sd1, 32'hb333_3333};
    wrap_slew[3][0] = {-32'sd8185, 32'hb333_3333};
    for (int s = 0; s < 4; s++) wrap_issue[s][0] = e1_first - 5000 - 7 * s;
    wrap_slew[4][0] = -64'sd3 * 1023 <<< 32;
    wrap_slew[4][1] = {-32'sd1, 32'hb333_3333};
    wrap_slew[4][2] = {-32'sd1024, 32'h8000_0000};
    wrap_slew[5][0] = -64'sd20 * 1023 <<< 32;
    wrap_slew[5][1] = {-32'sd21484, 32'h1999_999a};
    wrap_slew[6][0] = {-32'sd1, 32'h8000_0000};
    wrap_slew[7][0] = {-32'sd1023, 32'h8000_0000};
    for (int s = 4; s < 8; s++) wrap_issue[s][0] = gps_first - 5000 - 7 * s;
    wrap_issue[4][1] = gps_first + 1000;
    wrap_issue[4][2] = gps_first + GPS_EPOCH + 1000;
    wrap_issue[5][1] = gps_first + 1007;
  endtask

  task automatic wrap_stimulus(input longint n);
    longint rel = n - first_index;
    int frac = -int'(RATE_MAX) - int'(RATE_MAX / 2);
    if (rel >= 10 && rel < 18) begin
      int s = int'(rel - 10);
      int long_code = s >= 4;
      command(1, s, start_at, 0, long_code ? 19 : 24, long_code ? 1022 : 4091, frac, $urandom,
              int'(RATE_MAX), $urandom_range(0, 32'h00ff_ffff) - 32'h0080_0000, 0, mode_word(
              $urandom_range(
                  0, 3
              ),
              $urandom_range(
                  0, 3
              ),
              long_code ? 100 + s : 2 * s,
              long_code ? 116 + s : 2 * s + 1,
              $urandom_range(
                  0, 16'h8000
              ),
              $urandom_range(
                  0, 16'h8000)
              ));
      return;
    end
    for (int s = 0; s < 8; s++) begin
      for (int k = 0; k < 3; k++) begin
        if (wrap_issue[s][k] == n) begin
          command(3, s, 0, 0, 0, 0, 0, 0, 0, 0, wrap_slew[s][k], 0);
          return;
        end
      end
    end
  endtask

  // commands on one channel close to its boundary: either issued within four samples of each
  // other with one on the boundary sample, or due within four samples with one due there
  task automatic plan(input longint index, input int op, input int s, input longint start_index,
                      input longint slew, input longint mode);
    planned_t p;
    int long_code = s < 5;
    p.index = index;
    p.op = op;
    p.channel = s;
    p.start_index = start_index;
    p.second = $urandom_range(0, 65535);
    p.epoch = long_code ? 19 : 24;
    p.chip = (long_code ? 1022 : 4091) - $urandom_range(0, 2);
    p.frac = $urandom;
    p.code_rate = int'(RATE_MAX) - $urandom_range(0, 4095);
    p.slew = slew;
    p.mode = mode;
    planned.push_back(p);
    if (index + 8 > cluster_until[s]) cluster_until[s] = index + 8;
  endtask

  function automatic longint random_slew(int s);
    int length = s < 5 ? 1023 : 4092;
    case ($urandom_range(
        0, 2
    ))
      0: return longint'($signed($urandom_range(0, 6)) - 3) * length <<< 32;
      1: return {32'($signed($urandom_range(0, 6)) - 3), $urandom};
      default: return {32'($signed($urandom_range(0, 1)) - 1), 32'h8000_0000};
    endcase
  endfunction

  function automatic longint cluster_mode(int s);
    int long_code = s < 5;
    int slot_number = long_code ? 100 + s : 2 * s;
    if ($urandom_range(0, 1) == 0) slot_number = long_code ? 110 + s : 2 * s + 40;
    return mode_word(
        $urandom_range(
            0, 3
        ),
        $urandom_range(
            0, 3
        ),
        slot_number,
        long_code ? slot_number : slot_number + 1,
        $urandom_range(
            0, 16'h9000
        ),
        $urandom_range(
            0, 16'hffff)
    );
  endfunction

  task automatic cluster_stimulus(input longint n);
    for (int s = 0; s < 8; s++) begin
      if (pending_due[s] != 0 && n >= pending_due[s]) begin
        int rate = channel_rate[s] + $urandom_range(0, 2000) - 1000;
        if (32'(rate) > RATE_MAX) rate = RATE_MAX;
        update(s, n, rate, pending_jump[s], pending_not_before[s]);
        pending_due[s] = 0;
        break;
      end
    end
    for (int s = 0; s < 8; s++) begin
      longint boundary;
      int full;
      int state;
      if (cluster_until[s] >= n) continue;
      state = model_next_boundary(s, n - 1, boundary, full);
      if (state == 0) begin
        plan(n + 1 + $urandom_range(0, 40), 1, s, n + 120 + $urandom_range(0, 200), 0, cluster_mode(
             s));
        channel_rate[s] = int'(RATE_MAX);
      end else if ($urandom_range(0, 1) == 0 && boundary >= n + 6 && boundary < n + 64) begin
        longint base = boundary - $urandom_range(0, 4);
        int on_boundary = $urandom_range(0, 3);
        int ops[4] = '{1, 2, 3, 4};
        ops.shuffle();
        for (int k = 0; k < 4; k++) begin
          longint at = (k == on_boundary) ? boundary : base + $urandom_range(0, 4);
          if (ops[k] == 1 && $urandom_range(0, 1) == 0) continue;
          plan(at, ops[k], s, at + ($urandom_range(0, 7) == 0 ? 60 : 64 + $urandom_range(0, 150)),
               random_slew(s), cluster_mode(s));
        end
        clusters++;
      end else if (boundary >= n + 72 && boundary < n + 300) begin
        // due within four samples: STOP and MODE need 4 samples, SLEW and slot MODE 64
        longint base = boundary - $urandom_range(0, 4);
        int on_boundary = $urandom_range(0, 3);
        for (int k = 0; k < 4; k++) begin
          longint due = (k == on_boundary) ? boundary : base + $urandom_range(0, 4);
          longint mode = cluster_mode(s);
          case (k)
            0:
            if (full || $urandom_range(0, 3) == 0)
              plan(due - 4, 1, s, due + 64 + $urandom_range(0, 100), 0, mode);
            1: if ($urandom_range(0, 2) == 0) plan(due - 4, 2, s, 0, 0, 0);
            2: plan(due - 64, 3, s, 0, random_slew(s), 0);
            default: plan(due - 64, 4, s, 0, 0, mode);
          endcase
        end
        clusters++;
      end
    end
  endtask

  // Late STOP: a STOP written before a START ends the run at a boundary in the four samples
  // from the START's write, before the START takes effect. The commands are placed around the
  // model's next boundary of the channel. A MODE or SLEW written after the START must apply in
  // the START's run, and the one written before it never.
  localparam LATE_NEW_MODE = 0;
  localparam LATE_NEW_SLEW = 1;
  localparam LATE_NEW_SLOT = 2;
  int late_variant[8];
  int late_offset[8];
  int late_round[8];
  logic late_held[8];
  logic late_busy[8];
  logic late_stopped[8];
  longint late_boundary[8];
  int late_done[3];
  int late_offset_done[4];
  int late_held_done[3];
  bit late_used[longint];
  int expected_status[8];
  logic status_ready;

  function automatic longint late_mode(int slot_number);
    return mode_word(
        $urandom_range(
            0, 3
        ),
        $urandom_range(
            0, 3
        ),
        slot_number,
        slot_number,
        $urandom_range(
            0, 16'h8000
        ),
        $urandom_range(
            0, 16'h8000)
    );
  endfunction

  function automatic longint late_slew();
    int whole = $urandom_range(1, 3);
    if ($urandom_range(0, 1) == 0) whole = -whole;
    if ($urandom_range(0, 1) == 0) return longint'(whole) * 1023 <<< 32;
    return {32'(whole), $urandom};
  endfunction

  task automatic late_plan(input longint index, input int op, input int s,
                           input longint start_index, input longint slew, input longint mode);
    planned_t p;
    p.index = index;
    p.op = op;
    p.channel = s;
    p.start_index = start_index;
    p.second = $urandom_range(0, 65535);
    p.epoch = 19;
    p.chip = 1022 - $urandom_range(0, 2);
    p.frac = $urandom;
    p.code_rate = int'(RATE_MAX) - $urandom_range(0, 4095);
    p.slew = slew;
    p.mode = mode;
    planned.push_back(p);
    late_used[index] = 1'b1;
  endtask

  task automatic late_stop_stimulus(input longint n);
    longint rel = n - first_index;
    if (rel >= 10 && rel < 18) begin
      int s = int'(rel - 10);
      command(1, s, start_at + 13 * s, $urandom_range(0, 65535), 19, 1022 - $urandom_range(0, 2),
              $urandom, $urandom, int'(RATE_MAX) - $urandom_range(0, 4095),
              $urandom_range(0, 32'h00ff_ffff) - 32'h0080_0000, 0, late_mode(100 + s));
      return;
    end
    for (int s = 0; s < 8; s++) begin
      longint boundary;
      longint stop_at;
      longint start_write;
      longint older_at;
      longint newer_at;
      int full;
      int variant;
      int offset;
      int after;
      if (late_busy[s] || model_next_boundary(s, n - 1, boundary, full) != 1) continue;
      if (boundary < n + 24) continue;

      // The newer command is pending at the STOP's boundary when it is written before that
      // sample, which needs the boundary two or three samples after the START's write.
      offset = (s + late_round[s]) % 4;
      variant = (s + late_round[s]) % 3;
      after = 1 + (s + 2 * late_round[s]) % (offset < 2 ? 3 : offset);
      start_write = boundary - offset;
      stop_at = boundary - 4 - $urandom_range(0, 2);
      older_at = stop_at - 2 - $urandom_range(0, 8);
      newer_at = start_write + after;

      // one planned command per sample, so that every command keeps its planned index
      if (late_used.exists(older_at) || late_used.exists(stop_at) ||
          late_used.exists(start_write) || late_used.exists(newer_at))
        continue;

      if (variant == LATE_NEW_SLEW) late_plan(older_at, 4, s, 0, 0, late_mode(100 + s));
      else late_plan(older_at, 3, s, 0, late_slew(), 0);
      late_plan(stop_at, 2, s, 0, 0, 0);
      late_plan(start_write, 1, s, start_write + START_LEAD + $urandom_range(0, 100), 0, late_mode(
                100 + s));
      case (variant)
        LATE_NEW_MODE: late_plan(newer_at, 4, s, 0, 0, late_mode(100 + s));
        LATE_NEW_SLEW: late_plan(newer_at, 3, s, 0, late_slew(), 0);
        default: late_plan(newer_at, 4, s, 0, 0, late_mode(110 + s));
      endcase
      late_busy[s] = 1'b1;
      late_stopped[s] = 1'b0;
      late_variant[s] = variant;
      late_offset[s] = offset;
      late_held[s] = after < offset;
      late_boundary[s] = boundary;
      late_round[s]++;
    end
  endtask

  // The dump that ends at the STOP's boundary comes next after those of earlier boundaries,
  // which can still be on their way when the plan is made. Later dumps belong to the START's
  // run, where only the newer command may apply.
  always @(posedge clk) begin
    if (rst_n && dump_valid && test_mode == "late_stop") begin
      int s;
      longint ending;
      logic done;
      s = int'(dump_channel[2:0]);
      ending = longint'(dump_first_index) + longint'(dump_length);
      done = 1'b0;
      if (late_busy[s] && !late_stopped[s]) begin
        if (ending > late_boundary[s])
          fail($sformatf("channel %0d: dump ending at %0d, expected the STOP at %0d", s, ending,
                         late_boundary[s]));
        late_stopped[s] = ending >= late_boundary[s];
      end else if (late_busy[s]) begin
        if (dump_flags[5] && late_variant[s] != LATE_NEW_SLEW)
          fail($sformatf("channel %0d: the SLEW written before the START applied at %0d", s,
                         dump_first_index));
        if (dump_flags[2] && late_variant[s] == LATE_NEW_SLEW)
          fail($sformatf("channel %0d: the MODE written before the START applied at %0d", s,
                         dump_first_index));
        case (late_variant[s])
          LATE_NEW_MODE: begin
            if (dump_flags[1] && !dump_flags[2])
              fail($sformatf("channel %0d: the MODE written after the START did not apply at %0d",
                             s, dump_first_index));
            done = dump_flags[1] && dump_flags[2];
          end
          LATE_NEW_SLEW: done = dump_flags[5];
          default: done = dump_flags[2] && !dump_flags[1];
        endcase
      end
      if (done) begin
        late_busy[s] = 1'b0;
        late_done[late_variant[s]]++;
        late_offset_done[late_offset[s]]++;
        if (late_held[s]) late_held_done[late_variant[s]]++;
      end
    end
  end

  // Command order: directed rounds on what a START does to the commands around it. Each round
  // is planned from the model's next boundary of the channel, and the model and the status check
  // judge every dump and every sample. A round that needs an old run of the other code length
  // begins with a START into that code.
  localparam ORDER_SLEW_LATE = 0;
  localparam ORDER_SLEW_HELD = 1;
  localparam ORDER_SLEW_E1 = 2;
  localparam ORDER_MODE_REPLACED = 3;
  localparam ORDER_SLEW_REPLACED = 4;
  localparam ORDER_SAME_BEFORE = 5;
  localparam ORDER_SAME_AFTER = 6;
  localparam ORDER_REPLACE_WAIT = 7;
  localparam ORDER_REPLACE_EDGE = 8;
  localparam ORDER_STOP_BEFORE = 9;
  localparam ORDER_STOP_AFTER = 10;
  localparam ORDER_KINDS = 11;
  localparam ORDER_PER_SAMPLE = 3;
  int order_kind[8];
  int order_round[8];
  // round phase: 0 free, 1 old run starting, 2 planned
  int order_phase[8];
  logic order_gps[8];
  longint order_first[8];
  logic order_edge_late[8];
  int order_done[ORDER_KINDS];
  int order_edge_done[2];
  int order_waiting_slews;
  int order_used[longint];

  function automatic longint order_mode(int s, logic gps);
    int pilot = gps ? 100 + s : 2 * s;
    return mode_word(
        $urandom_range(
            0, 3
        ),
        $urandom_range(
            0, 3
        ),
        pilot,
        gps ? pilot : pilot + 1,
        $urandom_range(
            0, 16'h8000
        ),
        $urandom_range(
            0, 16'h8000)
    );
  endfunction

  function automatic string order_counts();
    string text = "";
    for (int k = 0; k < ORDER_KINDS; k++) text = {text, $sformatf(" %0d", order_done[k])};
    return text;
  endfunction

  function automatic logic order_free(longint index, int count);
    return !order_used.exists(index) || order_used[index] + count <= ORDER_PER_SAMPLE;
  endfunction

  task automatic order_plan(input longint index, input int op, input int s,
                            input longint start_index, input logic gps, input longint slew,
                            input longint mode);
    planned_t p;
    p.index = index;
    p.op = op;
    p.channel = s;
    p.start_index = start_index;
    p.second = $urandom_range(0, 65535);
    p.epoch = gps ? 19 : 24;
    p.chip = (gps ? 1022 : 4091) - $urandom_range(0, 2);
    p.frac = $urandom;
    p.code_rate = int'(RATE_MAX) - $urandom_range(0, 4095);
    p.slew = slew;
    p.mode = mode;
    planned.push_back(p);
    if (order_used.exists(index)) order_used[index]++;
    else order_used[index] = 1;
    if (op == 1) begin
      order_gps[s]   = gps;
      order_first[s] = start_index;
    end
  endtask

  task automatic order_start(input longint index, input int s, input logic gps,
                             input longint start_index);
    order_plan(index, 1, s, start_index, gps, 0, order_mode(s, gps));
  endtask

  task automatic order_stimulus(input longint n);
    for (int s = 0; s < 8; s++) begin
      longint boundary;
      longint w;
      longint first;
      longint slew;
      int full;
      int state;
      int kind;
      logic old_gps;
      // a START cancelled by the STOP after it leaves nothing to wait for
      if (order_phase[s] == 2 && order_kind[s] == ORDER_STOP_AFTER && n > order_first[s] + 8) begin
        order_done[ORDER_STOP_AFTER]++;
        order_round[s]++;
        order_phase[s] = 0;
      end
      if (order_phase[s] == 2 || n <= order_first[s] + 1) continue;
      kind = (s + order_round[s]) % ORDER_KINDS;
      old_gps = !(kind == ORDER_SLEW_LATE || kind == ORDER_SLEW_HELD);
      state = model_next_boundary(s, n - 1, boundary, full);

      // a run of the old code first
      if (state != 1 || order_gps[s] != old_gps) begin
        if (order_phase[s] == 0 && order_free(n + 1, 1)) begin
          order_start(n + 1, s, old_gps, n + 1 + START_LEAD + $urandom_range(0, 40));
          order_phase[s] = 1;
        end
        continue;
      end
      if (boundary < n + 24) continue;

      w = n + 2;
      first = w + START_LEAD + $urandom_range(0, 40);
      case (kind)
        // the review's case: the late STOP ends the old run in the sample after the SLEW
        ORDER_SLEW_LATE: begin
          w = boundary - 2;
          first = w + START_LEAD + $urandom_range(0, 40);
          if (!order_free(w - 3, 1) || !order_free(w, 1) || !order_free(w + 1, 1)) continue;
          slew = $urandom_range(0, 1) ? 64'sd3000 <<< 32 : {32'sd3000, $urandom};
          order_plan(w - 3, 2, s, 0, 1'b1, 0, 0);
          order_start(w, s, 1'b1, first);
          order_plan(w + 1, 3, s, 0, 1'b1, slew, 0);
        end
        ORDER_SLEW_HELD: begin
          if (!order_free(w, 2)) continue;
          slew = {-32'sd3000 - 32'($urandom_range(0, 2046)), $urandom};
          order_start(w, s, 1'b1, first);
          order_plan(w, 3, s, 0, 1'b1, slew, 0);
        end
        // into a 4,092-chip code from a 1,023-chip run, with a slew just short of two periods,
        // written while the START is pending or while it waits for its S0
        ORDER_SLEW_E1: begin
          longint slew_at = $urandom_range(0, 1) ? w + 1 : w + 5 + $urandom_range(0, 20);
          if (!order_free(w, 1) || !order_free(slew_at, 1)) continue;
          slew = $urandom_range(0, 1) ? 64'sd8183 <<< 32 : {-32'sd8185, $urandom};
          order_start(w, s, 1'b0, first);
          order_plan(slew_at, 3, s, 0, 1'b0, slew, 0);
          if (slew_at > w + 4) order_waiting_slews++;
        end
        ORDER_MODE_REPLACED, ORDER_SLEW_REPLACED: begin
          w = boundary - 2;
          first = w + START_LEAD + $urandom_range(0, 40);
          if (!order_free(w - 7, 1) || !order_free(w - 3, 1) || !order_free(w, 1) ||
              !order_free(w + 1, 1))
            continue;
          if (kind == ORDER_MODE_REPLACED) order_plan(w - 7, 4, s, 0, 1'b1, 0, order_mode(s, 1'b1));
          else order_plan(w - 7, 3, s, 0, 1'b1, late_slew(), 0);
          order_plan(w - 3, 2, s, 0, 1'b1, 0, 0);
          order_start(w, s, 1'b1, first);
          if (kind == ORDER_MODE_REPLACED) order_plan(w + 1, 4, s, 0, 1'b1, 0, order_mode(s, 1'b1));
          else order_plan(w + 1, 3, s, 0, 1'b1, late_slew(), 0);
        end
        // a STOP before the START in its sample is older and only cleared, one after it
        // cancels the START
        ORDER_STOP_BEFORE: begin
          if (!order_free(w, 2)) continue;
          order_plan(w, 2, s, 0, 1'b1, 0, 0);
          order_start(w, s, 1'b1, first);
        end
        ORDER_STOP_AFTER: begin
          if (!order_free(w, 2)) continue;
          order_start(w, s, 1'b1, first);
          order_plan(w, 2, s, 0, 1'b1, 0, 0);
        end
        ORDER_SAME_BEFORE: begin
          if (!order_free(w, 2)) continue;
          order_plan(w, 4, s, 0, 1'b1, 0, order_mode(s, 1'b1));
          order_start(w, s, 1'b1, first);
        end
        ORDER_SAME_AFTER: begin
          if (!order_free(w, 3)) continue;
          order_plan(w, 4, s, 0, 1'b1, 0, order_mode(s, 1'b1));
          order_start(w, s, 1'b1, first);
          order_plan(w, 4, s, 0, 1'b1, 0, order_mode(s, 1'b1));
        end
        // START B replaces START A that waits for its S0, and the STOP between them is older
        // than B and due at A's S0
        ORDER_REPLACE_WAIT: begin
          longint replace_at = first - 2;
          if (!order_free(w, 1) || !order_free(first - 4, 1) || !order_free(replace_at, 1))
            continue;
          order_start(w, s, 1'b1, first);
          order_plan(first - 4, 2, s, 0, 1'b1, 0, 0);
          order_start(replace_at, s, 1'b1, replace_at + START_LEAD + $urandom_range(0, 40));
        end
        // START B written in the sample before A's S0, so A never begins, or in A's S0, where
        // A begins and B stops it without a dump
        default: begin
          longint replace_at;
          first = w + START_LEAD;
          replace_at = order_edge_late[s] ? first : first - 1;
          if (!order_free(w, 1) || !order_free(replace_at, 1)) continue;
          order_start(w, s, 1'b1, first);
          order_start(replace_at, s, 1'b1, replace_at + START_LEAD + $urandom_range(0, 40));
        end
      endcase
      order_kind[s]  = kind;
      order_phase[s] = 2;
    end
  endtask

  // A round ends with the dump that shows its result, the slewed dump of the new run or its
  // START dump.
  always @(posedge clk) begin
    if (rst_n && dump_valid && test_mode == "order") begin
      int s;
      int kind;
      logic done;
      s = int'(dump_channel[2:0]);
      kind = order_kind[s];
      done = 1'b0;
      if (order_phase[s] == 2 && longint'(dump_first_index) >= order_first[s]) begin
        if (dump_flags[6] != order_gps[s])
          fail($sformatf("channel %0d: dump at %0d of the wrong code length", s, dump_first_index));
        case (kind)
          ORDER_SLEW_LATE, ORDER_SLEW_HELD, ORDER_SLEW_E1, ORDER_SLEW_REPLACED:
          done = dump_flags[5];
          ORDER_STOP_AFTER:
          fail($sformatf("channel %0d: dump at %0d of a START that the STOP after it cancels", s,
                         dump_first_index));
          ORDER_MODE_REPLACED, ORDER_SAME_AFTER, ORDER_SAME_BEFORE: begin
            if (!dump_flags[1])
              fail($sformatf("channel %0d: first dump at %0d is no START dump", s,
                             dump_first_index));
            if (dump_flags[2] != (kind != ORDER_SAME_BEFORE))
              fail($sformatf("channel %0d: MODE_APPLIED %0d at the START dump at %0d, kind %0d", s,
                             dump_flags[2], dump_first_index, kind));
            done = 1'b1;
          end
          default: begin
            if (!dump_flags[1] || longint'(dump_first_index) != order_first[s])
              fail($sformatf("channel %0d: dump at %0d, expected the replacing START's at %0d", s,
                             dump_first_index, order_first[s]));
            done = 1'b1;
          end
        endcase
      end
      if (done) begin
        order_done[kind]++;
        if (kind == ORDER_REPLACE_EDGE) begin
          order_edge_done[order_edge_late[s]]++;
          order_edge_late[s] = !order_edge_late[s];
        end
        order_round[s]++;
        order_phase[s] = 0;
      end
    end
  end


  // Run tags: directed rounds, one channel at a time, each channel in turn. An entry round
  // runs a channel, stops it and keeps its last dump in a stand-in entry, then brings the
  // issue count round to that dump's tag with STOP commands. A holding round writes a START
  // with a far S0 and sixteen more commands before the first STOP after it takes effect, so
  // the last one meets the START's tag while it is pending or while it waits for its S0.
  // A tail round writes the STOPs while the run is on, so the run ends at its next crossing
  // with the issue count one short of its tag, and places a command a chosen number of
  // cycles after the last cycle in which ch_state shows the channel running.
  localparam TAGS_ENTRY = 0;
  localparam TAGS_PENDING = 1;
  localparam TAGS_WAITING = 2;
  localparam TAGS_TAIL = 3;
  localparam PROBE_NONE = 0;
  localparam PROBE_START_A = 1;
  localparam PROBE_ENTRY = 2;
  localparam PROBE_READ_1 = 3;
  localparam PROBE_READ_2 = 4;
  localparam PROBE_LATE = 5;
  localparam PROBE_PENDING = 6;
  localparam PROBE_WAITING = 7;
  localparam PROBE_RELEASED = 8;
  localparam PROBE_FOREIGN = 9;
  localparam PROBE_TAIL = 10;
  localparam PROBE_TAIL_AFTER = 11;
  localparam PROBES = 12;
  localparam TAGS_FLOOR = 6;
  localparam RUN_TAIL = 32;
  localparam TAIL_SPAN = 40;
  localparam TAIL_OFFSETS = 48;
  localparam READ_AUTO = -1;

  // at_cycle holds a command until the cycle counter reaches it, and chip and frac, when
  // chip is not zero, give a START its phase
  typedef struct {
    int op;
    int channel;
    longint start_index;
    int read_gap;
    int probe;
    longint at_cycle;
    int chip;
    int frac;
  } burst_t;
  burst_t burst[$];
  string tags_kind;
  int tags_round;
  int tags_phase;
  int tags_channel;
  int tags_other;
  int tags_variant;
  longint tags_mark;
  int tags_held_tag;
  int tags_start_tag;
  int tags_reached[PROBES][2];
  int tags_missed;
  int tags_held_entry[2];

  // tail rounds: the last running cycle less the strobe cycle of the stopping sample, learned
  // per channel, and the probes of the round, judged once the channel has stopped
  int tail_guess[8];
  longint tail_boundary;
  longint tail_strobe;
  longint tail_arrival[$];
  int tail_decision[$];
  int tail_op[$];
  int tail_probe[$];
  int tail_reached[TAIL_OFFSETS][2];
  int tail_entry_shown;
  logic [TAIL_OFFSETS-1:0] tail_entry_offsets;
  int tail_early;
  int tail_planned_off;

  function automatic string probe_name(int probe);
    case (probe)
      PROBE_START_A: return "START before the storm";
      PROBE_ENTRY: return "tag of an occupied entry";
      PROBE_READ_1: return "entry read in the cycle before";
      PROBE_READ_2: return "entry read two cycles before";
      PROBE_LATE: return "late START with a live tag";
      PROBE_PENDING: return "tag of a pending START";
      PROBE_WAITING: return "tag of a START waiting for S0";
      PROBE_RELEASED: return "tag released by the cancelled START";
      PROBE_FOREIGN: return "tag of another channel's entry";
      PROBE_TAIL: return "run tag in or after the tail";
      PROBE_TAIL_AFTER: return "run tag after the tail";
      default: return "storm";
    endcase
  endfunction

  task automatic tags_push(input int op, input int s, input longint start_index,
                           input int gap, input int probe);
    burst_t b;
    b.op = op;
    b.channel = s;
    b.start_index = start_index;
    b.read_gap = gap;
    b.probe = probe;
    burst.push_back(b);
  endtask

  task automatic tags_storm(input int s, input int count);
    for (int k = 0; k < count; k++) tags_push(2, s, 0, 0, PROBE_NONE);
  endtask

  function automatic logic tags_idle(int s, longint n);
    longint boundary;
    int full;
    int index;
    return burst.size() == 0 && model_next_boundary(s, n - 1, boundary, full) == 0 &&
        open_entry(s, cycle + 8, index) < 0 && slot_tags_at(s, cycle + 8) == '0;
  endfunction

  // no entry of any channel, so no read of the stand-in comes near a read of the round
  function automatic logic tags_quiet();
    int index;
    for (int s = 0; s < 8; s++) begin
      if (open_entry(s, cycle + 8, index) >= 0 || slot_tags_at(s, cycle + 8) != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic tags_next_round(input longint n);
    entry_hold[tags_channel] = 1'b0;
    tags_round++;
    tags_phase = 0;
    tags_channel = tags_round % 8;
    if (tags_kind == "tail") tags_channel = (tags_round + tags_round / TAIL_SPAN) % 8;
    tags_other = (tags_channel + 3 + tags_round / 8) % 8;
    if (tags_other == tags_channel) tags_other = (tags_other + 1) % 8;
    tags_variant = (tags_round + tags_round / 8) % 2;
    tags_mark = n;
  endtask

  task automatic tags_stimulus(input longint n);
    int s = tags_channel;
    int kind = tags_kind == "entry" ? TAGS_ENTRY : tags_kind == "tail" ? TAGS_TAIL :
        (tags_round % 2 == 0 ? TAGS_PENDING : TAGS_WAITING);
    int first_op = tags_variant ? 1 : 2;
    int second_op = tags_variant ? 2 : 1;
    longint boundary;
    int full;
    int index;
    int e;
    if (kind == TAGS_TAIL) begin
      tail_stimulus(n);
    end else if (kind == TAGS_ENTRY) begin
      case (tags_phase)
        0: begin
          if (!tags_idle(s, n) || n < tags_mark + 8) return;
          entry_hold[s] = 1'b1;
          entry_pick[s] = tags_variant;
          tags_push(1, s, n + START_LEAD + 8 + $urandom_range(0, 20), 0, PROBE_NONE);
          tags_phase = 1;
        end
        1: begin
          if (model_next_boundary(s, n - 1, boundary, full) != 1) return;
          tags_push(2, s, 0, 0, PROBE_NONE);
          tags_mark  = boundary;
          tags_phase = 2;
        end
        2: begin
          if (n < tags_mark + 6 || model_next_boundary(s, n - 1, boundary, full) != 0) return;
          e = open_entry(s, cycle, index);
          if (e < 0) return;
          tags_held_tag = model_run_tag(s);
          if (entries[s][e][index].tag != tags_held_tag)
            fail($sformatf("channel %0d: held entry has tag %0d, the run had %0d", s,
                           entries[s][e][index].tag, tags_held_tag));
          tags_held_entry[e]++;
          tags_storm(s, (tags_held_tag - 1 - model_issue(s)) & 15);
          tags_push(1, s, n + 20, 0, PROBE_LATE);
          tags_push(first_op, s, n + 400, 0, PROBE_ENTRY);
          tags_push(second_op, s, n + 400, 0, PROBE_ENTRY);

          // another channel takes the held tag while the entry still holds it
          tags_storm(tags_other, (tags_held_tag - 1 - model_issue(tags_other)) & 15);
          tags_push(second_op, tags_other, n + 400, 0, PROBE_FOREIGN);
          if (second_op == 1) tags_push(2, tags_other, 0, 0, PROBE_NONE);

          tags_push(first_op, s, n + 400, 1, PROBE_READ_1);
          tags_push(second_op, s, n + 400, 0, PROBE_READ_2);
          if (second_op == 1) tags_push(2, s, 0, 0, PROBE_NONE);
          tags_mark  = n;
          tags_phase = 3;
        end
        default: if (burst.size() == 0 && n >= tags_mark + 40) tags_next_round(n);
      endcase
    end else begin
      case (tags_phase)
        0: begin
          if (!tags_idle(s, n) || n < tags_mark + 8) return;
          tags_push(1, s, n + START_LEAD + 400 + $urandom_range(0, 100), 0, PROBE_START_A);
          if (kind == TAGS_PENDING) begin
            tags_storm(s, 15);
            tags_push(1, s, n + 20, 0, PROBE_LATE);
            tags_push(first_op, s, n + 400, 0, PROBE_PENDING);
            tags_phase = 2;
          end else begin
            tags_phase = 1;
          end
          tags_mark = n;
        end
        1: begin
          if (n < tags_mark + 6) return;
          tags_storm(s, 15);
          tags_push(1, s, n + 20, 0, PROBE_LATE);
          tags_push(first_op, s, n + 400, 0, PROBE_WAITING);
          tags_mark  = n;
          tags_phase = 2;
        end
        2: begin
          if (burst.size() != 0 || n < tags_mark + 8) return;
          tags_push(second_op, s, n + 400, 0, PROBE_RELEASED);
          if (second_op == 1) tags_push(2, s, 0, 0, PROBE_NONE);
          tags_mark  = n;
          tags_phase = 3;
        end
        default: if (burst.size() == 0 && n >= tags_mark + 16) tags_next_round(n);
      endcase
    end
  endtask

  // The START's phase puts its first crossing 12 or 13 samples after S0, and the fifteen
  // STOPs go out in the samples after S0, so each of them finds the run on and the last one
  // is due before that crossing. Offsets 1 to 40 take turns with a STOP and a START as the
  // first probe, and a probe inside the tail is followed by one of the other kind 33 to 40
  // cycles after the stop. A probe that finds the stopping dump in an entry has the entry
  // read two cycles before its arrival, so only the tail can make its tag live.
  task automatic tail_stimulus(input longint n);
    int s = tags_channel;
    int offset = 1 + tags_round % TAIL_SPAN;
    int first_op = (tags_round / TAIL_SPAN) % 2 ? 1 : 2;
    int second_op = first_op == 1 ? 2 : 1;
    int after = RUN_TAIL + 1 + tags_round % 8;
    longint boundary;
    longint last_running;
    int full;
    case (tags_phase)
      0: begin
        if (!tags_idle(s, n) || !tags_quiet() || n < tags_mark + 8) return;
        entry_hold[s] = 1'b1;
        entry_pick[s] = (tags_round / 8) % 2;
        tags_push(1, s, n + START_LEAD + 8, 0, PROBE_NONE);
        burst[$].chip = 1022;
        burst[$].frac = 32'ha000_0000 + $urandom_range(0, 32'h00ff_ffff);
        tags_phase = 1;
      end
      1: begin
        if (model_next_boundary(s, n - 1, boundary, full) != 1) return;
        if (boundary < n + 8)
          fail($sformatf("channel %0d: crossing at %0d, too soon for the STOPs from %0d", s,
                         boundary, n));
        tags_held_tag = model_run_tag(s);
        tags_storm(s, (tags_held_tag - 1 - model_issue(s)) & 15);
        tail_boundary = boundary;
        tags_phase = 2;
      end
      2: begin
        if (n != tail_boundary) return;
        if (burst.size() != 0) fail($sformatf("channel %0d: STOPs left at the crossing %0d", s, n));
        tail_strobe = cycle;
        last_running = cycle + tail_guess[s];
        tags_push(first_op, s, n + 400, READ_AUTO, PROBE_TAIL);
        burst[$].at_cycle = last_running + offset - 3;
        if (offset <= RUN_TAIL) begin
          tags_push(second_op, s, n + 400, READ_AUTO, PROBE_TAIL_AFTER);
          burst[$].at_cycle = last_running + after - 3;
          if (second_op == 1) tags_push(2, s, 0, 0, PROBE_NONE);
        end else if (first_op == 1) begin
          tags_push(2, s, 0, 0, PROBE_NONE);
        end
        tags_mark  = n;
        tags_phase = 3;
      end
      default: begin
        if (burst.size() != 0 || n < tags_mark + 8) return;
        tail_judge(s);
        tags_next_round(n);
      end
    endcase
  endtask

  // each probe by its cycles from the last running cycle that ch_state showed
  task automatic tail_judge(input int s);
    int guess = int'(running_seen[s] - tail_strobe);
    if (guess != tail_guess[s]) begin
      $display("note: channel %0d last ran %0d cycles after the strobe of its stopping sample, not %0d",
               s, guess, tail_guess[s]);
      tail_guess[s] = guess;
      tail_planned_off++;
    end
    while (tail_arrival.size() != 0) begin
      longint arrival = tail_arrival.pop_front();
      int decision = tail_decision.pop_front();
      int op = tail_op.pop_front();
      int probe = tail_probe.pop_front();
      longint offset = arrival - running_seen[s];
      int live = decision & DECIDE_LIVE;
      logic reached;
      if (offset < 1) begin
        tail_early++;
        reached = 1'b0;
      end else if (offset <= RUN_TAIL) begin
        reached = (decision & DECIDE_REFUSED) != 0 && (live & ~DECIDE_ENTRY) == DECIDE_RUNNING &&
            (decision & 15) == tags_held_tag;
      end else begin
        reached = (decision & DECIDE_ACCEPTED) != 0 && live == 0 &&
            (decision & 15) == tags_held_tag;
      end
      if (reached) begin
        tags_reached[probe][op==2]++;
        tail_reached[offset < TAIL_OFFSETS ? offset : TAIL_OFFSETS-1][op==2]++;
        if ((live & DECIDE_ENTRY) != 0) begin
          tail_entry_shown++;
          tail_entry_offsets[offset < TAIL_OFFSETS ? offset : TAIL_OFFSETS-1] = 1'b1;
        end
      end else begin
        tags_missed++;
        $display("note: round %0d channel %0d: %s not reached by command %0d %0d cycles after the stop (decision %h)",
                 tags_round, s, probe_name(probe), op, offset, decision);
      end
    end
  endtask

  // one command per cycle, so that a storm fits in the samples before its first STOP is due
  task automatic tags_issue();
    burst_t b;
    int decision;
    int live;
    int tag;
    logic reached;
    if (burst.size() == 0 || burst[0].at_cycle > cycle) return;
    b = burst.pop_front();
    if (b.at_cycle != 0 && b.at_cycle < cycle)
      fail($sformatf("%s of channel %0d planned for cycle %0d left in %0d", probe_name(b.probe),
                     b.channel, b.at_cycle, cycle));
    exact_arrival = 1'b1;
    read_gap = b.read_gap;

    // a dump that waits for its read at the arrival is read two cycles before it
    if (read_gap == READ_AUTO) begin
      int index;
      read_gap = open_entry(b.channel, cycle + 1, index) >= 0 ? 2 : 0;
    end
    command(b.op, b.channel, b.start_index, $urandom_range(0, 65535), 19,
            b.chip != 0 ? b.chip : 1020, b.chip != 0 ? b.frac : $urandom, $urandom,
            int'(RATE_MAX) - $urandom_range(0, 4095),
            $urandom_range(0, 32'h00ff_ffff) - 32'h0080_0000, 0, late_mode(100 + b.channel));
    read_gap = 0;
    exact_arrival = 1'b0;
    decision = decision_last;
    live = decision & DECIDE_LIVE;
    tag = decision & 15;
    if (b.probe == PROBE_TAIL || b.probe == PROBE_TAIL_AFTER) begin
      tail_arrival.push_back(cycle + 3);
      tail_decision.push_back(decision);
      tail_op.push_back(b.op);
      tail_probe.push_back(b.probe);
      return;
    end
    case (b.probe)
      PROBE_START_A: begin
        reached = (decision & DECIDE_ACCEPTED) != 0;
        tags_start_tag = tag;
      end
      PROBE_ENTRY, PROBE_READ_1:
      reached = (decision & DECIDE_REFUSED) != 0 && live == DECIDE_ENTRY && tag == tags_held_tag;
      PROBE_READ_2, PROBE_FOREIGN:
      reached = (decision & DECIDE_ACCEPTED) != 0 && live == 0 && tag == tags_held_tag &&
          (b.probe == PROBE_READ_2 || entry_live(slot_tags_at(tags_channel, cycle + 2), tag));
      PROBE_LATE: reached = (decision & DECIDE_LATE) != 0 && live != 0;
      PROBE_PENDING:
      reached = (decision & DECIDE_REFUSED) != 0 && live == DECIDE_PENDING && tag == tags_start_tag;
      PROBE_WAITING:
      reached = (decision & DECIDE_REFUSED) != 0 && live == DECIDE_WAITING && tag == tags_start_tag;
      PROBE_RELEASED:
      reached = (decision & DECIDE_ACCEPTED) != 0 && live == 0 && tag == tags_start_tag;
      default: reached = (decision & DECIDE_ACCEPTED) != 0;
    endcase
    if (reached) begin
      tags_reached[b.probe][b.op==2]++;
    end else begin
      tags_missed++;
      $display("note: round %0d channel %0d at %0d: %s not reached by command %0d (decision %h)",
               tags_round, b.channel, current_index, probe_name(b.probe), b.op, decision);
    end
  endtask

  // planned commands leave one per cycle, in index order, within the cycles of their sample
  task automatic issue_planned();
    int pick = -1;
    for (int k = 0; k < planned.size(); k++) begin
      if (planned[k].index <= current_index && (pick < 0 || planned[k].index < planned[pick].index))
        pick = k;
    end
    if (pick >= 0) begin
      planned_t p = planned[pick];
      planned.delete(pick);
      command(p.op, p.channel, p.start_index, p.second, p.epoch, p.chip, p.frac, $urandom,
              p.code_rate, $urandom_range(0, 32'h00ff_ffff) - 32'h0080_0000, p.slew, p.mode);
    end
  endtask

  task automatic drive_bus();
    if (bus_queue.size() != 0 && bus_queue[0].at == iteration) begin
      bus_command_t b = bus_queue.pop_front();
      arrivals.push_back(b);
      cmd_valid <= 1'b1;
      cmd_channel <= 5'(ENGINE * 8 + b.channel);
      cmd_op <= 3'(b.op);
      cmd_index <= b.index;
      cmd_start_index <= b.start_index;
      cmd_code_phase <= b.phase;
      cmd_carr_phase <= b.carr;
      cmd_code_rate <= b.code_rate;
      cmd_carr_rate <= b.carr_rate;
      cmd_slew <= b.slew;
      cmd_mode <= b.mode;
    end
  endtask

  task automatic drive_reset(input logic value);
    rst_n <= value;
    reset_next = value;
  endtask

  task automatic stimulus(input longint n);
    case (test_mode)
      "r2": r2_stimulus(n);
      "wrap": wrap_stimulus(n);
      "cluster": cluster_stimulus(n);
      "late_stop": late_stop_stimulus(n);
      "order": order_stimulus(n);
      "tags": tags_stimulus(n);
      default: random_stimulus(n);
    endcase
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    reset_next = 1'b0;
    sample_valid = 1'b0;
    sample_i = 6'd0;
    sample_q = 6'd0;
    sample_index = 64'd0;
    slot = 3'd0;
    latch_now = 1'b0;
    cmd_valid = 1'b0;
    cmd_channel = 5'd0;
    cmd_op = 3'd0;
    cmd_index = 64'd0;
    cmd_start_index = 64'd0;
    cmd_code_phase = 65'd0;
    cmd_carr_phase = 32'd0;
    cmd_code_rate = 32'd0;
    cmd_carr_rate = 32'd0;
    cmd_slew = 64'd0;
    cmd_mode = 64'd0;
    upd_valid = 1'b0;
    upd_channel = 5'd0;
    upd_code_rate = 32'd0;
    upd_carr_rate = 32'd0;
    upd_jump = 2'd0;
    upd_not_before = 64'd0;
    m_code_ready = 1'b0;
    m_code_rvalid = 1'b0;
    m_code_rdata = 32'd0;
    cycle = 0;
    last_due = 0;
    present_cycle = 0;
    burst_start = 0;
    busy_until = 0;
    presenting = 1'b0;
    stall_left = 0;
    fetch_late = 0;
    fetches = 0;
    errors = 0;
    dumps_seen = 0;
    latches_seen = 0;
    events_seen = 0;
    full_dumps = 0;
    jump_dumps = 0;
    slew_dumps = 0;
    late_dumps = 0;
    mode_dumps = 0;
    boundary_latches = 0;
    cap_dumps = 0;
    spanning_dumps = 0;
    carried_dumps = 0;
    reset_cycles = 0;
    stepping = 1'b1;
    carry_commands = 0;
    current_index = 0;
    clusters = 0;
    iteration = 0;
    last_issue = -2;
    strobe_iteration = 0;
    loop_enable = 1'b1;
    for (int s = 0; s < 8; s++) begin
      pending_due[s] = 0;
      pending_jump[s] = 0;
      pending_not_before[s] = 0;
      channel_rate[s] = RATE_MAX;
      cluster_until[s] = 0;
      late_variant[s] = 0;
      late_offset[s] = 0;
      late_round[s] = 0;
      late_held[s] = 1'b0;
      late_busy[s] = 1'b0;
      late_stopped[s] = 1'b0;
      late_boundary[s] = 0;
      expected_status[s] = 0;
    end
    for (int k = 0; k < 3; k++) begin
      late_done[k] = 0;
      late_held_done[k] = 0;
    end
    for (int k = 0; k < 4; k++) late_offset_done[k] = 0;
    for (int s = 0; s < 8; s++) begin
      order_kind[s] = 0;
      order_round[s] = 0;
      order_phase[s] = 0;
      order_gps[s] = 1'b0;
      order_first[s] = 0;
      order_edge_late[s] = s[0];
    end
    for (int k = 0; k < ORDER_KINDS; k++) order_done[k] = 0;
    for (int k = 0; k < 2; k++) order_edge_done[k] = 0;
    order_waiting_slews = 0;
    status_ready = 1'b0;
    exact_arrival = 1'b0;
    read_gap = 0;
    decision_last = 0;
    for (int s = 0; s < 8; s++) running_seen[s] = LONG_AGO;
    arrivals_exact = 0;
    arrivals_seen = 0;
    last_read = -1000;
    read_pointer = 0;
    entry_writes = 0;
    entry_reads = 0;
    entry_overruns = 0;
    trk_slot_tags = '0;
    for (int e = 0; e < 2; e++) begin
      entry_used[e] = 0;
      tags_held_entry[e] = 0;
    end
    for (int s = 0; s < 8; s++) begin
      entry_hold[s] = 1'b0;
      entry_pick[s] = -1;
    end
    tags_round = 0;
    tags_phase = 0;
    tags_channel = 0;
    tags_other = 3;
    tags_variant = 0;
    tags_mark = 0;
    tags_held_tag = 0;
    tags_start_tag = 0;
    tags_missed = 0;
    for (int k = 0; k < PROBES; k++) begin
      tags_reached[k][0] = 0;
      tags_reached[k][1] = 0;
    end
    for (int k = 0; k < TAIL_OFFSETS; k++) begin
      tail_reached[k][0] = 0;
      tail_reached[k][1] = 0;
    end

    // first guess: ch_state falls after the channel's N1 stage, in cycle t0(n) + 3 + s
    for (int s = 0; s < 8; s++) tail_guess[s] = 3 + s;
    tail_boundary = 0;
    tail_strobe = 0;
    tail_entry_shown = 0;
    tail_entry_offsets = '0;
    tail_early = 0;
    tail_planned_off = 0;

    trace = $test$plusargs("trace");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("mode=%s", test_mode)) test_mode = "random";
    if (!$value$plusargs("kind=%s", tags_kind)) tags_kind = "entry";
    if (!$value$plusargs("fetch=%s", test_mode_fetch)) test_mode_fetch = "normal";
    slow_fetch = test_mode_fetch == "slow";
    if (!$value$plusargs("jump=%d", r2_jump)) r2_jump = 1;
    r2_e1 = $test$plusargs("code=e1");
    r2_apply = $test$plusargs("apply");
    if (!$value$plusargs("zero_rate=%d", zero_rate_channel)) zero_rate_channel = -1;
    if (!$value$plusargs("reset_at=%d", reset_rel)) reset_rel = -1;

    // every index below derives from the first one, so it is read before any of them is set
    if (!$value$plusargs("first_index=%d", first_index)) first_index = FIRST_INDEX;
    if (first_index < 0)
      $fatal(1, "first_index %0d is outside the signed 64-bit range", first_index);
    next_index = first_index;
    carry_index = (first_index / WORD_SPAN + 1) * WORD_SPAN;
    start_at = first_index + 150;
    r2_boundary = start_at + 2 + (r2_e1 ? E1_EPOCH : GPS_EPOCH);
    case (test_mode)
      "r2": begin
        end_index = r2_boundary - first_index + (r2_jump != 1 ? 200 : r2_e1 ? E1_EPOCH : GPS_EPOCH);
        loop_enable = 1'b0;
      end
      "wrap": begin
        end_index   = start_at + 2 + E1_EPOCH + 300 - first_index;
        loop_enable = 1'b0;
        wrap_plan();
      end
      "late_stop": begin
        end_index   = 600000;
        loop_enable = 1'b0;
      end
      "order": begin
        end_index   = 1000000;
        loop_enable = 1'b0;
      end
      "tags": begin
        end_index   = 15000;
        loop_enable = 1'b0;
      end
      default: end_index = 120000;
    endcase
    void'($value$plusargs("samples=%d", end_index));
    end_index += first_index;
    model_reset();
    for (int k = 0; k < CODE_WORDS; k++) begin
      code_memory[k] = $urandom;
      model_code(k, code_memory[k]);
    end

    repeat (5) @(posedge clk);
    drive_reset(1'b1);
    repeat (3) @(posedge clk);

    // the strobe runs on past the end, so the last samples of every channel leave the engine
    while (next_index < end_index + TAIL_SAMPLES) begin
      @(posedge clk);
      slot <= slot + 3'd1;
      sample_valid <= 1'b0;
      cmd_valid <= 1'b0;
      upd_valid <= 1'b0;
      iteration++;
      arrival_check();
      watch_running();
      drive_bus();
      trk_step(cycle);

      // reset in mid-traffic, then a START that reaches the engine in the first cycle out of
      // reset; the model starts again at the first strobe that the engine sees out of reset
      if (reset_cycles > 0) begin
        reset_cycles--;
        if (reset_cycles == 2) begin
          command(1, 0, current_index + 64, 3, 19, 1020, 32'h8000_0000, 0, int'(RATE_MAX), 0, 0,
                  mode_word(2, 3, 100, 100, 16'h2000, 16'h8000));
          channel_rate[0] = RATE_MAX;
        end
        if (reset_cycles == 0) drive_reset(1'b1);
      end else if (reset_rel >= 0 && slot == 3'd3 && next_index == first_index + reset_rel) begin
        drive_reset(1'b0);
        reset_cycles = 13;
        stepping = 1'b0;
        model_reset();
      end

      // The status read in cycle t0(n) + 2 holds the decisions of sample n - 1 and the commit
      // of its commands, which is the model's state when sample n is presented.
      if ((test_mode == "late_stop" || test_mode == "order" || test_mode == "tags") &&
          slot == 3'd2 && status_ready) begin
        for (int s = 0; s < 8; s++) begin
          if (ch_state[s*4+:4] != 4'(expected_status[s]))
            fail($sformatf("status of channel %0d before sample %0d: seen %b expected %b", s,
                           current_index, ch_state[s*4+:4], 4'(expected_status[s])));
        end
      end

      if (slot == 3'd7) begin
        logic [5:0] i_value;
        logic [5:0] q_value;
        int latch;
        if (reset_cycles == 0 && stepping) begin
          for (int s = 0; s < 8; s++) expected_status[s] = model_status(s);
          status_ready = 1'b1;
        end
        i_value = 6'($urandom);
        q_value = 6'($urandom);
        latch = (next_index % 1777) == 0 ||
            (test_mode == "r2" && next_index >= r2_boundary - 1 && next_index <= r2_boundary + 2) ||
            (test_mode == "wrap" && next_index % 257 == 0);
        sample_valid <= 1'b1;
        strobe_iteration = iteration;
        sample_i <= i_value;
        sample_q <= q_value;
        sample_index <= next_index;
        latch_now <= latch[0];
        current_index = next_index;
        if (next_index < end_index && reset_cycles == 0) stimulus(next_index);
        if (reset_next && reset_cycles == 0) stepping = 1'b1;
        if (stepping) model_sample(next_index, $signed(i_value), $signed(q_value), latch);
        next_index++;
      end
      if (test_mode == "tags") begin
        if (reset_cycles == 0 && next_index <= end_index) tags_issue();
      end else if (iteration > last_issue + 1 && reset_cycles == 0 && next_index <= end_index) begin
        issue_planned();
      end
    end
    begin
      int channel, length, epoch, second, jumps, slews, code_rate, carr_rate, flags, code, run;
      int sums [12];
      int words[ 8];
      longint first, phase, index;
      if (model_dump(
              channel,
              first,
              length,
              phase,
              epoch,
              second,
              jumps,
              slews,
              code_rate,
              carr_rate,
              flags,
              run,
              sums
          ) && first + length < end_index)
        fail($sformatf("expected dump of channel %0d at %0d never came", channel, first));
      if (model_latch(channel, index, words) && index < end_index)
        fail("expected latch record never came");
      if (model_event(channel, code, index) && index < end_index) fail("expected event never came");
      if (model_run(channel, run)) fail("expected run tag pulse never came");
      if (model_late_pulse(channel)) fail("expected start_late_valid pulse never came");
    end
    for (int s = 0; s < 8; s++) begin
      if (ch_late_count[s*8+:8] != 8'(model_late_count(s)))
        fail($sformatf("late count of channel %0d", s));
    end

    $display(
        "dumps %0d (full %0d, jumped %0d, slewed %0d, late %0d, mode %0d, cap %0d), latches %0d, events %0d, fetches %0d (%0d past the bound), clusters %0d",
        dumps_seen, full_dumps, jump_dumps, slew_dumps, late_dumps, mode_dumps, cap_dumps,
        latches_seen, events_seen, fetches, fetch_late, clusters);
    $display("stand-in entries: %0d written (%0d in entry 0, %0d in entry 1), %0d read, %0d overruns, %0d of %0d arrivals met the planned port value",
             entry_writes, entry_used[0], entry_used[1], entry_reads, entry_overruns,
             arrivals_exact, arrivals_seen);
    check_traffic();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Floors on what each test must have exercised. The random test's floors grow with the run,
  // because a 1,023-chip epoch takes 32,736 samples at the highest code rate.

  task automatic check_traffic();
    longint samples = end_index - first_index;
    longint epochs = samples / GPS_EPOCH;
    case (test_mode)
      "r2": begin
        if (jump_dumps != 8) fail($sformatf("%0d jumped dumps, expected 8", jump_dumps));
        foreach (jump_first[k]) begin
          if (jump_first[k] != r2_boundary)
            fail($sformatf("jump applied at %0d, expected %0d", jump_first[k], r2_boundary));
        end
        if (boundary_latches != 8)
          fail($sformatf("%0d latch records of the boundary sample, expected 8", boundary_latches));
        if (mode_first.size() != (r2_apply ? 8 : 0))
          fail($sformatf("%0d dumps with MODE_APPLIED, expected %0d", mode_first.size(), r2_apply ? 8 : 0));
        foreach (mode_first[k]) begin
          if (mode_first[k] != r2_boundary)
            fail($sformatf("mode applied at %0d, expected %0d", mode_first[k], r2_boundary));
        end
      end
      "wrap": begin
        if (slew_dumps < 9) fail($sformatf("%0d slewed dumps, expected 9", slew_dumps));
      end
      "cluster": begin
        if (clusters < 8 * epochs || dumps_seen < 8 * epochs) fail("too little traffic");
      end
      "late_stop": begin
        $display(
            "late STOP rounds: newer MODE %0d (%0d pending at the STOP), newer SLEW %0d (%0d), newer slot change %0d (%0d)",
            late_done[LATE_NEW_MODE], late_held_done[LATE_NEW_MODE], late_done[LATE_NEW_SLEW],
            late_held_done[LATE_NEW_SLEW], late_done[LATE_NEW_SLOT], late_held_done[LATE_NEW_SLOT]);
        for (int k = 0; k < 3; k++) begin
          if (late_done[k] < 3 || late_held_done[k] < 2)
            fail($sformatf("%0d late STOP rounds of kind %0d, %0d of them pending at the STOP",
                           late_done[k], k, late_held_done[k]));
        end
        for (int k = 0; k < 4; k++) begin
          if (late_offset_done[k] < 2)
            fail($sformatf("%0d late STOP rounds with the boundary at START + %0d",
                           late_offset_done[k], k));
        end
      end
      "order": begin
        $display("command order rounds by kind:%s", order_counts());
        $display("START B before and in A's S0: %0d %0d, SLEW while waiting: %0d",
                 order_edge_done[0], order_edge_done[1], order_waiting_slews);
        for (int k = 0; k < ORDER_KINDS; k++) begin
          if (order_done[k] < 4)
            fail($sformatf("%0d command order rounds of kind %0d", order_done[k], k));
        end
        if (order_edge_done[0] < 2 || order_edge_done[1] < 2)
          fail("too few START replacements at A's S0");
        if (order_waiting_slews < 2) fail("too few SLEW commands written while a START waits");
      end
      "tags": begin
        $display("run tag rounds %0d (%s), held dumps in entry 0 and 1: %0d %0d", tags_round,
                 tags_kind, tags_held_entry[0], tags_held_entry[1]);
        for (int k = 1; k < PROBES; k++)
          $display("  %s: START %0d, STOP %0d", probe_name(k), tags_reached[k][0],
                   tags_reached[k][1]);
        if (tags_missed != 0) fail($sformatf("%0d commands did not reach their case", tags_missed));
        if (tags_kind == "tail") begin
          $display("tail probes by cycles after the last running cycle (START refused or taken, STOP refused or taken):");
          for (int k = 1; k < TAIL_OFFSETS - 1; k++) begin
            if (tail_reached[k][0] + tail_reached[k][1] != 0)
              $display("  %0d: START %0d, STOP %0d", k, tail_reached[k][0], tail_reached[k][1]);
          end
          if (tail_reached[TAIL_OFFSETS-1][0] + tail_reached[TAIL_OFFSETS-1][1] != 0)
            $display("  %0d or more: START %0d, STOP %0d", TAIL_OFFSETS - 1,
                     tail_reached[TAIL_OFFSETS-1][0], tail_reached[TAIL_OFFSETS-1][1]);
          begin
            string shown = "";
            for (int k = 1; k < TAIL_OFFSETS; k++)
              if (tail_entry_offsets[k]) shown = {shown, $sformatf(" %0d", k)};
            $display("  %0d probes with the stopping dump also in an entry (offsets%s), %0d rounds planned from a wrong fall cycle",
                     tail_entry_shown, shown, tail_planned_off);
          end
          for (int k = 1; k <= TAIL_SPAN; k++) begin
            if (tail_reached[k][0] == 0 || tail_reached[k][1] == 0)
              fail($sformatf("no START or no STOP %0d cycles after the stop", k));
          end
          if (tail_early != 0) fail($sformatf("%0d probes arrived before the stop", tail_early));
        end else if (tags_reached[PROBE_LATE][0] < TAGS_FLOOR) begin
          fail("too few late STARTs with a live tag");
        end
        if (tags_kind == "entry") begin
          for (int k = PROBE_ENTRY; k <= PROBE_FOREIGN; k++) begin
            if (k > PROBE_READ_2 && k < PROBE_FOREIGN) continue;
            if (tags_reached[k][0] < TAGS_FLOOR || tags_reached[k][1] < TAGS_FLOOR)
              fail($sformatf("too few commands of the case %s", probe_name(k)));
          end
          if (tags_held_entry[0] < 2 || tags_held_entry[1] < 2)
            fail("a held dump in one entry only");
        end else if (tags_kind != "tail") begin
          for (int k = PROBE_PENDING; k <= PROBE_RELEASED; k++) begin
            if (tags_reached[k][0] < TAGS_FLOOR || tags_reached[k][1] < TAGS_FLOOR)
              fail($sformatf("too few commands of the case %s", probe_name(k)));
          end
        end
      end
      default: begin
        if (dumps_seen < 8 + 4 * epochs || full_dumps < 2 * epochs - 1 ||
            latches_seen < 8 * (samples / 1777))
          fail("too little traffic");
        if (carry_index - SLEW_LEAD > first_index + 18 && carry_index < end_index &&
            (carry_commands != 7 || spanning_dumps == 0 || carried_dumps == 0))
          fail($sformatf(
               "carry at %0d: %0d commands before it (expected 7), %0d dumps across it, %0d after it",
               carry_index,
               carry_commands,
               spanning_dumps,
               carried_dumps
               ));
      end
    endcase
    if (slow_fetch != 0 && fetches < samples / 16) fail("too few code fetches");
    if (zero_rate_channel >= 0 && cap_dumps == 0) fail("no integration reached the length cap");
  endtask


endmodule

// one engine as dm_top connects it, so the whole engine is the unit under test
module engine_pair #(
    parameter ENGINE = 0
) (
    input          clk,
    input          rst_n,
    input          sample_valid,
    input  [  5:0] sample_i,
    input  [  5:0] sample_q,
    input  [ 63:0] sample_index,
    input  [  2:0] slot,
    input          latch_now,
    input          cmd_valid,
    input  [  4:0] cmd_channel,
    input  [  2:0] cmd_op,
    input  [ 63:0] cmd_index,
    input  [ 63:0] cmd_start_index,
    input  [ 64:0] cmd_code_phase,
    input  [ 31:0] cmd_carr_phase,
    input  [ 31:0] cmd_code_rate,
    input  [ 31:0] cmd_carr_rate,
    input  [ 63:0] cmd_slew,
    input  [ 63:0] cmd_mode,
    input          upd_valid,
    input  [  4:0] upd_channel,
    input  [ 31:0] upd_code_rate,
    input  [ 31:0] upd_carr_rate,
    input  [  1:0] upd_jump,
    input  [ 63:0] upd_not_before,
    input  [ 79:0] trk_slot_tags,
    output         m_code_valid,
    input          m_code_ready,
    output [ 13:0] m_code_addr,
    input          m_code_rvalid,
    input  [ 31:0] m_code_rdata,
    output [ 31:0] ch_state,
    output [ 63:0] ch_late_count,
    output         mode_applied_valid,
    output [  4:0] mode_applied_channel,
    output         start_late_valid,
    output [  4:0] start_late_channel,
    output         run_valid,
    output [  4:0] run_channel,
    output [  3:0] run_tag,
    output         ev_valid,
    output [  4:0] ev_channel,
    output [  7:0] ev_code,
    output [ 63:0] ev_index,
    output         latch_valid,
    output [  4:0] latch_channel,
    output [ 63:0] latch_sample_index,
    output [255:0] latch_data,
    output         dump_valid,
    output [  4:0] dump_channel,
    output [383:0] dump_sums,
    output [ 63:0] dump_first_index,
    output [ 17:0] dump_length,
    output [ 43:0] dump_code_phase,
    output [  4:0] dump_epoch,
    output [ 15:0] dump_second,
    output [  7:0] dump_jumps,
    output [  7:0] dump_slews,
    output [ 31:0] dump_code_rate,
    output [ 31:0] dump_carr_rate,
    output [  7:0] dump_flags,
    output [  3:0] dump_run
);

  logic nco_valid;
  logic [2:0] nco_channel;
  logic nco_integrate;
  logic nco_restart;
  logic nco_dump;
  logic [5:0] nco_i;
  logic [5:0] nco_q;
  logic [5:0] nco_carr_index;
  logic [11:0] nco_levels;
  logic [238:0] nco_header;

  dm_nco #(
      .ENGINE(ENGINE)
  ) u_nco (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sample_valid        (sample_valid),
      .sample_i            (sample_i),
      .sample_q            (sample_q),
      .sample_index        (sample_index),
      .slot                (slot),
      .latch_now           (latch_now),
      .cmd_valid           (cmd_valid),
      .cmd_channel         (cmd_channel),
      .cmd_op              (cmd_op),
      .cmd_index           (cmd_index),
      .cmd_start_index     (cmd_start_index),
      .cmd_code_phase      (cmd_code_phase),
      .cmd_carr_phase      (cmd_carr_phase),
      .cmd_code_rate       (cmd_code_rate),
      .cmd_carr_rate       (cmd_carr_rate),
      .cmd_slew            (cmd_slew),
      .cmd_mode            (cmd_mode),
      .upd_valid           (upd_valid),
      .upd_channel         (upd_channel),
      .upd_code_rate       (upd_code_rate),
      .upd_carr_rate       (upd_carr_rate),
      .upd_jump            (upd_jump),
      .upd_not_before      (upd_not_before),
      .trk_slot_tags       (trk_slot_tags),
      .m_code_valid        (m_code_valid),
      .m_code_ready        (m_code_ready),
      .m_code_addr         (m_code_addr),
      .m_code_rvalid       (m_code_rvalid),
      .m_code_rdata        (m_code_rdata),
      .ch_state            (ch_state),
      .ch_late_count       (ch_late_count),
      .mode_applied_valid  (mode_applied_valid),
      .mode_applied_channel(mode_applied_channel),
      .start_late_valid    (start_late_valid),
      .start_late_channel  (start_late_channel),
      .run_valid           (run_valid),
      .run_channel         (run_channel),
      .run_tag             (run_tag),
      .ev_valid            (ev_valid),
      .ev_channel          (ev_channel),
      .ev_code             (ev_code),
      .ev_index            (ev_index),
      .latch_valid         (latch_valid),
      .latch_channel       (latch_channel),
      .latch_sample_index  (latch_sample_index),
      .latch_data          (latch_data),
      .nco_valid           (nco_valid),
      .nco_channel         (nco_channel),
      .nco_integrate       (nco_integrate),
      .nco_restart         (nco_restart),
      .nco_dump            (nco_dump),
      .nco_i               (nco_i),
      .nco_q               (nco_q),
      .nco_carr_index      (nco_carr_index),
      .nco_levels          (nco_levels),
      .nco_header          (nco_header)
  );

  dm_corr #(
      .ENGINE(ENGINE)
  ) u_corr (
      .clk             (clk),
      .rst_n           (rst_n),
      .nco_valid       (nco_valid),
      .nco_channel     (nco_channel),
      .nco_integrate   (nco_integrate),
      .nco_restart     (nco_restart),
      .nco_dump        (nco_dump),
      .nco_i           (nco_i),
      .nco_q           (nco_q),
      .nco_carr_index  (nco_carr_index),
      .nco_levels      (nco_levels),
      .nco_header      (nco_header),
      .dump_valid      (dump_valid),
      .dump_channel    (dump_channel),
      .dump_sums       (dump_sums),
      .dump_first_index(dump_first_index),
      .dump_length     (dump_length),
      .dump_code_phase (dump_code_phase),
      .dump_epoch      (dump_epoch),
      .dump_second     (dump_second),
      .dump_jumps      (dump_jumps),
      .dump_slews      (dump_slews),
      .dump_code_rate  (dump_code_rate),
      .dump_carr_rate  (dump_carr_rate),
      .dump_flags      (dump_flags),
      .dump_run        (dump_run)
  );

endmodule
