module tb_engine;

  import "DPI-C" function void model_reset();
  import "DPI-C" function void model_code(
    input int address,
    input int word
  );
  import "DPI-C" function void model_command(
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
    input longint mode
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
    output int sums[12]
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

  localparam ENGINE = 1;
  localparam CODE_WORDS = 13824;
  localparam FIRST_INDEX = 64'd5000;
  localparam [31:0] RATE_MAX = 32'h0800_0000;
  localparam TAIL_SAMPLES = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sample_valid = 1'b0;
  logic [5:0] sample_i = 6'd0;
  logic [5:0] sample_q = 6'd0;
  logic [63:0] sample_index = 64'd0;
  logic [2:0] slot = 3'd0;
  logic latch_now = 1'b0;
  logic cmd_valid = 1'b0;
  logic [4:0] cmd_channel = 5'd0;
  logic [2:0] cmd_op = 3'd0;
  logic [63:0] cmd_index = 64'd0;
  logic [63:0] cmd_start_index = 64'd0;
  logic [64:0] cmd_code_phase = 65'd0;
  logic [31:0] cmd_carr_phase = 32'd0;
  logic [31:0] cmd_code_rate = 32'd0;
  logic [31:0] cmd_carr_rate = 32'd0;
  logic [63:0] cmd_slew = 64'd0;
  logic [63:0] cmd_mode = 64'd0;
  logic upd_valid = 1'b0;
  logic [4:0] upd_channel = 5'd0;
  logic [31:0] upd_code_rate = 32'd0;
  logic [31:0] upd_carr_rate = 32'd0;
  logic [1:0] upd_jump = 2'd0;
  logic [63:0] upd_not_before = 64'd0;
  logic m_code_valid;
  logic m_code_ready = 1'b0;
  logic [13:0] m_code_addr;
  logic m_code_rvalid = 1'b0;
  logic [31:0] m_code_rdata = 32'd0;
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
      .dump_flags          (dump_flags)
  );

  // code memory with backpressure and in-order responses of varying latency
  logic [31:0] code_memory[CODE_WORDS];
  longint response_due[$];
  logic [31:0] response_data[$];
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      response_due.delete();
      response_data.delete();
    end
    if (rst_n && m_code_valid && m_code_ready) begin
      if (m_code_addr >= CODE_WORDS) $error("code fetch outside memory: %0d", m_code_addr);
      response_due.push_back(cycle + $urandom_range(2, 40));
      response_data.push_back(code_memory[m_code_addr%CODE_WORDS]);
    end
    m_code_ready  <= ($urandom_range(0, 3) != 0);
    m_code_rvalid <= 1'b0;
    if (rst_n && response_due.size() != 0 && response_due[0] <= cycle) begin
      void'(response_due.pop_front());
      m_code_rvalid <= 1'b1;
      m_code_rdata  <= response_data.pop_front();
    end
  end

  // scoreboard
  int errors = 0;
  int dumps_seen = 0;
  int latches_seen = 0;
  int events_seen = 0;
  int full_dumps = 0;
  int jump_dumps = 0;
  int slew_dumps = 0;
  int late_dumps = 0;
  int mode_dumps = 0;
  int cap_dumps = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR: %s", what);
  endtask

  always @(posedge clk) begin
    int channel, length, epoch, second, jumps, slews, code_rate, carr_rate, flags;
    int sums [12];
    int words[ 8];
    int code;
    longint first, phase, index;
    if (rst_n && dump_valid) begin
      dumps_seen++;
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
              sums
          )) begin
        fail($sformatf("unexpected dump of channel %0d at %0d", dump_channel, dump_first_index));
      end else begin
        if (dump_channel != 5'(ENGINE * 8 + channel) || dump_first_index != 64'(first) ||
            dump_length != 18'(length) || dump_code_phase != 44'(phase) ||
            dump_epoch != 5'(epoch) || dump_second != 16'(second) ||
            dump_jumps != 8'(jumps) || dump_slews != 8'(slews) ||
            dump_code_rate != 32'(code_rate) || dump_carr_rate != 32'(carr_rate) ||
            dump_flags != 8'(flags)) begin
          fail($sformatf(
               "dump header: seen ch %0d first %0d len %0d phase %h K %0d N %0d j %0d s %0d rates %h %h flags %h; expected ch %0d first %0d len %0d phase %h K %0d N %0d j %0d s %0d rates %h %h flags %h",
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
               flags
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

  // loop processor stand-in: one update after every full dump, some with jumps, some late
  longint pending_due[8];
  int pending_jump[8];
  longint pending_not_before[8];
  logic [31:0] channel_rate[8];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < 8; k++) pending_due[k] <= 0;
    end else if (dump_valid && !dump_flags[0]) begin
      int s;
      int draw;
      s = dump_channel[2:0];
      draw = $urandom_range(0, 99);
      pending_due[s] <= dump_first_index + dump_length + $urandom_range(2, 200);
      pending_jump[s] <= draw < 25 ? 1 : draw < 50 ? 2 : 0;
      pending_not_before[s] <= draw >= 90 ? dump_first_index : dump_first_index + dump_length + 64;
    end
  end

  // stimulus
  int seed;
  int zero_rate_channel = -1;
  longint reset_rel = -1;
  int reset_cycles = 0;
  logic stepping = 1'b1;
  longint next_index = FIRST_INDEX;
  longint current_index = 0;
  longint end_index;

  function automatic longint mode_word(int pilot_replica, int data_replica, int pilot_slot,
                                       int data_slot, int early, int very);
    return longint'(pilot_replica) | (longint'(data_replica) << 2) | (longint'(pilot_slot) << 4) |
        (longint'(data_slot) << 12) | (longint'(early) << 20) | (longint'(very) << 36);
  endfunction

  task automatic command(input int op, input int channel, input longint start_index,
                         input int second, input int epoch, input int chip, input int frac,
                         input int carr, input int code_rate, input int carr_rate,
                         input longint slew, input longint mode);
    cmd_valid <= 1'b1;
    cmd_channel <= 5'(ENGINE * 8 + channel);
    cmd_op <= 3'(op);
    cmd_index <= current_index;
    cmd_start_index <= start_index;
    cmd_code_phase <= {16'(second), 5'(epoch), 12'(chip), 32'(frac)};
    cmd_carr_phase <= carr;
    cmd_code_rate <= code_rate;
    cmd_carr_rate <= carr_rate;
    cmd_slew <= slew;
    cmd_mode <= mode;
    model_command(op, channel, current_index, start_index, second, epoch, chip, frac, carr,
                  code_rate, carr_rate, slew, mode);
  endtask

  task automatic start_channel(input int s, input longint at);
    int long_code = s < 5;
    int length = long_code ? 1023 : 4092;
    int period = long_code ? 20 : 25;
    int slot_number = long_code ? 100 + s : 2 * s;
    int rate = (s == zero_rate_channel) ? 0 : int'(RATE_MAX) - $urandom_range(0, 4095);
    command(1, s, at, $urandom_range(0, 65535), period - 1, length - 1 - $urandom_range(0, 3),
            $urandom, $urandom, rate, $urandom_range(0, 32'h00ff_ffff) - 32'h0080_0000, 0,
            mode_word(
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
            ));
    channel_rate[s] = rate;
  endtask

  // one action per strobe at most, chosen from the sample index
  task automatic stimulus(input longint n);
    int s;
    longint rel = n - FIRST_INDEX;
    for (s = 0; s < 8; s++) begin
      if (pending_due[s] != 0 && n >= pending_due[s]) begin
        int rate = channel_rate[s] + $urandom_range(0, 2000) - 1000;
        int carrier_rate = $urandom;
        if (32'(rate) > RATE_MAX) rate = RATE_MAX;
        upd_valid <= 1'b1;
        upd_channel <= 5'(ENGINE * 8 + s);
        upd_code_rate <= rate;
        upd_carr_rate <= carrier_rate;
        upd_jump <= 2'(pending_jump[s]);
        upd_not_before <= pending_not_before[s];
        model_update(s, rate, carrier_rate, pending_jump[s], pending_not_before[s],
                     s == 0 ? n + 1 : n);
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

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("samples=%d", end_index)) end_index = 120000;
    if (!$value$plusargs("zero_rate=%d", zero_rate_channel)) zero_rate_channel = -1;
    if (!$value$plusargs("reset_at=%d", reset_rel)) reset_rel = -1;
    end_index += FIRST_INDEX;
    model_reset();
    for (int k = 0; k < CODE_WORDS; k++) begin
      code_memory[k] = $urandom;
      model_code(k, code_memory[k]);
    end
    for (int s = 0; s < 8; s++) pending_due[s] = 0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // the strobe runs on past the end, so the last samples of every channel leave the engine
    while (next_index < end_index + TAIL_SAMPLES) begin
      @(posedge clk);
      slot <= slot + 3'd1;
      sample_valid <= 1'b0;
      cmd_valid <= 1'b0;
      upd_valid <= 1'b0;

      // reset in mid-traffic, then a START in the first cycle out of reset; the model
      // starts again at the first strobe after the release
      if (reset_cycles > 0) begin
        reset_cycles--;
        if (reset_cycles == 0) begin
          rst_n <= 1'b1;
          command(1, 0, current_index + 64, 3, 19, 1020, 32'h8000_0000, 0, int'(RATE_MAX), 0, 0,
                  mode_word(2, 3, 100, 100, 16'h2000, 16'h8000));
          channel_rate[0] = RATE_MAX;
        end
      end else if (reset_rel >= 0 && slot == 3'd3 && next_index == FIRST_INDEX + reset_rel) begin
        rst_n <= 1'b0;
        reset_cycles = 13;
        stepping = 1'b0;
        model_reset();
      end

      if (slot == 3'd7) begin
        logic [5:0] i_value;
        logic [5:0] q_value;
        int latch;
        i_value = 6'($urandom);
        q_value = 6'($urandom);
        latch   = (next_index % 1777) == 0;
        sample_valid <= 1'b1;
        sample_i <= i_value;
        sample_q <= q_value;
        sample_index <= next_index;
        latch_now <= latch[0];
        current_index = next_index;
        if (next_index < end_index && reset_cycles == 0) stimulus(next_index);
        if (rst_n && reset_cycles == 0) stepping = 1'b1;
        if (stepping) model_sample(next_index, $signed(i_value), $signed(q_value), latch);
        next_index++;
      end
    end
    begin
      int channel, length, epoch, second, jumps, slews, code_rate, carr_rate, flags, code;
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
              sums
          ) && first + length < end_index)
        fail($sformatf("expected dump of channel %0d at %0d never came", channel, first));
      if (model_latch(channel, index, words) && index < end_index)
        fail("expected latch record never came");
      if (model_event(channel, code, index) && index < end_index) fail("expected event never came");
    end
    for (int s = 0; s < 8; s++) begin
      if (ch_late_count[s*8+:8] != 8'(model_late_count(s)))
        fail($sformatf("late count of channel %0d", s));
    end

    $display(
        "dumps %0d (full %0d, jumped %0d, slewed %0d, late %0d, mode %0d, cap %0d), latches %0d, events %0d",
        dumps_seen, full_dumps, jump_dumps, slew_dumps, late_dumps, mode_dumps, cap_dumps,
        latches_seen, events_seen);
    if (dumps_seen < 20 || full_dumps < 5 || latches_seen < 8) fail("too little traffic");
    if (zero_rate_channel >= 0 && cap_dumps == 0) fail("no integration reached the length cap");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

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
    output [  7:0] dump_flags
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
  logic [234:0] nco_header;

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
      .dump_flags      (dump_flags)
  );

endmodule
