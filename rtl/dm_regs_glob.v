module dm_regs_glob #(
    parameter ENGINES    = 4,
    parameter FFT_POINTS = 16384,
    parameter DWELLS     = 4
) (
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

    input [63:0] sample_index,

    output [99:0] sec_code,

    output        meas_start,
    output        meas_stop,
    output [63:0] meas_origin,
    output [63:0] meas_index,
    output        global_pending,
    output [31:0] global_period,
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
    output [31:0] pps_width,
    input         pps_armed,
    input         pps_fired,
    input         pps_skipped,
    input  [31:0] pps_qerr,
    input         tm_valid,
    input  [95:0] tm_time,

    output        capture_start,
    output [63:0] capture_index,
    output [ 2:0] capture_dwells,
    output        search_start,
    output [ 7:0] search_slot_a,
    output [ 7:0] search_slot_b,
    output        search_two_codes,
    output        search_bpsk,
    output [31:0] search_centre,
    output [63:0] acq_cmd_index,
    output [ 5:0] acq_half_span,
    output [ 2:0] acq_dwells,
    input         twiddle_ready,
    input         capture_busy,
    input         search_busy,
    input         capture_done,
    input         search_done,
    input         cmd_refused,
    input         capture_late,

    input  [3:0] irq_coal_set,
    input  [3:0] irq_halt_set,
    output [3:0] coal_clear,
    input        start_late_any,
    input        trk_overrun_any,
    output       irq
);

  `include "dm_defs.vh"

  function integer log2;
    input integer value;
    integer shifted;
    begin
      log2 = 0;
      for (shifted = value; shifted > 1; shifted = shifted >> 1) begin
        log2 = log2 + 1;
      end
    end
  endfunction

  // identification
  localparam [31:0] ID_VALUE = 32'h444d4731;
  localparam [31:0] VERSION_VALUE = 32'h00010000;
  localparam [3:0] CAPS_ENGINES = ENGINES;
  localparam integer FFT_LOG2 = log2(FFT_POINTS);
  localparam [3:0] CAPS_FFT = FFT_LOG2[3:0];
  localparam [2:0] CAPS_DWELLS = DWELLS;

  // blocks of 128 words
  localparam [7:0] TAG_GLOBAL = 8'h80;
  localparam [7:0] TAG_TIME = 8'h81;
  localparam [7:0] TAG_ACQ = 8'h82;

  // global block
  localparam [6:0] OFF_ID = 7'h00;
  localparam [6:0] OFF_VERSION = 7'h01;
  localparam [6:0] OFF_CAPS = 7'h02;
  localparam [6:0] OFF_IRQ_STATUS = 7'h04;
  localparam [6:0] OFF_IRQ_ENABLE = 7'h05;
  localparam [6:0] OFF_TIME_LO = 7'h06;
  localparam [6:0] OFF_TIME_HI = 7'h07;
  localparam [6:0] OFF_SEC_CODE0 = 7'h08;
  localparam [6:0] OFF_SEC_CODE3 = 7'h0b;

  // time block
  localparam [6:0] OFF_MEAS_CTRL = 7'h00;
  localparam [6:0] OFF_MEAS_ORIGIN_LO = 7'h01;
  localparam [6:0] OFF_MEAS_ORIGIN_HI = 7'h02;
  localparam [6:0] OFF_MEAS_PERIOD = 7'h03;
  localparam [6:0] OFF_MEAS_STATUS = 7'h04;
  localparam [6:0] OFF_MEAS_EPOCH = 7'h05;
  localparam [6:0] OFF_MEAS_DROPPED = 7'h06;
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

  // acquisition block
  localparam [6:0] OFF_ACQ_CMD = 7'h00;
  localparam [6:0] OFF_ACQ_STATUS = 7'h01;
  localparam [6:0] OFF_ACQ_CAPTURE_LO = 7'h02;
  localparam [6:0] OFF_ACQ_CAPTURE_HI = 7'h03;
  localparam [6:0] OFF_ACQ_CAPTURE_DWELLS = 7'h04;
  localparam [6:0] OFF_ACQ_SEARCH = 7'h05;
  localparam [6:0] OFF_ACQ_CENTRE = 7'h06;
  localparam [6:0] OFF_ACQ_SPAN = 7'h07;
  localparam [6:0] OFF_ACQ_DWELLS = 7'h08;

  // interrupt bits
  localparam IRQ_BITS = 18;
  localparam IRQ_COAL = 0;
  localparam IRQ_HALT = 4;
  localparam IRQ_SEARCH_DONE = 8;
  localparam IRQ_CAPTURE_DONE = 9;
  localparam IRQ_ACQ_REFUSED = 10;
  localparam IRQ_MEAS_LATE = 11;
  localparam IRQ_START_LATE = 12;
  localparam IRQ_PPS_FIRED = 13;
  localparam IRQ_PPS_SKIPPED = 14;
  localparam IRQ_TIME_MARK = 15;
  localparam IRQ_EPOCH_DROPPED = 16;
  localparam IRQ_TRK_OVERRUN = 17;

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
  localparam ACQ_CMD_CAPTURE = 0;
  localparam ACQ_CMD_SEARCH = 1;
  localparam ACQ_TWIDDLE_READY = 0;
  localparam ACQ_CAPTURE_BUSY = 1;
  localparam ACQ_SEARCH_BUSY = 2;
  localparam ACQ_CAPTURE_DONE = 8;
  localparam ACQ_SEARCH_DONE = 9;
  localparam ACQ_REFUSED = 10;
  localparam ACQ_CAPTURE_LATE = 11;

  localparam SEC_W = `DM_E1_SECONDARY;
  localparam SPAN_W = 6;
  localparam DWELL_W = 3;
  localparam [SPAN_W-1:0] SPAN_RESET = 6'd0;
  localparam [DWELL_W-1:0] DWELLS_RESET = 3'd1;
  localparam [31:0] PERIOD_RESET = 32'd56250000;

  // decode
  wire [7:0] wr_tag = reg_wr_addr[14:7];
  wire [6:0] wr_offset = reg_wr_addr[6:0];
  wire wr_global = reg_wr_valid && wr_tag == TAG_GLOBAL;
  wire wr_time = reg_wr_valid && wr_tag == TAG_TIME;
  wire wr_acq = reg_wr_valid && wr_tag == TAG_ACQ;
  wire [7:0] rd_tag = reg_rd_addr[14:7];
  wire [6:0] rd_offset = reg_rd_addr[6:0];

  function global_mapped;
    input [6:0] offset;
    begin
      global_mapped = offset <= OFF_SEC_CODE3;
    end
  endfunction

  function time_mapped;
    input [6:0] offset;
    begin
      time_mapped = offset <= OFF_TM_TIME_FRAC && offset != 7'h07;
    end
  endfunction

  function acq_mapped;
    input [6:0] offset;
    begin
      acq_mapped = offset <= OFF_ACQ_DWELLS;
    end
  endfunction

  function several;
    input [2:0] bits;
    begin
      several = (bits & (bits - 3'd1)) != 3'd0;
    end
  endfunction

  function mapped;
    input [7:0] tag;
    input [6:0] offset;
    begin
      mapped = (tag == TAG_GLOBAL && global_mapped(offset)) ||
          (tag == TAG_TIME && time_mapped(offset)) || (tag == TAG_ACQ && acq_mapped(offset));
    end
  endfunction

  wire meas_cmd_write = wr_time && wr_offset == OFF_MEAS_CTRL;
  wire acq_cmd_write = wr_acq && wr_offset == OFF_ACQ_CMD;
  wire meas_cmd_bad = several(reg_wr_data[2:0]);
  wire acq_cmd_bad = several({1'b0, reg_wr_data[1:0]});

  assign reg_wr_hit   = mapped(wr_tag, wr_offset);
  assign reg_wr_error = (meas_cmd_write & meas_cmd_bad) | (acq_cmd_write & acq_cmd_bad);

  function write_to;
    input block;
    input [6:0] offset;
    input [6:0] target;
    begin
      write_to = block && offset == target;
    end
  endfunction

  // global registers
  reg [IRQ_BITS-1:0] irq_status_reg;
  reg [IRQ_BITS-1:0] irq_enable_reg;
  reg [IRQ_BITS-1:0] irq_set;
  reg irq_reg;
  reg [3:0] coal_clear_reg;
  reg [31:0] time_hi_reg;
  reg [SEC_W-1:0] sec_code_reg[0:3];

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
  reg [SPAN_W-1:0] span_shadow_reg;
  reg [SPAN_W-1:0] span_pend_reg;
  reg [SPAN_W-1:0] span_act_reg;
  reg [DWELL_W-1:0] dwells_shadow_reg;
  reg [DWELL_W-1:0] dwells_pend_reg;
  reg [DWELL_W-1:0] dwells_act_reg;
  reg [1:0] pps_mode_taken_reg;
  reg [SPAN_W-1:0] span_taken_reg;
  reg [DWELL_W-1:0] dwells_taken_reg;
  reg apply_taken_reg;
  reg global_pending_reg;
  reg meas_late_reg;
  reg meas_dropped_reg;
  reg meas_epoch_reg;

  // pps and time mark
  reg [95:0] pps_time_reg;
  reg pps_arm_reg;
  reg [31:0] pps_period_reg;
  reg [31:0] pps_width_reg;
  reg pps_fired_reg;
  reg pps_skipped_reg;
  reg [31:0] pps_qerr_reg;
  reg tm_captured_reg;
  reg tm_overrun_reg;
  reg [95:0] tm_time_reg;

  // acquisition
  reg capture_start_reg;
  reg search_start_reg;
  reg [63:0] acq_cmd_index_reg;
  reg [63:0] capture_index_reg;
  reg [DWELL_W-1:0] capture_dwells_reg;
  reg [17:0] search_reg;
  reg [31:0] centre_reg;
  reg acq_capture_done_reg;
  reg acq_search_done_reg;
  reg acq_refused_reg;
  reg acq_capture_late_reg;

  // interrupt
  always @* begin
    irq_set = {IRQ_BITS{1'b0}};
    irq_set[IRQ_COAL+:4] = irq_coal_set;
    irq_set[IRQ_HALT+:4] = irq_halt_set;
    irq_set[IRQ_SEARCH_DONE] = search_done;
    irq_set[IRQ_CAPTURE_DONE] = capture_done;
    irq_set[IRQ_ACQ_REFUSED] = cmd_refused | capture_late;
    irq_set[IRQ_MEAS_LATE] = meas_late;
    irq_set[IRQ_START_LATE] = start_late_any;
    irq_set[IRQ_PPS_FIRED] = pps_fired;
    irq_set[IRQ_PPS_SKIPPED] = pps_skipped;
    irq_set[IRQ_TIME_MARK] = tm_valid;
    irq_set[IRQ_EPOCH_DROPPED] = meas_dropped;
    irq_set[IRQ_TRK_OVERRUN] = trk_overrun_any;
  end

  wire irq_clear_write = write_to(wr_global, wr_offset, OFF_IRQ_STATUS);
  wire [IRQ_BITS-1:0] irq_clear = irq_clear_write ? reg_wr_data[IRQ_BITS-1:0] : {IRQ_BITS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_BITS{1'b0}};
      irq_enable_reg <= {IRQ_BITS{1'b0}};
      irq_reg <= 1'b0;
      coal_clear_reg <= 4'd0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      if (write_to(wr_global, wr_offset, OFF_IRQ_ENABLE)) begin
        irq_enable_reg <= reg_wr_data[IRQ_BITS-1:0];
      end
      irq_reg <= |(irq_status_reg & irq_enable_reg);
      coal_clear_reg <= irq_clear[IRQ_COAL+:4];
    end
  end

  // secondary codes
  genvar code;
  generate
    for (code = 0; code < 4; code = code + 1) begin : g_sec
      localparam [6:0] OFFSET = OFF_SEC_CODE0 + code;

      always @(posedge clk) begin
        if (!rst_n) begin
          sec_code_reg[code] <= {SEC_W{1'b0}};
        end else if (write_to(wr_global, wr_offset, OFFSET)) begin
          sec_code_reg[code] <= reg_wr_data[SEC_W-1:0];
        end
      end

      assign sec_code[SEC_W*code+:SEC_W] = sec_code_reg[code];
    end
  endgenerate

  // reading TIME_NOW_LO latches the upper word of the same sample index
  always @(posedge clk) begin
    if (!rst_n) begin
      time_hi_reg <= 32'd0;
    end else if (reg_rd_valid && rd_tag == TAG_GLOBAL && rd_offset == OFF_TIME_LO) begin
      time_hi_reg <= sample_index[63:32];
    end
  end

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
      span_pend_reg <= SPAN_RESET;
      dwells_pend_reg <= DWELLS_RESET;
      apply_taken_reg <= 1'b0;
      pps_mode_shadow_reg <= 2'd0;
      pps_mode_act_reg <= 2'd0;
      span_shadow_reg <= SPAN_RESET;
      span_act_reg <= SPAN_RESET;
      dwells_shadow_reg <= DWELLS_RESET;
      dwells_act_reg <= DWELLS_RESET;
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
      if (write_to(wr_acq, wr_offset, OFF_ACQ_SPAN)) begin
        span_shadow_reg <= reg_wr_data[SPAN_W-1:0];
      end
      if (write_to(wr_acq, wr_offset, OFF_ACQ_DWELLS)) begin
        dwells_shadow_reg <= reg_wr_data[DWELL_W-1:0];
      end

      // dm_time pulses global_applied the cycle after it took the pending
      // set, so the set it took is the one held a cycle earlier, and an apply
      // in that cycle stays pending
      if (global_applied) begin
        pps_mode_act_reg <= pps_mode_taken_reg;
        span_act_reg <= span_taken_reg;
        dwells_act_reg <= dwells_taken_reg;
        global_pending_reg <= apply_taken_reg;
      end
      if (apply_now) begin
        period_pend_reg <= period_shadow_reg;
        pps_mode_pend_reg <= pps_mode_shadow_reg;
        span_pend_reg <= span_shadow_reg;
        dwells_pend_reg <= dwells_shadow_reg;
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
    span_taken_reg <= span_pend_reg;
    dwells_taken_reg <= dwells_pend_reg;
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

  // acquisition commands
  wire acq_go = acq_cmd_write & ~acq_cmd_bad;
  wire acq_status_write = write_to(wr_acq, wr_offset, OFF_ACQ_STATUS);

  function keep_flag;
    input flag;
    input clear_write;
    input clear_bit;
    input set;
    begin
      keep_flag = (flag & ~(clear_write & clear_bit)) | set;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_start_reg <= 1'b0;
      search_start_reg <= 1'b0;
      capture_index_reg <= 64'd0;
      capture_dwells_reg <= DWELLS_RESET;
      search_reg <= 18'd0;
      centre_reg <= 32'd0;
      acq_capture_done_reg <= 1'b0;
      acq_search_done_reg <= 1'b0;
      acq_refused_reg <= 1'b0;
      acq_capture_late_reg <= 1'b0;
    end else begin
      capture_start_reg <= acq_go & reg_wr_data[ACQ_CMD_CAPTURE];
      search_start_reg  <= acq_go & reg_wr_data[ACQ_CMD_SEARCH];
      if (write_to(wr_acq, wr_offset, OFF_ACQ_CAPTURE_LO)) begin
        capture_index_reg[31:0] <= reg_wr_data;
      end
      if (write_to(wr_acq, wr_offset, OFF_ACQ_CAPTURE_HI)) begin
        capture_index_reg[63:32] <= reg_wr_data;
      end
      if (write_to(wr_acq, wr_offset, OFF_ACQ_CAPTURE_DWELLS)) begin
        capture_dwells_reg <= reg_wr_data[DWELL_W-1:0];
      end
      if (write_to(wr_acq, wr_offset, OFF_ACQ_SEARCH)) begin
        search_reg <= reg_wr_data[17:0];
      end
      if (write_to(wr_acq, wr_offset, OFF_ACQ_CENTRE)) begin
        centre_reg <= reg_wr_data;
      end
      acq_capture_done_reg <= keep_flag(
          acq_capture_done_reg, acq_status_write, reg_wr_data[ACQ_CAPTURE_DONE], capture_done
      );
      acq_search_done_reg <= keep_flag(
          acq_search_done_reg, acq_status_write, reg_wr_data[ACQ_SEARCH_DONE], search_done
      );
      acq_refused_reg <= keep_flag(
          acq_refused_reg, acq_status_write, reg_wr_data[ACQ_REFUSED], cmd_refused
      );
      acq_capture_late_reg <= keep_flag(
          acq_capture_late_reg, acq_status_write, reg_wr_data[ACQ_CAPTURE_LATE], capture_late
      );
    end
  end

  always @(posedge clk) begin
    if (acq_go) begin
      acq_cmd_index_reg <= reg_wr_index;
    end
  end

  // read mux
  reg [31:0] global_data;
  reg [31:0] time_data;
  reg [31:0] acq_data;

  always @* begin
    global_data = 32'd0;
    case (rd_offset)
      OFF_ID: global_data = ID_VALUE;
      OFF_VERSION: global_data = VERSION_VALUE;
      OFF_CAPS: global_data = {13'd0, CAPS_DWELLS, 4'd0, CAPS_FFT, 4'd0, CAPS_ENGINES};
      OFF_IRQ_STATUS: global_data[IRQ_BITS-1:0] = irq_status_reg;
      OFF_IRQ_ENABLE: global_data[IRQ_BITS-1:0] = irq_enable_reg;
      OFF_TIME_LO: global_data = sample_index[31:0];
      OFF_TIME_HI: global_data = time_hi_reg;
      OFF_SEC_CODE0, OFF_SEC_CODE0 + 7'd1, OFF_SEC_CODE0 + 7'd2, OFF_SEC_CODE3:
      global_data[SEC_W-1:0] = sec_code_reg[rd_offset[1:0]];
      default: ;
    endcase
  end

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
        time_data[TM_OVERRUN]  = tm_overrun_reg;
      end
      OFF_TM_TIME_LO: time_data = tm_time_reg[63:32];
      OFF_TM_TIME_HI: time_data = tm_time_reg[95:64];
      OFF_TM_TIME_FRAC: time_data = tm_time_reg[31:0];
      default: ;
    endcase
  end

  always @* begin
    acq_data = 32'd0;
    case (rd_offset)
      OFF_ACQ_STATUS: begin
        acq_data[ACQ_TWIDDLE_READY] = twiddle_ready;
        acq_data[ACQ_CAPTURE_BUSY] = capture_busy;
        acq_data[ACQ_SEARCH_BUSY] = search_busy;
        acq_data[ACQ_CAPTURE_DONE] = acq_capture_done_reg;
        acq_data[ACQ_SEARCH_DONE] = acq_search_done_reg;
        acq_data[ACQ_REFUSED] = acq_refused_reg;
        acq_data[ACQ_CAPTURE_LATE] = acq_capture_late_reg;
      end
      OFF_ACQ_CAPTURE_LO: acq_data = capture_index_reg[31:0];
      OFF_ACQ_CAPTURE_HI: acq_data = capture_index_reg[63:32];
      OFF_ACQ_CAPTURE_DWELLS: acq_data[DWELL_W-1:0] = capture_dwells_reg;
      OFF_ACQ_SEARCH: acq_data[17:0] = search_reg;
      OFF_ACQ_CENTRE: acq_data = centre_reg;
      OFF_ACQ_SPAN: acq_data[SPAN_W-1:0] = span_shadow_reg;
      OFF_ACQ_DWELLS: acq_data[DWELL_W-1:0] = dwells_shadow_reg;
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (reg_rd_valid) begin
      reg_rd_hit <= mapped(rd_tag, rd_offset);
      case (rd_tag)
        TAG_GLOBAL: reg_rd_data <= global_data;
        TAG_TIME: reg_rd_data <= time_data;
        TAG_ACQ: reg_rd_data <= acq_data;
        default: reg_rd_data <= 32'd0;
      endcase
    end
  end

  // outputs
  assign meas_start = meas_start_reg;
  assign meas_stop = meas_stop_reg;
  assign meas_origin = meas_origin_reg;
  assign meas_index = meas_index_reg;
  assign global_pending = global_pending_reg;
  assign global_period = period_pend_reg;

  assign pps_mode = pps_mode_act_reg;
  assign pps_time = pps_time_reg;
  assign pps_arm = pps_arm_reg;
  assign pps_period = pps_period_reg;
  assign pps_width = pps_width_reg;

  assign capture_start = capture_start_reg;
  assign capture_index = capture_index_reg;
  assign capture_dwells = capture_dwells_reg;
  assign search_start = search_start_reg;
  assign search_slot_a = search_reg[7:0];
  assign search_slot_b = search_reg[15:8];
  assign search_two_codes = search_reg[16];
  assign search_bpsk = search_reg[17];
  assign search_centre = centre_reg;
  assign acq_cmd_index = acq_cmd_index_reg;
  assign acq_half_span = span_act_reg;
  assign acq_dwells = dwells_act_reg;

  assign coal_clear = coal_clear_reg;
  assign irq = irq_reg & rst_n;

endmodule
