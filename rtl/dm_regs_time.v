module dm_regs_time (
    input clk,
    input rst_n,

    input             reg_wr_valid,
    input      [14:0] reg_wr_addr,
    input      [31:0] reg_wr_data,
    input      [63:0] reg_wr_index,
    output            reg_wr_hit,
    output            reg_wr_error,
    input             reg_rd_valid,
    input      [14:0] reg_rd_addr,
    output reg [31:0] reg_rd_data,
    output reg        reg_rd_hit,

    output        meas_start,
    output        meas_stop,
    output [63:0] meas_origin,
    output [63:0] meas_index,
    output        global_pending,
    output [31:0] global_period,
    output        global_apply,
    input         global_applied,
    input         meas_running,
    input         meas_busy,
    input         meas_epoch,
    input  [31:0] meas_epoch_number,
    input  [15:0] meas_dropped_count,
    input         meas_late,
    input         meas_dropped,

    output [ 1:0] pps_mode,
    output [95:0] pps_time,
    output        pps_arm,
    output [31:0] pps_period,
    output [31:0] pps_period_frac,
    output [31:0] pps_width,
    input         pps_armed,
    input         pps_fired,
    input         pps_skipped,
    input  [31:0] pps_qerr,
    input         tm_valid,
    input  [95:0] tm_time,
    input  [ 7:0] tm_missed
);

  // 0x10200 to 0x103ff in words
  localparam [7:0] TAG_TIME = 8'h81;

  localparam [6:0] OFF_MEAS_CTRL = 7'h00;
  localparam [6:0] OFF_MEAS_ORIGIN_LO = 7'h01;
  localparam [6:0] OFF_MEAS_ORIGIN_HI = 7'h02;
  localparam [6:0] OFF_MEAS_PERIOD = 7'h03;
  localparam [6:0] OFF_MEAS_STATUS = 7'h04;
  localparam [6:0] OFF_MEAS_EPOCH = 7'h05;
  localparam [6:0] OFF_MEAS_DROPPED = 7'h06;
  localparam [6:0] OFF_UNMAPPED = 7'h07;
  localparam [6:0] OFF_PPS_MODE = 7'h08;
  localparam [6:0] OFF_PPS_TIME_FRAC = 7'h09;
  localparam [6:0] OFF_PPS_TIME_LO = 7'h0a;
  localparam [6:0] OFF_PPS_TIME_HI = 7'h0b;
  localparam [6:0] OFF_PPS_PERIOD = 7'h0c;
  localparam [6:0] OFF_PPS_WIDTH = 7'h0d;
  localparam [6:0] OFF_PPS_STATUS = 7'h0e;
  localparam [6:0] OFF_PPS_QERR = 7'h0f;
  localparam [6:0] OFF_TM_STATUS = 7'h10;
  localparam [6:0] OFF_TM_TIME_LO = 7'h11;
  localparam [6:0] OFF_TM_TIME_HI = 7'h12;
  localparam [6:0] OFF_TM_TIME_FRAC = 7'h13;
  localparam [6:0] OFF_PPS_PERIOD_FRAC = 7'h14;

  // command and status bits
  localparam MEAS_CMD_START = 0;
  localparam MEAS_CMD_STOP = 1;
  localparam MEAS_CMD_APPLY = 2;
  localparam MEAS_RUNNING = 0;
  localparam MEAS_APPLY_PENDING = 1;
  localparam MEAS_BUSY = 2;
  localparam MEAS_START_LATE = 8;
  localparam MEAS_EPOCH_DROPPED = 9;
  localparam MEAS_EPOCH_SEEN = 10;
  localparam PPS_ARMED = 0;
  localparam PPS_FIRED = 8;
  localparam PPS_SKIPPED = 9;
  localparam TM_CAPTURED = 8;
  localparam TM_OVERRUN = 9;
  localparam TM_MISSED_LSB = 16;

  localparam [31:0] PERIOD_RESET = 32'd56250000;

  // decode
  wire [7:0] wr_tag = reg_wr_addr[14:7];
  wire [6:0] wr_offset = reg_wr_addr[6:0];
  wire wr_time = reg_wr_valid && wr_tag == TAG_TIME;
  wire [7:0] rd_tag = reg_rd_addr[14:7];
  wire [6:0] rd_offset = reg_rd_addr[6:0];

  function mapped;
    input [7:0] tag;
    input [6:0] offset;
    begin
      mapped = tag == TAG_TIME && offset <= OFF_PPS_PERIOD_FRAC && offset != OFF_UNMAPPED;
    end
  endfunction

  function several;
    input [2:0] bits;
    begin
      several = (bits & (bits - 3'd1)) != 3'd0;
    end
  endfunction

  function write_to;
    input block;
    input [6:0] offset;
    input [6:0] target;
    begin
      write_to = block && offset == target;
    end
  endfunction

  wire meas_cmd_write = write_to(wr_time, wr_offset, OFF_MEAS_CTRL);
  wire meas_cmd_bad = several(reg_wr_data[2:0]);

  assign reg_wr_hit   = mapped(wr_tag, wr_offset);
  assign reg_wr_error = meas_cmd_write & meas_cmd_bad;

  // measurement and global shadow set
  reg meas_start_reg;
  reg meas_stop_reg;
  reg [63:0] meas_index_reg;
  reg [63:0] meas_origin_reg;
  reg [31:0] period_shadow_reg;
  reg [31:0] period_pend_reg;
  reg [1:0] pps_mode_shadow_reg;
  reg [1:0] pps_mode_pend_reg;
  reg [1:0] pps_mode_act_reg;
  reg [1:0] pps_mode_taken_reg;
  reg apply_taken_reg;
  reg global_pending_reg;
  reg meas_late_reg;
  reg meas_dropped_reg;
  reg meas_epoch_reg;

  // pps and time mark
  reg [95:0] pps_time_reg;
  reg pps_arm_reg;
  reg [31:0] pps_period_reg;
  reg [31:0] pps_period_frac_reg;
  reg [31:0] pps_width_reg;
  reg pps_fired_reg;
  reg pps_skipped_reg;
  reg [31:0] pps_qerr_reg;
  reg tm_captured_reg;
  reg tm_overrun_reg;
  reg [95:0] tm_time_reg;

  // measurement commands and the global shadow set
  wire meas_go = meas_cmd_write & ~meas_cmd_bad;
  wire apply_now = meas_go & reg_wr_data[MEAS_CMD_APPLY];

  always @(posedge clk) begin
    if (!rst_n) begin
      meas_start_reg <= 1'b0;
      meas_stop_reg <= 1'b0;
      meas_origin_reg <= 64'd0;
      period_shadow_reg <= PERIOD_RESET;
      period_pend_reg <= PERIOD_RESET;
      pps_mode_pend_reg <= 2'd0;
      apply_taken_reg <= 1'b0;
      pps_mode_shadow_reg <= 2'd0;
      pps_mode_act_reg <= 2'd0;
      global_pending_reg <= 1'b0;
      meas_late_reg <= 1'b0;
      meas_dropped_reg <= 1'b0;
      meas_epoch_reg <= 1'b0;
    end else begin
      meas_start_reg <= meas_go & reg_wr_data[MEAS_CMD_START];
      meas_stop_reg  <= meas_go & reg_wr_data[MEAS_CMD_STOP];
      if (write_to(wr_time, wr_offset, OFF_MEAS_ORIGIN_LO)) begin
        meas_origin_reg[31:0] <= reg_wr_data;
      end
      if (write_to(wr_time, wr_offset, OFF_MEAS_ORIGIN_HI)) begin
        meas_origin_reg[63:32] <= reg_wr_data;
      end
      if (write_to(wr_time, wr_offset, OFF_MEAS_PERIOD)) begin
        period_shadow_reg <= reg_wr_data;
      end
      if (write_to(wr_time, wr_offset, OFF_PPS_MODE)) begin
        pps_mode_shadow_reg <= reg_wr_data[1:0];
      end

      // dm_time pulses global_applied the cycle after it took the pending
      // set, so the set it took is the one held a cycle earlier, and an apply
      // in that cycle stays pending
      if (global_applied) begin
        pps_mode_act_reg   <= pps_mode_taken_reg;
        global_pending_reg <= apply_taken_reg;
      end
      if (apply_now) begin
        period_pend_reg <= period_shadow_reg;
        pps_mode_pend_reg <= pps_mode_shadow_reg;
        global_pending_reg <= 1'b1;
      end
      apply_taken_reg <= apply_now;

      meas_late_reg <= (meas_late_reg & ~(write_to(
          wr_time, wr_offset, OFF_MEAS_STATUS
      ) & reg_wr_data[MEAS_START_LATE])) | meas_late;
      meas_dropped_reg <= (meas_dropped_reg & ~(write_to(
          wr_time, wr_offset, OFF_MEAS_STATUS
      ) & reg_wr_data[MEAS_EPOCH_DROPPED])) | meas_dropped;
      meas_epoch_reg <= (meas_epoch_reg & ~(write_to(
          wr_time, wr_offset, OFF_MEAS_STATUS
      ) & reg_wr_data[MEAS_EPOCH_SEEN])) | meas_epoch;
    end
  end

  always @(posedge clk) begin
    pps_mode_taken_reg <= pps_mode_pend_reg;
    if (meas_go) begin
      meas_index_reg <= reg_wr_index;
    end
  end

  // pps and time mark
  wire pps_status_write = write_to(wr_time, wr_offset, OFF_PPS_STATUS);
  wire tm_status_write = write_to(wr_time, wr_offset, OFF_TM_STATUS);
  wire tm_clear = tm_status_write & reg_wr_data[TM_CAPTURED];
  wire tm_store = tm_valid & (~tm_captured_reg | tm_clear);

  always @(posedge clk) begin
    if (!rst_n) begin
      pps_time_reg <= 96'd0;
      pps_arm_reg <= 1'b0;
      pps_period_reg <= 32'd0;
      pps_period_frac_reg <= 32'd0;
      pps_width_reg <= 32'd0;
      pps_fired_reg <= 1'b0;
      pps_skipped_reg <= 1'b0;
      pps_qerr_reg <= 32'd0;
      tm_captured_reg <= 1'b0;
      tm_overrun_reg <= 1'b0;
      tm_time_reg <= 96'd0;
    end else begin
      if (write_to(wr_time, wr_offset, OFF_PPS_TIME_FRAC)) begin
        pps_time_reg[31:0] <= reg_wr_data;
      end
      if (write_to(wr_time, wr_offset, OFF_PPS_TIME_LO)) begin
        pps_time_reg[63:32] <= reg_wr_data;
      end
      if (write_to(wr_time, wr_offset, OFF_PPS_TIME_HI)) begin
        pps_time_reg[95:64] <= reg_wr_data;
      end
      pps_arm_reg <= write_to(wr_time, wr_offset, OFF_PPS_TIME_HI);
      if (write_to(wr_time, wr_offset, OFF_PPS_PERIOD)) begin
        pps_period_reg <= reg_wr_data;
      end
      if (write_to(wr_time, wr_offset, OFF_PPS_PERIOD_FRAC)) begin
        pps_period_frac_reg <= reg_wr_data;
      end
      if (write_to(wr_time, wr_offset, OFF_PPS_WIDTH)) begin
        pps_width_reg <= reg_wr_data;
      end
      pps_fired_reg <= (pps_fired_reg & ~(pps_status_write & reg_wr_data[PPS_FIRED])) | pps_fired;
      pps_skipped_reg <= (pps_skipped_reg & ~(pps_status_write & reg_wr_data[PPS_SKIPPED]))
          | pps_skipped;
      if (pps_fired) begin
        pps_qerr_reg <= pps_qerr;
      end
      tm_captured_reg <= (tm_captured_reg & ~tm_clear) | tm_valid;
      tm_overrun_reg <= (tm_overrun_reg & ~(tm_status_write & reg_wr_data[TM_OVERRUN]))
          | (tm_valid & ~tm_store);
      if (tm_store) begin
        tm_time_reg <= tm_time;
      end
    end
  end

  // read mux
  reg [31:0] time_data;

  always @* begin
    time_data = 32'd0;
    case (rd_offset)
      OFF_MEAS_ORIGIN_LO: time_data = meas_origin_reg[31:0];
      OFF_MEAS_ORIGIN_HI: time_data = meas_origin_reg[63:32];
      OFF_MEAS_PERIOD: time_data = period_shadow_reg;
      OFF_MEAS_STATUS: begin
        time_data[MEAS_RUNNING] = meas_running;
        time_data[MEAS_APPLY_PENDING] = global_pending_reg;
        time_data[MEAS_BUSY] = meas_busy;
        time_data[MEAS_START_LATE] = meas_late_reg;
        time_data[MEAS_EPOCH_DROPPED] = meas_dropped_reg;
        time_data[MEAS_EPOCH_SEEN] = meas_epoch_reg;
      end
      OFF_MEAS_EPOCH: time_data = meas_epoch_number;
      OFF_MEAS_DROPPED: time_data[15:0] = meas_dropped_count;
      OFF_PPS_MODE: time_data[1:0] = pps_mode_shadow_reg;
      OFF_PPS_TIME_FRAC: time_data = pps_time_reg[31:0];
      OFF_PPS_TIME_LO: time_data = pps_time_reg[63:32];
      OFF_PPS_TIME_HI: time_data = pps_time_reg[95:64];
      OFF_PPS_PERIOD: time_data = pps_period_reg;
      OFF_PPS_WIDTH: time_data = pps_width_reg;
      OFF_PPS_STATUS: begin
        time_data[PPS_ARMED]   = pps_armed;
        time_data[PPS_FIRED]   = pps_fired_reg;
        time_data[PPS_SKIPPED] = pps_skipped_reg;
      end
      OFF_PPS_QERR: time_data = pps_qerr_reg;
      OFF_TM_STATUS: begin
        time_data[TM_CAPTURED] = tm_captured_reg;
        time_data[TM_OVERRUN] = tm_overrun_reg;
        time_data[TM_MISSED_LSB+:8] = tm_missed;
      end
      OFF_TM_TIME_LO: time_data = tm_time_reg[63:32];
      OFF_TM_TIME_HI: time_data = tm_time_reg[95:64];
      OFF_TM_TIME_FRAC: time_data = tm_time_reg[31:0];
      OFF_PPS_PERIOD_FRAC: time_data = pps_period_frac_reg;
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (reg_rd_valid) begin
      reg_rd_hit  <= mapped(rd_tag, rd_offset);
      reg_rd_data <= rd_tag == TAG_TIME ? time_data : 32'd0;
    end
  end

  // outputs
  assign meas_start = meas_start_reg;
  assign meas_stop = meas_stop_reg;
  assign meas_origin = meas_origin_reg;
  assign meas_index = meas_index_reg;
  assign global_pending = global_pending_reg;
  assign global_period = period_pend_reg;
  assign global_apply = apply_now;

  assign pps_mode = pps_mode_act_reg;
  assign pps_time = pps_time_reg;
  assign pps_arm = pps_arm_reg;
  assign pps_period = pps_period_reg;
  assign pps_period_frac = pps_period_frac_reg;
  assign pps_width = pps_width_reg;

endmodule
