module tb_bj #(
    parameter int ENGINES = 4
);

  localparam int NCH = 8 * ENGINES;
  localparam int LATENCY = 7;
  localparam int RESET_GAP = 12;
  localparam int DRAIN_CYCLES = 3000;
  localparam longint MAX_CYCLES = 64'd5000000;

  // emulated engines and loop processor
  import "DPI-C" function int bjb_init(
    input string test,
    input int seed,
    input int channels
  );
  import "DPI-C" function void bjb_cfg(
    input  int channel,
    output int cfg,
    output int enable,
    output int replica
  );
  import "DPI-C" function int bjb_gap();
  import "DPI-C" function int bjb_ready();
  import "DPI-C" function int bjb_reset_due();
  import "DPI-C" function void bjb_reset_seen(input int outstanding);
  import "DPI-C" function void bjb_request(
    input int channel,
    input int dir
  );
  import "DPI-C" function void bjb_observe(
    input int channel,
    input int status,
    input int verified
  );
  import "DPI-C" function void bjb_event(
    input int code,
    input int channel,
    input int lost
  );
  import "DPI-C" function int bjb_beat(
    output int channel,
    output int flags,
    output int sums[12],
    output longint first_index,
    output int length,
    output int jumps,
    output int slews,
    output int trk_word
  );
  import "DPI-C" function string bjb_finish(input int lost);

  // reference model
  import "DPI-C" function void bjm_reset(input int nch);
  import "DPI-C" function int bjm_feed(
    input int channel,
    input int flags,
    input int sums[12],
    input longint first_index,
    input int length,
    input int jumps,
    input int slews,
    input int cfg,
    input int enable,
    input int replica,
    input int trk_word
  );
  import "DPI-C" function int bjm_status(input int channel);
  import "DPI-C" function int bjm_passed(input int channel);
  import "DPI-C" function longint bjm_event_word(input int word);

  typedef struct {
    longint       target;
    bit           request;
    logic [1:0]   dir;
    logic [4:0]   channel;
    bit           fail;
    logic [511:0] status;
    logic [31:0]  passed;
  } expect_t;

  typedef logic [7:0][63:0] record_t;

  logic         clk = 1'b0;
  logic         rst_n;
  logic         feed_valid;
  logic [  4:0] feed_channel;
  logic [  7:0] feed_flags;
  logic [383:0] feed_sums;
  logic [ 63:0] feed_first_index;
  logic [ 17:0] feed_length;
  logic [  4:0] feed_epoch;
  logic [ 15:0] feed_second;
  logic [  7:0] feed_jumps;
  logic [  7:0] feed_slews;
  logic [511:0] ch_bj_cfg;
  logic [ 31:0] ch_bj_enable;
  logic [ 63:0] ch_pilot_replica;
  logic [511:0] trk_status;
  wire          bj_valid;
  wire  [  4:0] bj_channel;
  wire  [  1:0] bj_dir;
  wire  [ 31:0] bj_verified;
  wire  [511:0] bj_status;
  wire          bj_irq_jump;
  wire          bj_irq_fail;
  wire          m_evt_valid;
  logic         m_evt_ready;
  wire  [ 63:0] m_evt_data;
  wire          m_evt_last;

  dm_bj #(
      .ENGINES(ENGINES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .feed_valid      (feed_valid),
      .feed_channel    (feed_channel),
      .feed_flags      (feed_flags),
      .feed_sums       (feed_sums),
      .feed_first_index(feed_first_index),
      .feed_length     (feed_length),
      .feed_epoch      (feed_epoch),
      .feed_second     (feed_second),
      .feed_jumps      (feed_jumps),
      .feed_slews      (feed_slews),
      .ch_bj_cfg       (ch_bj_cfg),
      .ch_bj_enable    (ch_bj_enable),
      .ch_pilot_replica(ch_pilot_replica),
      .trk_status      (trk_status),
      .bj_valid        (bj_valid),
      .bj_channel      (bj_channel),
      .bj_dir          (bj_dir),
      .bj_verified     (bj_verified),
      .bj_status       (bj_status),
      .bj_irq_jump     (bj_irq_jump),
      .bj_irq_fail     (bj_irq_fail),
      .m_evt_valid     (m_evt_valid),
      .m_evt_ready     (m_evt_ready),
      .m_evt_data      (m_evt_data),
      .m_evt_last      (m_evt_last)
  );

  always #1 clk = ~clk;

  // shared state of driver and monitor
  longint          cycle;
  int              errors;
  bit              draining;
  bit              loss_allowed;
  expect_t         pending                                                       [$];
  record_t         expected                                                      [$];
  logic    [511:0] exp_status;
  logic    [ 31:0] exp_passed;
  logic    [ 31:0] enable_last;
  logic    [ 63:0] beats                                                         [8];
  int              beat_count;
  int              lost_accounted;
  int              records_seen;
  int              requests_seen;
  int              codes_seen                                                    [3];

  wire     [ 31:0] present = (NCH == 32) ? 32'hffffffff : (32'd1 << NCH) - 32'd1;

  function automatic void error(string text);
    errors++;
    if (errors <= 10) $display("ERROR: cycle %0d: %s", cycle, text);
  endfunction

  function automatic void forget();
    pending.delete();
    expected.delete();
    exp_status     = '0;
    exp_passed     = '0;
    beat_count     = 0;
    lost_accounted = 0;
  endfunction

  // monitor: sees the values of the cycle that has just ended
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      expect_t now;
      bit      due;
      due = pending.size() != 0 && pending[0].target == cycle;
      if (due) begin
        now = pending[0];
        pending.delete(0);
        exp_status = now.status;
        exp_passed = now.passed;
      end

      // requests and pulses
      if (due && now.request) begin
        if (!bj_valid || bj_channel != now.channel || bj_dir != now.dir || !bj_irq_jump)
          error($sformatf(
                "expected request channel %0d dir %0d, got valid %0b channel %0d dir %0d",
                now.channel,
                now.dir,
                bj_valid,
                bj_channel,
                bj_dir
                ));
      end else if (bj_valid || bj_irq_jump) begin
        error($sformatf("unexpected request channel %0d dir %0d", bj_channel, bj_dir));
      end
      if (bj_irq_fail != (due && now.fail)) error($sformatf("bj_irq_fail %0b", bj_irq_fail));
      if (bj_valid) begin
        bjb_request(int'(bj_channel), int'(bj_dir));
        requests_seen++;
      end

      // status and verified levels
      if (bj_status !== exp_status) begin
        for (int c = 0; c < 32; c++)
        if (bj_status[16*c+:16] !== exp_status[16*c+:16])
          error($sformatf(
                "channel %0d status 0x%04x, expected 0x%04x",
                c,
                bj_status[16*c+:16],
                exp_status[16*c+:16]
                ));
      end
      if (bj_verified !== ((exp_passed | ~enable_last) & present))
        error($sformatf(
              "bj_verified 0x%08x, expected 0x%08x",
              bj_verified,
              (exp_passed | ~enable_last) & present
              ));
      if (due)
        for (int c = 0; c < NCH; c++)
        bjb_observe(c, int'(bj_status[16*c+:16]), int'(bj_verified[c]));

      // event records
      if (m_evt_valid && m_evt_ready) begin
        beats[beat_count] = m_evt_data;
        if (m_evt_last != (beat_count == 7)) error("m_evt_last out of place");
        beat_count++;
        if (beat_count == 8) begin
          beat_count = 0;
          check_record();
        end
      end
    end
    enable_last <= ch_bj_enable;
  end

  task automatic check_record();
    int lost;
    int skip;
    record_t want;
    lost = int'(beats[7][15:0]);
    skip = lost - lost_accounted;
    records_seen++;
    if (beats[0][23:16] >= 8'h30 && beats[0][23:16] <= 8'h32)
      codes_seen[int'(beats[0][23:16])-'h30]++;
    bjb_event(int'(beats[0][23:16]), int'(beats[0][31:24]), lost);
    if (skip != 0 && !loss_allowed) error($sformatf("%0d events lost", skip));
    if (skip < 0 || skip > expected.size()) begin
      error($sformatf("loss count %0d after %0d", lost, lost_accounted));
      skip = 0;
    end
    for (int k = 0; k < skip; k++) expected.delete(0);
    lost_accounted = lost;
    if (beats[0][9] != (skip != 0))
      error($sformatf("LOST flag %0b with %0d lost", beats[0][9], skip));
    if (expected.size() == 0) begin
      error($sformatf("unexpected record code 0x%02x channel %0d", beats[0][23:16], beats[0][31:24]
            ));
      return;
    end
    want = expected[0];
    expected.delete(0);
    for (int w = 0; w < 7; w++) begin
      logic [63:0] got;
      got = beats[w];
      if (w == 0) got[9] = 1'b0;
      if (got !== want[w])
        error($sformatf(
              "record code 0x%02x channel %0d word %0d 0x%016x, expected 0x%016x",
              want[0][23:16],
              want[0][31:24],
              w,
              got,
              want[w]
              ));
    end
    if (beats[7][63:16] != '0) error("record word 7 upper bits set");
  endtask

  // stimulus helpers
  // the whole buses are assigned at once, because the simulators differ on
  // nonblocking writes to variable slices
  task automatic drive_config();
    logic [511:0] cfg_bus;
    logic [ 31:0] enable_bus;
    logic [ 63:0] replica_bus;
    for (int c = 0; c < 32; c++) begin
      int cfg, enable, replica;
      bjb_cfg(c, cfg, enable, replica);
      cfg_bus[16*c+:16]   = cfg[15:0];
      enable_bus[c]       = enable[0];
      replica_bus[2*c+:2] = replica[1:0];
    end
    ch_bj_cfg        <= cfg_bus;
    ch_bj_enable     <= enable_bus;
    ch_pilot_replica <= replica_bus;
  endtask

  task automatic drive_idle();
    feed_valid       <= 1'b0;
    feed_channel     <= 5'($urandom);
    feed_flags       <= 8'($urandom);
    feed_sums        <= {12{$urandom}};
    feed_first_index <= {$urandom, $urandom};
    feed_length      <= 18'($urandom);
    feed_jumps       <= 8'($urandom);
    feed_slews       <= 8'($urandom);
    feed_epoch       <= 5'($urandom);
    feed_second      <= 16'($urandom);
    trk_status       <= {16{$urandom}};
    m_evt_ready      <= draining ? 1'b1 : 1'(bjb_ready());
  endtask

  // drives one beat into the cycle after this edge; returns 0 when the stimulus is done
  task automatic drive_beat(output bit driven);
    int channel, flags, length, jumps, slews, trk_word, result;
    int sums[12];
    int cfg, enable, replica;
    longint first_index;
    logic [383:0] packed_sums;
    logic [511:0] words;
    expect_t entry;
    record_t record;
    driven = 1'b0;
    if (bjb_beat(channel, flags, sums, first_index, length, jumps, slews, trk_word) == 0) return;
    drive_config();
    bjb_cfg(channel, cfg, enable, replica);
    for (int k = 0; k < 12; k++) packed_sums[32*k+:32] = sums[k];
    words = {16{$urandom}};
    words[16*channel+:16] = trk_word[15:0];
    feed_valid       <= 1'b1;
    feed_channel     <= channel[4:0];
    feed_flags       <= flags[7:0];
    feed_sums        <= packed_sums;
    feed_first_index <= first_index;
    feed_length      <= length[17:0];
    feed_jumps       <= jumps[7:0];
    feed_slews       <= slews[7:0];
    feed_epoch       <= 5'($urandom);
    feed_second      <= 16'($urandom);
    trk_status       <= words;
    m_evt_ready      <= draining ? 1'b1 : 1'(bjb_ready());

    result = bjm_feed(channel, flags, sums, first_index, length, jumps, slews, cfg, enable, replica,
                      trk_word);
    entry.target = cycle + 64'(1 + LATENCY);
    entry.request = result[0];
    entry.dir = result[2:1];
    entry.channel = channel[4:0];
    entry.fail = result[4];
    entry.status = '0;
    entry.passed = '0;
    for (int c = 0; c < NCH; c++) begin
      entry.status[16*c+:16] = 16'(bjm_status(c));
      entry.passed[c]        = bjm_passed(c) != 0;
    end
    pending.push_back(entry);
    if (result[3]) begin
      for (int w = 0; w < 8; w++) record[w] = bjm_event_word(w);
      expected.push_back(record);
    end
    driven = 1'b1;
  endtask

  // driver
  initial begin
    string test;
    int    seed;
    int    gap;
    int    reset_cycles;
    bit    driven;
    string verdict;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (bjb_init(test, seed, NCH) != 0) begin
      $display("TEST FAILED: %s", bjb_finish(0));
      $finish;
    end
    loss_allowed = test == "stall" || test == "reset";
    bjm_reset(NCH);
    cycle    = 0;
    errors   = 0;
    draining = 1'b0;
    forget();
    rst_n <= 1'b0;
    drive_idle();
    drive_config();
    enable_last = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    gap = 3;

    forever begin
      @(posedge clk);
      if (cycle > MAX_CYCLES) begin
        error("cycle limit reached");
        break;
      end
      gap--;
      if (gap > 0) begin
        drive_idle();
        continue;
      end

      drive_beat(driven);
      if (!driven) begin
        drive_idle();
        break;
      end
      gap = bjb_gap();

      // reset in mid-traffic, anywhere in the beat's pipeline or later, then
      // a beat in the first cycle after it
      reset_cycles = bjb_reset_due();
      if (reset_cycles > 0) begin
        repeat (1 + $urandom_range(
            RESET_GAP
        )) begin
          @(posedge clk);
          drive_idle();
        end
        rst_n <= 1'b0;
        bjb_reset_seen(expected.size());
        repeat (reset_cycles) begin
          @(posedge clk);
          drive_idle();
        end
        @(posedge clk);
        forget();
        bjm_reset(NCH);
        rst_n <= 1'b1;
        drive_beat(driven);
        if (!driven) begin
          drive_idle();
          break;
        end
        gap = bjb_gap();
      end
    end

    // drain the records
    draining = 1'b1;
    repeat (DRAIN_CYCLES) begin
      @(posedge clk);
      drive_idle();
    end
    @(posedge clk);
    if (pending.size() != 0) error($sformatf("%0d decisions never checked", pending.size()));
    // events lost after the last record that arrived are counted only inside
    if (loss_allowed) begin
      int tail;
      tail = int'(dut.u_evt.lost_count_reg) - lost_accounted;
      if (tail < 0 || tail > expected.size()) error($sformatf("%0d lost at the end", tail));
      else repeat (tail) expected.delete(0);
      lost_accounted += tail;
    end
    if (expected.size() != 0)
      error($sformatf("%0d expected records never arrived", expected.size()));
    if (beat_count != 0) error("a record was left unfinished");
    verdict = bjb_finish(lost_accounted);
    if (verdict != "") error(verdict);
    $display(
        "bj %s: %0d cycles, %0d requests, %0d records (%0d 0x30, %0d 0x31, %0d 0x32), %0d lost",
        test, cycle, requests_seen, records_seen, codes_seen[0], codes_seen[1], codes_seen[2],
        lost_accounted);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
