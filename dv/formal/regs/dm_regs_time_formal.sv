module dm_regs_time_formal (
    input        clk,
    input        rst_n,
    input        reg_wr_valid,
    input [14:0] reg_wr_addr,
    input [31:0] reg_wr_data,
    input        take
);

  localparam logic [7:0] TAG_TIME = 8'h81;
  localparam logic [6:0] OFF_MEAS_CTRL = 7'h00;
  localparam logic [6:0] OFF_MEAS_PERIOD = 7'h03;
  localparam logic [6:0] OFF_PPS_MODE = 7'h08;
  localparam logic [31:0] PERIOD_RESET = 32'd56250000;

  wire        reg_wr_hit;
  wire        reg_wr_error;
  wire [31:0] reg_rd_data;
  wire        reg_rd_hit;
  wire        meas_start;
  wire        meas_stop;
  wire [63:0] meas_origin;
  wire [63:0] meas_index;
  wire        global_pending;
  wire [31:0] global_period;
  wire        global_apply;
  logic       global_applied;
  wire [ 1:0] pps_mode;
  wire [95:0] pps_time;
  wire        pps_arm;
  wire [31:0] pps_period;
  wire [31:0] pps_period_frac;
  wire [31:0] pps_width;

  dm_regs_time dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_wr_valid      (reg_wr_valid),
      .reg_wr_addr       (reg_wr_addr),
      .reg_wr_data       (reg_wr_data),
      .reg_wr_index      (64'd0),
      .reg_wr_hit        (reg_wr_hit),
      .reg_wr_error      (reg_wr_error),
      .reg_rd_valid      (1'b0),
      .reg_rd_addr       (15'd0),
      .reg_rd_data       (reg_rd_data),
      .reg_rd_hit        (reg_rd_hit),
      .meas_start        (meas_start),
      .meas_stop         (meas_stop),
      .meas_origin       (meas_origin),
      .meas_index        (meas_index),
      .global_pending    (global_pending),
      .global_period     (global_period),
      .global_apply      (global_apply),
      .global_applied    (global_applied),
      .meas_running      (1'b0),
      .meas_busy         (1'b0),
      .meas_epoch        (1'b0),
      .meas_epoch_number (32'd0),
      .meas_dropped_count(16'd0),
      .meas_late         (1'b0),
      .meas_dropped      (1'b0),
      .pps_mode          (pps_mode),
      .pps_time          (pps_time),
      .pps_arm           (pps_arm),
      .pps_period        (pps_period),
      .pps_period_frac   (pps_period_frac),
      .pps_width         (pps_width),
      .pps_armed         (1'b0),
      .pps_fired         (1'b0),
      .pps_skipped       (1'b0),
      .pps_qerr          (32'd0),
      .tm_valid          (1'b0),
      .tm_time           (96'd0),
      .tm_missed         (8'd0)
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

  // dm_time takes the pending set when it is pending and not just taken, and
  // pulses global_applied in the next cycle
  wire taken = take && global_pending && !global_applied;
  always_ff @(posedge clk) begin
    if (!rst_n) global_applied <= 1'b0;
    else global_applied <= taken;
  end

  // reference shadow, pending and active sets
  wire        time_write = reg_wr_valid && reg_wr_addr[14:7] == TAG_TIME;
  wire [6:0]  offset = reg_wr_addr[6:0];
  wire        command_ok = (reg_wr_data[2:0] & (reg_wr_data[2:0] - 3'd1)) == 3'd0;
  wire        apply = time_write && offset == OFF_MEAS_CTRL && command_ok && reg_wr_data[2];

  logic [31:0] period_shadow;
  logic [ 1:0] mode_shadow;
  logic [31:0] period_pending;
  logic [ 1:0] mode_pending;
  logic [ 1:0] mode_taken;
  logic [ 1:0] mode_active;
  logic        pending;
  logic        apply_before;
  logic        applies_left;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_shadow  <= PERIOD_RESET;
      mode_shadow    <= 2'd0;
      period_pending <= PERIOD_RESET;
      mode_pending   <= 2'd0;
      mode_active    <= 2'd0;
      pending        <= 1'b0;
      apply_before   <= 1'b0;
    end else begin
      if (time_write && offset == OFF_MEAS_PERIOD) period_shadow <= reg_wr_data;
      if (time_write && offset == OFF_PPS_MODE) mode_shadow <= reg_wr_data[1:0];
      if (apply) begin
        period_pending <= period_shadow;
        mode_pending   <= mode_shadow;
      end
      if (taken) mode_taken <= mode_pending;
      if (global_applied) mode_active <= mode_taken;
      apply_before <= apply;
      // an apply in the take cycle or in the pulse cycle stays pending
      if (apply) pending <= 1'b1;
      else if (global_applied) pending <= apply_before;
    end
  end

  // each apply is taken exactly once, and the set taken is the one applied
  assert_pending :
  assert property (@(posedge clk) !checking || global_pending == pending);

  assert_period :
  assert property (@(posedge clk) !checking || global_period == period_pending);

  assert_mode :
  assert property (@(posedge clk) !checking || pps_mode == mode_active);

  assert_apply_pulse :
  assert property (@(posedge clk) !checking || global_apply == apply);

endmodule
