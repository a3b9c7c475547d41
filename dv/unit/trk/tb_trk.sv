`timescale 1ns / 1ps

module tb_trk;

  localparam int ENGINES = 4;
  localparam int CHANNELS = 8 * ENGINES;
  localparam longint MAX_CYCLES = 64'd400000000;

  import "DPI-C" function int tb_init(input string test, input int seed);
  import "DPI-C" function int tb_cycle(input longint cycle);
  import "DPI-C" function int tb_reset_request();
  import "DPI-C" function int tb_dump(input int engine, output int channel, output bit [383:0] sums,
                                      output longint first_index, output int length,
                                      output longint code_phase, output int epoch, output int second,
                                      output int jumps, output int slews, output int code_rate,
                                      output int carr_rate, output int flags, output int run);
  import "DPI-C" function int tb_cfg_changed();
  import "DPI-C" function int tb_cfg_word(input int channel, input int word);
  import "DPI-C" function void tb_sync(output int done, output int polarity, output int sec_code,
                                       output int verified);
  import "DPI-C" function void tb_requests(output int bj_valid, output int bj_channel, output int bj_dir,
                                           output int step_valid, output int step_channel,
                                           output int step_dir);
  import "DPI-C" function void tb_restart(output int valid, output int channel, output int run);
  import "DPI-C" function int tb_engine_event(input int engine, output int channel, output int code,
                                              output longint index);
  import "DPI-C" function void tb_ready(output int rec_ready, output int evt_ready);
  import "DPI-C" function void tb_update(input int engine, input int channel, input int code_rate,
                                         input int carr_rate, input int jump, input longint not_before);
  import "DPI-C" function void tb_record_beat(input longint data, input int last);
  import "DPI-C" function void tb_event_beat(input longint data, input int last);
  import "DPI-C" function void tb_overrun(input int dump_mask, input int event_mask);
  import "DPI-C" function void tb_status(input bit [511:0] status);
  import "DPI-C" function void tb_feed(input int channel, input int flags, input bit [383:0] sums,
                                       input longint first_index, input int length, input int epoch,
                                       input int second, input int jumps, input int slews);
  import "DPI-C" function int tb_finish();
  import "DPI-C" function string tb_reason();

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;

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
  logic [     4*ENGINES-1:0] dump_run;
  logic [       ENGINES-1:0] upd_valid;
  logic [     5*ENGINES-1:0] upd_channel;
  logic [    32*ENGINES-1:0] upd_code_rate;
  logic [    32*ENGINES-1:0] upd_carr_rate;
  logic [     2*ENGINES-1:0] upd_jump;
  logic [    64*ENGINES-1:0] upd_not_before;
  logic [    320*CHANNELS-1:0] ch_loop_cfg;
  logic [         32*16-1:0] ch_bj_cfg;
  logic                      bj_valid;
  logic [               4:0] bj_channel;
  logic [               1:0] bj_dir;
  logic [              31:0] bj_verified;
  logic [              31:0] sync_done;
  logic [              31:0] sync_polarity;
  logic                      sync_step_valid;
  logic [               4:0] sync_step_channel;
  logic                      sync_step_dir;
  logic [       ENGINES-1:0] restart_valid;
  logic [     5*ENGINES-1:0] restart_channel;
  logic [     4*ENGINES-1:0] restart_run;
  logic [              31:0] trk_stale;
  logic [              24:0] sec_code;
  logic [          4*25-1:0] sec_codes;
  logic [          32*2-1:0] ch_sec_sel;
  logic [       ENGINES-1:0] ev_valid;
  logic [     5*ENGINES-1:0] ev_channel;
  logic [     8*ENGINES-1:0] ev_code;
  logic [    64*ENGINES-1:0] ev_index;
  logic                      m_rec_valid;
  logic                      m_rec_ready;
  logic [              63:0] m_rec_data;
  logic                      m_rec_last;
  logic                      m_evt_valid;
  logic                      m_evt_ready;
  logic [              63:0] m_evt_data;
  logic                      m_evt_last;
  logic [         32*16-1:0] trk_status;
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

  dm_trk #(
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
      .dump_run         (dump_run),
      .upd_valid        (upd_valid),
      .upd_channel      (upd_channel),
      .upd_code_rate    (upd_code_rate),
      .upd_carr_rate    (upd_carr_rate),
      .upd_jump         (upd_jump),
      .upd_not_before   (upd_not_before),
      .ch_loop_cfg      (ch_loop_cfg),
      .ch_bj_cfg        (ch_bj_cfg),
      .bj_valid         (bj_valid),
      .bj_channel       (bj_channel),
      .bj_dir           (bj_dir),
      .bj_verified      (bj_verified),
      .sync_done        (sync_done),
      .sync_polarity    (sync_polarity),
      .sync_step_valid  (sync_step_valid),
      .sync_step_channel(sync_step_channel),
      .sync_step_dir    (sync_step_dir),
      .restart_valid    (restart_valid),
      .restart_channel  (restart_channel),
      .restart_run      (restart_run),
      .sec_codes        (sec_codes),
      .ch_sec_sel       (ch_sec_sel),
      .ev_valid         (ev_valid),
      .ev_channel       (ev_channel),
      .ev_code          (ev_code),
      .ev_index         (ev_index),
      .m_rec_valid      (m_rec_valid),
      .m_rec_ready      (m_rec_ready),
      .m_rec_data       (m_rec_data),
      .m_rec_last       (m_rec_last),
      .m_evt_valid      (m_evt_valid),
      .m_evt_ready      (m_evt_ready),
      .m_evt_data       (m_evt_data),
      .m_evt_last       (m_evt_last),
      .trk_status       (trk_status),
      .trk_dump_overrun (trk_dump_overrun),
      .trk_evt_overrun  (trk_evt_overrun),
      .trk_stale        (trk_stale),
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
      .feed_hold        (1'b0)
  );

  always #1 clk = ~clk;

  // every code slot carries the one secondary code, so any selection gives the same wipe
  assign sec_codes = {4{sec_code}};

  longint cycle = 0;
  bit     running = 1'b0;

  initial begin
    string test;
    int    seed;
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
    dump_run = '0;
    ch_loop_cfg = '0;
    ch_bj_cfg = '0;
    bj_valid = 1'b0;
    bj_channel = '0;
    bj_dir = '0;
    bj_verified = '1;
    sync_done = '0;
    sync_polarity = '0;
    sync_step_valid = 1'b0;
    sync_step_channel = '0;
    sync_step_dir = 1'b0;
    restart_valid = '0;
    restart_channel = '0;
    restart_run = '0;
    sec_code = '0;
    ch_sec_sel = {$urandom(), $urandom()};
    ev_valid = '0;
    ev_channel = '0;
    ev_code = '0;
    ev_index = '0;
    m_rec_ready = 1'b0;
    m_evt_ready = 1'b0;
    for (int i = 0; i < 16; i++) ch_bj_cfg[32*i+:32] = $urandom();

    if (!$value$plusargs("test=%s", test)) test = "";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    if (tb_init(test, seed) != 0) begin
      $error("TEST FAILED: unknown test '%s'", test);
      $finish;
    end
    running = 1'b1;
  end

  // drive and observe
  always @(posedge clk) begin
    if (running) begin
      int result;
      int channel;
      bit [383:0] sums;
      longint first_index;
      longint code_phase;
      longint index;
      int length, epoch, second, jumps, slews, code_rate, carr_rate, flags, code, run;
      int done, polarity, secondary, verified;
      int rec_ready, evt_ready;
      int bj_v, bj_c, bj_d, step_v, step_c, step_d;
      int restart_v, restart_c, restart_r;

      cycle <= cycle + 1;

      if (rst_n) begin
        for (int e = 0; e < ENGINES; e++)
          if (upd_valid[e])
            tb_update(e, int'(upd_channel[5*e+:5]), upd_code_rate[32*e+:32], upd_carr_rate[32*e+:32],
                      int'(upd_jump[2*e+:2]), upd_not_before[64*e+:64]);
        if (m_rec_valid && m_rec_ready) tb_record_beat(m_rec_data, int'(m_rec_last));
        if (m_evt_valid && m_evt_ready) tb_event_beat(m_evt_data, int'(m_evt_last));
        if (|trk_dump_overrun || |trk_evt_overrun)
          tb_overrun(int'(trk_dump_overrun), int'(trk_evt_overrun));
        tb_status(trk_status);
        if (feed_valid)
          tb_feed(int'(feed_channel), int'(feed_flags), feed_sums, feed_first_index, int'(feed_length),
                  int'(feed_epoch), int'(feed_second), int'(feed_jumps), int'(feed_slews));
      end

      result = tb_cycle(cycle);
      if (result != 0 || cycle >= MAX_CYCLES) begin
        running <= 1'b0;
        if (cycle >= MAX_CYCLES) $error("TEST FAILED: cycle watchdog at %0d", cycle);
        else if (tb_finish() != 0) $display("TEST PASSED");
        else $error("TEST FAILED: %s", tb_reason());
        $finish;
      end

      rst_n <= tb_reset_request() == 0;

      for (int e = 0; e < ENGINES; e++) begin
        if (tb_dump(e, channel, sums, first_index, length, code_phase, epoch, second, jumps, slews,
                    code_rate, carr_rate, flags, run) != 0) begin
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
          dump_run[4*e+:4] <= run[3:0];
        end else begin
          dump_valid[e] <= 1'b0;
        end

        if (tb_engine_event(e, channel, code, index) != 0) begin
          ev_valid[e] <= 1'b1;
          ev_channel[5*e+:5] <= channel[4:0];
          ev_code[8*e+:8] <= code[7:0];
          ev_index[64*e+:64] <= index;
        end else begin
          ev_valid[e] <= 1'b0;
        end
      end

      if (tb_cfg_changed() != 0)
        for (int c = 0; c < CHANNELS; c++)
          for (int w = 0; w < 10; w++) ch_loop_cfg[320*c+32*w+:32] <= tb_cfg_word(c, w);

      tb_sync(done, polarity, secondary, verified);
      sync_done <= done;
      sync_polarity <= polarity;
      bj_verified <= verified;
      sec_code <= secondary[24:0];

      tb_requests(bj_v, bj_c, bj_d, step_v, step_c, step_d);
      bj_valid <= bj_v[0];
      bj_channel <= bj_c[4:0];
      bj_dir <= bj_d[1:0];
      sync_step_valid <= step_v[0];
      sync_step_channel <= step_c[4:0];
      sync_step_dir <= step_d[0];
      tb_restart(restart_v, restart_c, restart_r);
      for (int e = 0; e < ENGINES; e++) begin
        restart_valid[e] <= restart_v[0] && restart_c / 8 == e;
        restart_channel[5*e+:5] <= restart_c[4:0];
        restart_run[4*e+:4] <= restart_r[3:0];
      end

      tb_ready(rec_ready, evt_ready);
      m_rec_ready <= rec_ready[0];
      m_evt_ready <= evt_ready[0];
    end
  end

endmodule
