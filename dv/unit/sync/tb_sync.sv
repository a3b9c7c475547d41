`timescale 1ns / 1ps

module tb_sync;

  localparam int ENGINES = 4;
  localparam longint MAX_CYCLES = 64'd10000000;

  import "DPI-C" function int tb_init(
    input string test,
    input int seed
  );
  import "DPI-C" function void tb_observe(
    input int rst_n,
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
    input int rec_valid,
    input longint rec_data,
    input int rec_last,
    input int hold
  );
  import "DPI-C" function int tb_cycle(input longint cycle);
  import "DPI-C" function int tb_reset_request();
  import "DPI-C" function int tb_run(output int channel);
  import "DPI-C" function int tb_feed(
    output int channel,
    output int flags,
    output bit [383:0] sums,
    output longint first_index,
    output int length,
    output int epoch,
    output int slews
  );
  import "DPI-C" function void tb_inputs(
    output bit [511:0] trk_status,
    output bit [99:0] sec_code,
    output bit [63:0] sec_sel,
    output int cfg
  );
  import "DPI-C" function void tb_ready(
    output int rec_ready,
    output int slew_ready
  );
  import "DPI-C" function int tb_finish();
  import "DPI-C" function string tb_reason();

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic                 feed_valid;
  logic [          4:0] feed_channel;
  logic [          7:0] feed_flags;
  logic [        383:0] feed_sums;
  logic [         63:0] feed_first_index;
  logic [         17:0] feed_length;
  logic [          4:0] feed_epoch;
  logic [         15:0] feed_second;
  logic [          7:0] feed_jumps;
  logic [          7:0] feed_slews;
  logic [        511:0] trk_status;
  logic [         63:0] ch_sec_sel;
  logic [         99:0] sec_code;
  logic [         31:0] sync_cfg;
  logic [  ENGINES-1:0] run_valid;
  logic [5*ENGINES-1:0] run_channel;
  logic                 feed_hold;
  logic [         31:0] sync_done;
  logic [         31:0] sync_polarity;
  logic                 sync_step_valid;
  logic [          4:0] sync_step_channel;
  logic                 sync_step_dir;
  logic                 sync_slew_valid;
  logic                 sync_slew_ready;
  logic [          4:0] sync_slew_channel;
  logic [         31:0] sync_slew_chips;
  logic [        511:0] sync_status;
  logic                 sync_irq;
  logic                 m_rec_valid;
  logic                 m_rec_ready;
  logic [         63:0] m_rec_data;
  logic                 m_rec_last;

  dm_sync #(
      .ENGINES(ENGINES)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .trk_status       (trk_status),
      .ch_sec_sel       (ch_sec_sel),
      .sec_code         (sec_code),
      .sync_cfg         (sync_cfg),
      .run_valid        (run_valid),
      .run_channel      (run_channel),
      .feed_hold        (feed_hold),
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
      .m_rec_last       (m_rec_last)
  );

  always #1 clk = ~clk;

  longint cycle = 0;
  bit     running = 1'b0;

  initial begin
    string test;
    int    seed;
    feed_valid = 1'b0;
    feed_channel = '0;
    feed_flags = '0;
    feed_sums = '0;
    feed_first_index = '0;
    feed_length = '0;
    feed_epoch = '0;
    feed_second = '0;
    feed_jumps = '0;
    feed_slews = '0;
    trk_status = '0;
    ch_sec_sel = '0;
    sec_code = '0;
    sync_cfg = '0;
    run_valid = '0;
    run_channel = '0;
    sync_slew_ready = 1'b0;
    m_rec_ready = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (tb_init(test, seed) != 0) begin
      $error("TEST FAILED: unknown test '%s'", test);
      $finish;
    end
    running = 1'b1;
  end

  always @(posedge clk) begin
    if (running) begin
      int result;
      int channel, flags, length, epoch, slews, cfg, rec_ready, slew_ready, run;
      bit [383:0] sums;
      bit [511:0] status_in;
      bit [99:0] code_in;
      bit [63:0] sel_in;
      longint first_index;

      cycle <= cycle + 1;
      tb_observe(int'(rst_n), sync_done, sync_polarity, int'(sync_step_valid),
                 int'(sync_step_channel), int'(sync_step_dir), int'(sync_slew_valid),
                 int'(sync_slew_channel), sync_slew_chips, sync_status, int'(sync_irq),
                 int'(m_rec_valid && m_rec_ready), m_rec_data, int'(m_rec_last), int'(feed_hold));

      result = tb_cycle(cycle);
      if (result != 0 || cycle >= MAX_CYCLES) begin
        running <= 1'b0;
        if (cycle >= MAX_CYCLES) $error("TEST FAILED: cycle watchdog at %0d", cycle);
        else if (tb_finish() != 0) $display("TEST PASSED");
        else $error("TEST FAILED: %s", tb_reason());
        $finish;
      end

      rst_n <= tb_reset_request() == 0;

      if (tb_feed(channel, flags, sums, first_index, length, epoch, slews) != 0) begin
        feed_valid <= 1'b1;
        feed_channel <= channel[4:0];
        feed_flags <= flags[7:0];
        feed_sums <= sums;
        feed_first_index <= first_index;
        feed_length <= length[17:0];
        feed_epoch <= epoch[4:0];
        feed_second <= 16'($urandom());
        feed_jumps <= 8'($urandom());
        feed_slews <= slews[7:0];
      end else begin
        feed_valid <= 1'b0;
      end

      // engine run pulse, one channel at a time
      if (tb_run(run) != 0) begin
        for (int e = 0; e < ENGINES; e++) begin
          run_valid[e] <= run / 8 == e;
          run_channel[5*e+:5] <= run[4:0];
        end
      end else begin
        run_valid <= '0;
      end

      tb_inputs(status_in, code_in, sel_in, cfg);
      trk_status <= status_in;
      sec_code   <= code_in;
      ch_sec_sel <= sel_in;
      sync_cfg   <= cfg;

      tb_ready(rec_ready, slew_ready);
      m_rec_ready <= rec_ready[0];
      sync_slew_ready <= slew_ready[0];
    end
  end

endmodule
