module dm_time_latch_formal (
    input        clk,
    input        rst_n,
    input        meas_start,
    input [63:0] meas_origin,
    input [63:0] meas_index,
    input        meas_stop,
    input        global_pending,
    input [31:0] global_period,
    input        latch_valid,
    input [ 4:0] latch_channel,
    input        m_rec_ready,
    input        m_evt_ready
);

  localparam int LATCH_CYCLES = 8;

  wire        global_applied;
  wire        latch_now;
  wire        m_rec_valid;
  wire [63:0] m_rec_data;
  wire        m_rec_last;
  wire        m_evt_valid;
  wire [63:0] m_evt_data;
  wire        m_evt_last;
  wire        meas_epoch;
  wire        meas_dropped;
  wire        meas_late;
  wire [31:0] meas_epoch_number;
  wire [15:0] meas_dropped_count;
  wire        meas_running;
  wire        meas_busy;
  wire        pps;
  wire        pps_armed;
  wire        pps_fired;
  wire        pps_skipped;
  wire [31:0] pps_qerr;
  wire        tm_valid;
  wire [95:0] tm_time;
  wire [ 7:0] tm_missed;

  // sample bus: one sample every eight cycles, from any index
  logic [63:0] sample_index;
  logic [ 2:0] slot;
  always_ff @(posedge clk) begin
    slot <= slot + 1'b1;
    if (slot == 3'd7) sample_index <= sample_index + 1'b1;
  end

  dm_time #(
      .ENGINES(1)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .sample_valid      (slot == 3'd0),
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
      .latch_sample_index(sample_index),
      .latch_data        (256'd0),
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
      .pps_mode          (2'd0),
      .pps_time          (96'd0),
      .pps_arm           (1'b0),
      .pps_period        (32'd0),
      .pps_period_frac   (32'd0),
      .pps_width         (32'd0),
      .time_mark_sync    (1'b0),
      .pps               (pps),
      .pps_armed         (pps_armed),
      .pps_fired         (pps_fired),
      .pps_skipped       (pps_skipped),
      .pps_qerr          (pps_qerr),
      .tm_valid          (tm_valid),
      .tm_time           (tm_time),
      .tm_missed         (tm_missed)
  );

  // reset in the first cycle
  logic past_valid = 1'b0;
  logic past_rst_n = 1'b0;
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst_n <= rst_n;
  end

  assume_reset_first :
  assume property (@(posedge clk) past_valid || !rst_n);

  wire checking = past_valid && past_rst_n && rst_n;

  // latch window of the last accepted epoch
  logic [3:0] window;
  logic       epoch_before;
  logic [31:0] number_before;
  logic       started;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window  <= '0;
      started <= 1'b0;
    end else begin
      if (meas_epoch && !meas_dropped) window <= 4'(LATCH_CYCLES - 1);
      else if (window != '0) window <= window - 1'b1;
      if (meas_epoch) started <= 1'b1;
    end
    epoch_before  <= meas_epoch;
    number_before <= meas_epoch_number;
  end

  // every epoch is latched for eight cycles or dropped, never both, and
  // nothing is latched or dropped outside an epoch
  assert_latch_window :
  assert property (@(posedge clk) !checking ||
                   latch_now == ((meas_epoch && !meas_dropped) || window != '0));

  assert_drop_epoch :
  assert property (@(posedge clk) !checking || !meas_dropped || meas_epoch);

  // one epoch per epoch sample, decided in slot 7 and shown in slot 0
  assert_epoch_slot :
  assert property (@(posedge clk) !checking || !meas_epoch || slot == 3'd0);

  assert_epoch_running :
  assert property (@(posedge clk) !checking || !meas_epoch || meas_running || meas_stop ||
                   meas_start);

  // epoch numbers step by one
  assert_epoch_number :
  assert property (@(posedge clk) !checking || !meas_epoch || !epoch_before ||
                   meas_epoch_number == number_before + 1'b1);

endmodule
