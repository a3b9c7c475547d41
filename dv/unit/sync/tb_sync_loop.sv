`timescale 1ns / 1ps

module tb_sync_loop;

  localparam int ENGINES = 1;
  localparam longint MAX_CYCLES = 64'd12000000;

  import "DPI-C" function int tb_init(
    input string test,
    input int seed
  );
  import "DPI-C" function void tb_config(
    output bit [10239:0] loop_cfg,
    output bit [99:0] sec_code,
    output bit [63:0] sec_sel,
    output int cfg
  );
  import "DPI-C" function void tb_observe(
    input int rst_n,
    input int feed_valid,
    input int feed_channel,
    input int feed_flags,
    input bit [383:0] feed_sums,
    input longint feed_first_index,
    input int feed_epoch,
    input int feed_slews,
    input bit [511:0] trk_status,
    input bit [31:0] done,
    input bit [31:0] polarity,
    input int step_valid,
    input int step_channel,
    input int step_dir,
    input int slew_valid,
    input int slew_channel,
    input int slew_chips,
    input bit [511:0] status,
    input int irq,
    input int upd_valid,
    input int upd_channel,
    input int upd_code_rate,
    input int upd_carr_rate,
    input longint upd_not_before,
    input int rec_valid,
    input longint rec_data,
    input int rec_last,
    input int evt_valid,
    input longint evt_data,
    input int evt_last,
    input int trk_valid,
    input longint trk_data
  );
  import "DPI-C" function int tb_cycle(input longint cycle);
  import "DPI-C" function int tb_reset_request();
  import "DPI-C" function int tb_dump(
    output int channel,
    output bit [383:0] sums,
    output longint first_index,
    output int length,
    output int epoch,
    output int second,
    output int slews,
    output int code_rate,
    output int carr_rate,
    output int flags
  );
  import "DPI-C" function void tb_ready(
    output int rec_ready,
    output int slew_ready
  );
  import "DPI-C" function int tb_finish();
  import "DPI-C" function string tb_reason();

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic [    ENGINES-1:0] dump_valid;
  logic [  5*ENGINES-1:0] dump_channel;
  logic [384*ENGINES-1:0] dump_sums;
  logic [ 64*ENGINES-1:0] dump_first_index;
  logic [ 18*ENGINES-1:0] dump_length;
  logic [ 44*ENGINES-1:0] dump_code_phase;
  logic [  5*ENGINES-1:0] dump_epoch;
  logic [ 16*ENGINES-1:0] dump_second;
  logic [  8*ENGINES-1:0] dump_jumps;
  logic [  8*ENGINES-1:0] dump_slews;
  logic [ 32*ENGINES-1:0] dump_code_rate;
  logic [ 32*ENGINES-1:0] dump_carr_rate;
  logic [  8*ENGINES-1:0] dump_flags;
  logic [    ENGINES-1:0] upd_valid;
  logic [  5*ENGINES-1:0] upd_channel;
  logic [ 32*ENGINES-1:0] upd_code_rate;
  logic [ 32*ENGINES-1:0] upd_carr_rate;
  logic [  2*ENGINES-1:0] upd_jump;
  logic [ 64*ENGINES-1:0] upd_not_before;
  logic [     32*320-1:0] ch_loop_cfg;
  logic [       4*25-1:0] sec_code;
  logic [       32*2-1:0] ch_sec_sel;
  logic [           31:0] sync_cfg;
  logic                   feed_valid;
  logic [            4:0] feed_channel;
  logic [            7:0] feed_flags;
  logic [          383:0] feed_sums;
  logic [           63:0] feed_first_index;
  logic [            4:0] feed_epoch;
  logic [            7:0] feed_slews;
  logic [      32*16-1:0] trk_status;
  logic [           31:0] sync_done;
  logic [           31:0] sync_polarity;
  logic                   sync_step_valid;
  logic [            4:0] sync_step_channel;
  logic                   sync_step_dir;
  logic                   sync_slew_valid;
  logic                   sync_slew_ready;
  logic [            4:0] sync_slew_channel;
  logic [           31:0] sync_slew_chips;
  logic [          511:0] sync_status;
  logic                   sync_irq;
  logic                   m_rec_valid;
  logic                   m_rec_ready;
  logic [           63:0] m_rec_data;
  logic                   m_rec_last;
  logic                   trk_rec_valid;
  logic [           63:0] trk_rec_data;
  logic                   trk_rec_last;
  logic                   m_evt_valid;
  logic [           63:0] m_evt_data;
  logic                   m_evt_last;

  sync_loop_dut #(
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
      .sec_code         (sec_code),
      .ch_sec_sel       (ch_sec_sel),
      .sync_cfg         (sync_cfg),
      .feed_valid       (feed_valid),
      .feed_channel     (feed_channel),
      .feed_flags       (feed_flags),
      .feed_sums        (feed_sums),
      .feed_first_index (feed_first_index),
      .feed_epoch       (feed_epoch),
      .feed_slews       (feed_slews),
      .trk_status       (trk_status),
      .sync_done        (sync_done),
      .sync_polarity    (sync_polarity),
      .sync_step_valid  (sync_step_valid),
      .sync_step_channel(sync_step_channel),
      .sync_step_dir    (sync_step_dir),
      .sync_slew_valid  (sync_slew_valid),
      .sync_slew_ready  (sync_slew_ready),
      .sync_slew_channel(sync_slew_channel),
      .sync_slew_chips  (sync_slew_chips),
      .sync_status      (sync_status),
      .sync_irq         (sync_irq),
      .m_rec_valid      (m_rec_valid),
      .m_rec_ready      (m_rec_ready),
      .m_rec_data       (m_rec_data),
      .m_rec_last       (m_rec_last),
      .trk_rec_valid    (trk_rec_valid),
      .trk_rec_data     (trk_rec_data),
      .trk_rec_last     (trk_rec_last),
      .m_evt_valid      (m_evt_valid),
      .m_evt_data       (m_evt_data),
      .m_evt_last       (m_evt_last)
  );

  always #1 clk = ~clk;

  longint cycle = 0;
  bit     running = 1'b0;

  initial begin
    string test;
    int    seed;
    bit [10239:0] loop_cfg;
    bit [99:0] code;
    bit [63:0] sel;
    int cfg;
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
    sync_slew_ready = 1'b0;
    m_rec_ready = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (tb_init(test, seed) != 0) begin
      $error("TEST FAILED: unknown test '%s'", test);
      $finish;
    end
    tb_config(loop_cfg, code, sel, cfg);
    ch_loop_cfg = loop_cfg;
    sec_code = code;
    ch_sec_sel = sel;
    sync_cfg = cfg;
    running = 1'b1;
  end

  always @(posedge clk) begin
    if (running) begin
      int result;
      int channel, length, epoch, second, slews, code_rate, carr_rate, flags, rec_ready, slew_ready;
      bit [383:0] sums;
      longint first_index;

      cycle <= cycle + 1;
      tb_observe(int'(rst_n), int'(feed_valid), int'(feed_channel), int'(feed_flags), feed_sums,
                 feed_first_index, int'(feed_epoch), int'(feed_slews), trk_status, sync_done,
                 sync_polarity, int'(sync_step_valid), int'(sync_step_channel), int'(sync_step_dir),
                 int'(sync_slew_valid), int'(sync_slew_channel), sync_slew_chips, sync_status,
                 int'(sync_irq), int'(upd_valid[0]), int'(upd_channel[4:0]), upd_code_rate[31:0],
                 upd_carr_rate[31:0], upd_not_before[63:0], int'(m_rec_valid && m_rec_ready),
                 m_rec_data, int'(m_rec_last), int'(m_evt_valid), m_evt_data, int'(m_evt_last),
                 int'(trk_rec_valid) | int'(trk_rec_last) << 1, trk_rec_data);

      result = tb_cycle(cycle);
      if (result != 0 || cycle >= MAX_CYCLES) begin
        running <= 1'b0;
        if (cycle >= MAX_CYCLES) $error("TEST FAILED: cycle watchdog at %0d", cycle);
        else if (tb_finish() != 0) $display("TEST PASSED");
        else $error("TEST FAILED: %s", tb_reason());
        $finish;
      end

      rst_n <= tb_reset_request() == 0;

      if (tb_dump(
              channel, sums, first_index, length, epoch, second, slews, code_rate, carr_rate, flags
          ) != 0) begin
        dump_valid[0] <= 1'b1;
        dump_channel <= channel[4:0];
        dump_sums <= sums;
        dump_first_index <= first_index;
        dump_length <= length[17:0];
        dump_epoch <= epoch[4:0];
        dump_second <= second[15:0];
        dump_slews <= slews[7:0];
        dump_code_rate <= code_rate;
        dump_carr_rate <= carr_rate;
        dump_flags <= flags[7:0];
      end else begin
        dump_valid[0] <= 1'b0;
      end

      tb_ready(rec_ready, slew_ready);
      m_rec_ready <= rec_ready[0];
      sync_slew_ready <= slew_ready[0];
    end
  end

endmodule
