module tb_bjstat;

  localparam int ENGINES = 4;
  localparam int CHANNELS = 8 * ENGINES;
  localparam longint MAX_CYCLES = 64'd600000000;

  import "DPI-C" function void tb_defaults();
  import "DPI-C" function void tb_option(input string name, input real value);
  import "DPI-C" function int tb_init(input string test, input int seed);
  import "DPI-C" function void tb_observe(input longint cycle, input bit [511:0] trk_status,
                                          input bit [511:0] bj_status, input int bj_verified);
  import "DPI-C" function int tb_cycle();
  import "DPI-C" function int tb_reset_request();
  import "DPI-C" function int tb_dump(input int engine, output int channel, output bit [383:0] sums,
                                      output longint first_index, output int length,
                                      output longint code_phase, output int epoch, output int second,
                                      output int jumps, output int slews, output int code_rate,
                                      output int carr_rate, output int flags);
  import "DPI-C" function int tb_cfg_changed();
  import "DPI-C" function int tb_cfg_word(input int channel, input int word);
  import "DPI-C" function int tb_bj_cfg();
  import "DPI-C" function void tb_sync(output int polarity, output int sec_code);
  import "DPI-C" function void tb_update(input int engine, input int channel, input int code_rate,
                                         input int carr_rate, input int jump, input longint not_before);
  import "DPI-C" function void tb_feed(input int channel, input int flags, input bit [383:0] sums,
                                       input longint first_index, input int length, input int epoch,
                                       input int second, input int jumps, input int slews);
  import "DPI-C" function void tb_bj_outputs(input int valid, input int channel, input int dir,
                                             input int irq_jump, input int irq_fail);
  import "DPI-C" function void tb_bj_event_beat(input longint data, input int last);
  import "DPI-C" function void tb_record_beat(input longint data, input int last);
  import "DPI-C" function void tb_event_beat(input longint data, input int last);
  import "DPI-C" function void tb_overrun(input int dump_mask, input int event_mask);
  import "DPI-C" function int tb_finish();
  import "DPI-C" function string tb_reason();

  logic                      clk;
  logic                      rst_n;

  logic [       ENGINES-1:0] dump_valid;
  logic [     5*ENGINES-1:0] dump_channel;
  logic [   384*ENGINES-1:0] dump_sums;
  logic [    64*ENGINES-1:0] dump_first_index;
  logic [    18*ENGINES-1:0] dump_length;
  logic [    44*ENGINES-1:0] dump_code_phase;
  logic [     5*ENGINES-1:0] dump_epoch;
  logic [    16*ENGINES-1:0] dump_second;
  logic [     8*ENGINES-1:0] dump_jumps;
  logic [     8*ENGINES-1:0] dump_slews;
  logic [    32*ENGINES-1:0] dump_code_rate;
  logic [    32*ENGINES-1:0] dump_carr_rate;
  logic [     8*ENGINES-1:0] dump_flags;
  logic [       ENGINES-1:0] upd_valid;
  logic [     5*ENGINES-1:0] upd_channel;
  logic [    32*ENGINES-1:0] upd_code_rate;
  logic [    32*ENGINES-1:0] upd_carr_rate;
  logic [     2*ENGINES-1:0] upd_jump;
  logic [    64*ENGINES-1:0] upd_not_before;
  logic [  320*CHANNELS-1:0] ch_loop_cfg;
  logic [   16*CHANNELS-1:0] ch_bj_cfg;
  logic [      CHANNELS-1:0] ch_bj_enable;
  logic [    2*CHANNELS-1:0] ch_pilot_replica;
  logic [              31:0] sync_done;
  logic [              31:0] sync_polarity;
  logic [              24:0] sec_code;
  logic [          4*25-1:0] sec_codes;
  logic [          32*2-1:0] ch_sec_sel;
  logic [       ENGINES-1:0] ev_valid;
  logic [     5*ENGINES-1:0] ev_channel;
  logic [     8*ENGINES-1:0] ev_code;
  logic [    64*ENGINES-1:0] ev_index;
  logic                      m_rec_valid;
  logic [              63:0] m_rec_data;
  logic                      m_rec_last;
  logic                      m_evt_valid;
  logic [              63:0] m_evt_data;
  logic                      m_evt_last;
  logic [   16*CHANNELS-1:0] trk_status;
  logic [       ENGINES-1:0] trk_dump_overrun;
  logic [       ENGINES-1:0] trk_evt_overrun;
  logic                      feed_valid;
  logic [               4:0] feed_channel;
  logic [               7:0] feed_flags;
  logic [             383:0] feed_sums;
  logic [              63:0] feed_first_index;
  logic [              17:0] feed_length;
  logic [               4:0] feed_epoch;
  logic [              15:0] feed_second;
  logic [               7:0] feed_jumps;
  logic [               7:0] feed_slews;
  logic                      bj_valid;
  logic [               4:0] bj_channel;
  logic [               1:0] bj_dir;
  logic [              31:0] bj_verified;
  logic [   16*CHANNELS-1:0] bj_status;
  logic                      bj_irq_jump;
  logic                      bj_irq_fail;
  logic                      m_bj_evt_valid;
  logic [              63:0] m_bj_evt_data;
  logic                      m_bj_evt_last;

  bjstat_pair #(
      .ENGINES(ENGINES)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .dump_valid       (dump_valid),
      .dump_channel     (dump_channel),
      .dump_sums        (dump_sums),
      .dump_first_index (dump_first_index),
      .dump_length      (dump_length),
      .dump_code_phase  (dump_code_phase),
      .dump_epoch       (dump_epoch),
      .dump_second      (dump_second),
      .dump_jumps       (dump_jumps),
      .dump_slews       (dump_slews),
      .dump_code_rate   (dump_code_rate),
      .dump_carr_rate   (dump_carr_rate),
      .dump_flags       (dump_flags),
      .upd_valid        (upd_valid),
      .upd_channel      (upd_channel),
      .upd_code_rate    (upd_code_rate),
      .upd_carr_rate    (upd_carr_rate),
      .upd_jump         (upd_jump),
      .upd_not_before   (upd_not_before),
      .ch_loop_cfg      (ch_loop_cfg),
      .ch_bj_cfg        (ch_bj_cfg),
      .ch_bj_enable     (ch_bj_enable),
      .ch_pilot_replica (ch_pilot_replica),
      .sync_done        (sync_done),
      .sync_polarity    (sync_polarity),
      .sync_step_valid  (1'b0),
      .sync_step_channel(5'd0),
      .sync_step_dir    (1'b0),
      .sec_codes        (sec_codes),
      .ch_sec_sel       (ch_sec_sel),
      .ev_valid         (ev_valid),
      .ev_channel       (ev_channel),
      .ev_code          (ev_code),
      .ev_index         (ev_index),
      .m_rec_valid      (m_rec_valid),
      .m_rec_ready      (1'b1),
      .m_rec_data       (m_rec_data),
      .m_rec_last       (m_rec_last),
      .m_evt_valid      (m_evt_valid),
      .m_evt_ready      (1'b1),
      .m_evt_data       (m_evt_data),
      .m_evt_last       (m_evt_last),
      .trk_status       (trk_status),
      .trk_dump_overrun (trk_dump_overrun),
      .trk_evt_overrun  (trk_evt_overrun),
      .feed_valid       (feed_valid),
      .feed_channel     (feed_channel),
      .feed_flags       (feed_flags),
      .feed_sums        (feed_sums),
      .feed_first_index (feed_first_index),
      .feed_length      (feed_length),
      .feed_epoch       (feed_epoch),
      .feed_second      (feed_second),
      .feed_jumps       (feed_jumps),
      .feed_slews       (feed_slews),
      .bj_valid         (bj_valid),
      .bj_channel       (bj_channel),
      .bj_dir           (bj_dir),
      .bj_verified      (bj_verified),
      .bj_status        (bj_status),
      .bj_irq_jump      (bj_irq_jump),
      .bj_irq_fail      (bj_irq_fail),
      .m_bj_evt_valid   (m_bj_evt_valid),
      .m_bj_evt_ready   (1'b1),
      .m_bj_evt_data    (m_bj_evt_data),
      .m_bj_evt_last    (m_bj_evt_last)
  );

  always #1 clk = ~clk;

  // every secondary-code register holds the one code, so any selection wipes alike
  assign sec_codes = {4{sec_code}};

  longint cycle;
  bit     running;
  string  option_names[13] = '{"cn0", "trials", "dumps", "start", "dll_bw", "pll_bw", "fll_bw", "spacing", "freq",
                               "threshold", "pass", "window", "cn0_min"};

  // plays dm_regs: the active loop words, CH_BJ, BJ_ENABLE and PILOT_REPLICA of every channel
  initial begin
    string test;
    int    seed;
    int    polarity;
    // verilator lint_off UNUSEDSIGNAL
    int    secondary;
    // verilator lint_on UNUSEDSIGNAL
    real   value;
    clk = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    running = 1'b0;
    dump_valid = '0;
    dump_channel = '0;
    dump_sums = '0;
    dump_first_index = '0;
    dump_length = '0;
    dump_code_phase = '0;
    dump_epoch = '0;
    dump_second = '0;
    dump_jumps = '0;
    dump_slews = '0;
    dump_code_rate = '0;
    dump_carr_rate = '0;
    dump_flags = '0;
    ch_bj_cfg = '0;
    ch_bj_enable = '1;
    ch_pilot_replica = {CHANNELS{2'd3}};
    sync_done = '0;
    ch_sec_sel = '0;
    ev_valid = '0;
    ev_channel = '0;
    ev_code = '0;
    ev_index = '0;

    if (!$value$plusargs("test=%s", test)) test = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tb_defaults();
    foreach (option_names[i])
      if ($value$plusargs({option_names[i], "=%f"}, value)) tb_option(option_names[i], value);
    if (tb_init(test, seed) != 0) begin
      $error("TEST FAILED: unknown test '%s'", test);
      $finish;
    end
    tb_sync(polarity, secondary);
    sync_polarity = polarity;
    sec_code = secondary[24:0];
    for (int c = 0; c < CHANNELS; c++) ch_bj_cfg[16*c+:16] = 16'(tb_bj_cfg());
    running = 1'b1;
  end

  always @(posedge clk) begin
    if (running) begin
      // verilator lint_off UNUSEDSIGNAL
      int channel;
      bit [383:0] sums;
      longint first_index;
      longint code_phase;
      int length, epoch, second, jumps, slews, code_rate, carr_rate, flags;
      // verilator lint_on UNUSEDSIGNAL

      tb_observe(cycle, trk_status, bj_status, int'(bj_verified));
      cycle <= cycle + 1;

      if (rst_n) begin
        for (int e = 0; e < ENGINES; e++)
          if (upd_valid[e])
            tb_update(e, int'(upd_channel[5*e+:5]), upd_code_rate[32*e+:32], upd_carr_rate[32*e+:32],
                      int'(upd_jump[2*e+:2]), upd_not_before[64*e+:64]);
        if (feed_valid)
          tb_feed(int'(feed_channel), int'(feed_flags), feed_sums, feed_first_index, int'(feed_length),
                  int'(feed_epoch), int'(feed_second), int'(feed_jumps), int'(feed_slews));
        tb_bj_outputs(int'(bj_valid), int'(bj_channel), int'(bj_dir), int'(bj_irq_jump), int'(bj_irq_fail));
        if (m_rec_valid) tb_record_beat(m_rec_data, int'(m_rec_last));
        if (m_evt_valid) tb_event_beat(m_evt_data, int'(m_evt_last));
        if (m_bj_evt_valid) tb_bj_event_beat(m_bj_evt_data, int'(m_bj_evt_last));
        if (|trk_dump_overrun || |trk_evt_overrun)
          tb_overrun(int'(trk_dump_overrun), int'(trk_evt_overrun));
      end

      if (tb_cycle() != 0 || cycle >= MAX_CYCLES) begin
        running <= 1'b0;
        if (cycle >= MAX_CYCLES) $error("TEST FAILED: cycle watchdog at %0d", cycle);
        else if (tb_finish() != 0) $display("TEST PASSED");
        else $error("TEST FAILED: %s", tb_reason());
        $finish;
      end

      rst_n <= tb_reset_request() == 0;

      for (int e = 0; e < ENGINES; e++) begin
        if (tb_dump(e, channel, sums, first_index, length, code_phase, epoch, second, jumps, slews,
                    code_rate, carr_rate, flags) != 0) begin
          dump_valid[e] <= 1'b1;
          dump_channel[5*e+:5] <= channel[4:0];
          dump_sums[384*e+:384] <= sums;
          dump_first_index[64*e+:64] <= first_index;
          dump_length[18*e+:18] <= length[17:0];
          dump_code_phase[44*e+:44] <= code_phase[43:0];
          dump_epoch[5*e+:5] <= epoch[4:0];
          dump_second[16*e+:16] <= second[15:0];
          dump_jumps[8*e+:8] <= jumps[7:0];
          dump_slews[8*e+:8] <= slews[7:0];
          dump_code_rate[32*e+:32] <= code_rate;
          dump_carr_rate[32*e+:32] <= carr_rate;
          dump_flags[8*e+:8] <= flags[7:0];
        end else begin
          dump_valid[e] <= 1'b0;
        end
      end

      if (tb_cfg_changed() != 0)
        for (int c = 0; c < CHANNELS; c++)
          for (int w = 0; w < 10; w++) ch_loop_cfg[320*c+32*w+:32] <= tb_cfg_word(c, w);
    end
  end

endmodule
