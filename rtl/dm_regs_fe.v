module dm_regs_fe (
    input clk,
    input rst_n,

    input             reg_wr_valid,
    input      [14:0] reg_wr_addr,
    input      [31:0] reg_wr_data,
    output            reg_wr_hit,
    input             reg_rd_valid,
    input      [14:0] reg_rd_addr,
    output reg [31:0] reg_rd_data,
    output reg        reg_rd_hit,

    output [ 2:0] fe_phase,
    output        fe_realign,
    output        fe_dc_enable,
    output        fe_dc_freeze,
    output [ 4:0] fe_dc_shift,
    output [ 4:0] fe_agc_window,
    output [ 3:0] fe_agc_threshold,
    output [21:0] fe_agc_target,
    output [21:0] fe_agc_hysteresis,
    output [ 5:0] fe_agc_gain_min,
    output [ 5:0] fe_agc_gain_max,
    output        fe_agc_freeze,
    output        fe_agc_manual,
    output [ 5:0] fe_agc_manual_gain,
    input         fe_aligned,
    input  [ 2:0] fe_change_position,
    input  [21:0] fe_agc_count,
    input  [ 5:0] fe_dc_i,
    input  [ 5:0] fe_dc_q,
    input  [ 5:0] fe_agc_gain,
    input         fe_aligned_event,
    input         fe_agc_window_event
);

  // 0x10040 to 0x1007f in words
  localparam [10:0] BLOCK_TAG = 11'h401;
  localparam [3:0] OFF_CTRL = 4'd0;
  localparam [3:0] OFF_STATUS = 4'd1;
  localparam [3:0] OFF_DC = 4'd2;
  localparam [3:0] OFF_DC_EST = 4'd3;
  localparam [3:0] OFF_AGC_CTRL = 4'd4;
  localparam [3:0] OFF_AGC_TARGET = 4'd5;
  localparam [3:0] OFF_AGC_HYST = 4'd6;
  localparam [3:0] OFF_AGC_LIMITS = 4'd7;
  localparam [3:0] OFF_AGC_COUNT = 4'd8;
  localparam [3:0] OFF_AGC_GAIN = 4'd9;
  localparam [3:0] OFF_LAST = 4'd9;

  // fields
  localparam CTRL_REALIGN = 8;
  localparam STATUS_ALIGNED = 0;
  localparam STATUS_ALIGNED_EVENT = 8;
  localparam STATUS_WINDOW_EVENT = 9;
  localparam DC_ENABLE = 0;
  localparam DC_FREEZE = 1;
  localparam AGC_FREEZE = 16;
  localparam AGC_MANUAL = 17;
  localparam COUNT_W = 22;

  // reset values
  localparam [2:0] PHASE_RESET = 3'd4;
  localparam DC_ENABLE_RESET = 1'b1;
  localparam [4:0] DC_SHIFT_RESET = 5'd16;
  localparam [4:0] WINDOW_RESET = 5'd12;
  localparam [3:0] THRESHOLD_RESET = 4'd6;
  localparam [COUNT_W-1:0] TARGET_RESET = 22'd256;
  localparam [COUNT_W-1:0] HYST_RESET = 22'd32;
  localparam [5:0] GAIN_MIN_RESET = 6'd0;
  localparam [5:0] GAIN_MAX_RESET = 6'd63;
  localparam [5:0] MANUAL_GAIN_RESET = 6'd32;

  wire       wr_block = reg_wr_addr[14:4] == BLOCK_TAG;
  wire [3:0] wr_offset = reg_wr_addr[3:0];
  wire       wr_mapped = wr_block && wr_offset <= OFF_LAST;
  wire       rd_block = reg_rd_addr[14:4] == BLOCK_TAG;
  wire [3:0] rd_offset = reg_rd_addr[3:0];
  wire       rd_mapped = rd_block && rd_offset <= OFF_LAST;

  assign reg_wr_hit = wr_mapped;

  reg [2:0] phase_reg;
  reg realign_reg;
  reg dc_enable_reg;
  reg dc_freeze_reg;
  reg [4:0] dc_shift_reg;
  reg [4:0] window_reg;
  reg [3:0] threshold_reg;
  reg [COUNT_W-1:0] target_reg;
  reg [COUNT_W-1:0] hyst_reg;
  reg [5:0] gain_min_reg;
  reg [5:0] gain_max_reg;
  reg agc_freeze_reg;
  reg agc_manual_reg;
  reg [5:0] manual_gain_reg;
  reg aligned_event_reg;
  reg window_event_reg;

  wire write = reg_wr_valid & wr_mapped;
  wire status_write = write && wr_offset == OFF_STATUS;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PHASE_RESET;
      realign_reg <= 1'b0;
      dc_enable_reg <= DC_ENABLE_RESET;
      dc_freeze_reg <= 1'b0;
      dc_shift_reg <= DC_SHIFT_RESET;
      window_reg <= WINDOW_RESET;
      threshold_reg <= THRESHOLD_RESET;
      target_reg <= TARGET_RESET;
      hyst_reg <= HYST_RESET;
      gain_min_reg <= GAIN_MIN_RESET;
      gain_max_reg <= GAIN_MAX_RESET;
      agc_freeze_reg <= 1'b0;
      agc_manual_reg <= 1'b0;
      manual_gain_reg <= MANUAL_GAIN_RESET;
      aligned_event_reg <= 1'b0;
      window_event_reg <= 1'b0;
    end else begin
      realign_reg <= write && wr_offset == OFF_CTRL && reg_wr_data[CTRL_REALIGN];
      if (write) begin
        case (wr_offset)
          OFF_CTRL: phase_reg <= reg_wr_data[2:0];
          OFF_DC: begin
            dc_enable_reg <= reg_wr_data[DC_ENABLE];
            dc_freeze_reg <= reg_wr_data[DC_FREEZE];
            dc_shift_reg  <= reg_wr_data[12:8];
          end
          OFF_AGC_CTRL: begin
            window_reg <= reg_wr_data[4:0];
            threshold_reg <= reg_wr_data[11:8];
            agc_freeze_reg <= reg_wr_data[AGC_FREEZE];
            agc_manual_reg <= reg_wr_data[AGC_MANUAL];
            manual_gain_reg <= reg_wr_data[29:24];
          end
          OFF_AGC_TARGET: target_reg <= reg_wr_data[COUNT_W-1:0];
          OFF_AGC_HYST: hyst_reg <= reg_wr_data[COUNT_W-1:0];
          OFF_AGC_LIMITS: begin
            gain_min_reg <= reg_wr_data[5:0];
            gain_max_reg <= reg_wr_data[13:8];
          end
          default: ;
        endcase
      end
      aligned_event_reg <= (aligned_event_reg
          & ~(status_write & reg_wr_data[STATUS_ALIGNED_EVENT])) | fe_aligned_event;
      window_event_reg <= (window_event_reg
          & ~(status_write & reg_wr_data[STATUS_WINDOW_EVENT])) | fe_agc_window_event;
    end
  end

  // read mux
  reg [31:0] data;

  always @* begin
    data = 32'd0;
    case (rd_offset)
      OFF_CTRL: data[2:0] = phase_reg;
      OFF_STATUS: begin
        data[STATUS_ALIGNED] = fe_aligned;
        data[6:4] = fe_change_position;
        data[STATUS_ALIGNED_EVENT] = aligned_event_reg;
        data[STATUS_WINDOW_EVENT] = window_event_reg;
      end
      OFF_DC: begin
        data[DC_ENABLE] = dc_enable_reg;
        data[DC_FREEZE] = dc_freeze_reg;
        data[12:8] = dc_shift_reg;
      end
      OFF_DC_EST: data[15:0] = {2'd0, fe_dc_q, 2'd0, fe_dc_i};
      OFF_AGC_CTRL: begin
        data[4:0] = window_reg;
        data[11:8] = threshold_reg;
        data[AGC_FREEZE] = agc_freeze_reg;
        data[AGC_MANUAL] = agc_manual_reg;
        data[29:24] = manual_gain_reg;
      end
      OFF_AGC_TARGET: data[COUNT_W-1:0] = target_reg;
      OFF_AGC_HYST: data[COUNT_W-1:0] = hyst_reg;
      OFF_AGC_LIMITS: data[15:0] = {2'd0, gain_max_reg, 2'd0, gain_min_reg};
      OFF_AGC_COUNT: data[COUNT_W-1:0] = fe_agc_count;
      OFF_AGC_GAIN: data[5:0] = fe_agc_gain;
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (reg_rd_valid) begin
      reg_rd_hit  <= rd_mapped;
      reg_rd_data <= rd_mapped ? data : 32'd0;
    end
  end

  assign fe_phase = phase_reg;
  assign fe_realign = realign_reg;
  assign fe_dc_enable = dc_enable_reg;
  assign fe_dc_freeze = dc_freeze_reg;
  assign fe_dc_shift = dc_shift_reg;
  assign fe_agc_window = window_reg;
  assign fe_agc_threshold = threshold_reg;
  assign fe_agc_target = target_reg;
  assign fe_agc_hysteresis = hyst_reg;
  assign fe_agc_gain_min = gain_min_reg;
  assign fe_agc_gain_max = gain_max_reg;
  assign fe_agc_freeze = agc_freeze_reg;
  assign fe_agc_manual = agc_manual_reg;
  assign fe_agc_manual_gain = manual_gain_reg;

endmodule
