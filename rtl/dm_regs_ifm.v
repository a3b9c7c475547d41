`include "dm_ifm_defs.vh"

module dm_regs_ifm (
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

    output [   `DM_IFM_CFG_W-1:0] cfg_pending,
    output                        cfg_pending_valid,
    input                         cfg_taken,
    output [                 1:0] notch_restart,
    input  [`DM_IFM_STATUS_W-1:0] ifm_status
);

  // 0x10100 to 0x1017f in words
  localparam [9:0] BLOCK_TAG = 10'h202;
  localparam [4:0] OFF_MODE = 5'h00;
  localparam [4:0] OFF_BLANK = 5'h01;
  localparam [4:0] OFF_BLANK_WINDOW = 5'h02;
  localparam [4:0] OFF_OVERLOAD = 5'h03;
  localparam [4:0] OFF_NOTCH_A = 5'h04;
  localparam [4:0] OFF_NOTCH_B = 5'h05;
  localparam [4:0] OFF_GAIN = 5'h08;
  localparam [4:0] OFF_GAIN_TARGET = 5'h09;
  localparam [4:0] OFF_GAIN_HYST = 5'h0a;
  localparam [4:0] OFF_CTRL = 5'h0c;
  localparam [4:0] OFF_STATUS = 5'h10;
  localparam [4:0] OFF_GAIN_NOW = 5'h11;
  localparam [4:0] OFF_FREQ = 5'h12;
  localparam [4:0] OFF_RATIO = 5'h13;
  localparam [4:0] OFF_BLANKED = 5'h14;
  localparam [4:0] OFF_SATURATED = 5'h15;
  localparam [4:0] OFF_EVENTS_LOST = 5'h16;

  // IFM_CTRL fields
  localparam CTRL_APPLY = 0;
  localparam CTRL_RESTART1 = 1;
  localparam CTRL_RESTART2 = 2;
  localparam CTRL_PENDING = 8;

  localparam CFG_W = `DM_IFM_CFG_W;
  localparam NOTCH_HALF = `DM_IFM_NOTCH_CFG_W / 2;
  localparam NOTCH_FIRST = CFG_W - `DM_IFM_NOTCH_CFG_W;

  // IFM_NOTCH_A fields: POLE, AVG, STEP_ACQ, POLE_ACQ, STEP_TRK, HOLD
  localparam [31:0] NOTCH_A_MASK = 32'hff1f_ffff;

  wire [4:0] wr_offset = reg_wr_addr[4:0];
  wire [4:0] rd_offset = reg_rd_addr[4:0];

  // every address of the block answers OKAY, and the unlisted ones read 0
  wire wr_mapped = (reg_wr_addr[14:5] == BLOCK_TAG);
  wire rd_mapped = (reg_rd_addr[14:5] == BLOCK_TAG);

  assign reg_wr_hit = wr_mapped;

  reg [CFG_W-1:0] shadow_reg;
  reg [CFG_W-1:0] pending_reg;
  reg pending_valid_reg;
  reg apply_before_reg;
  reg [1:0] restart_reg;

  wire write = reg_wr_valid && wr_mapped;
  wire ctrl_write = write && wr_offset == OFF_CTRL;
  wire apply = ctrl_write && reg_wr_data[CTRL_APPLY];

  // shadow set
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg <= `DM_IFM_CFG_RESET;
    end else if (write) begin
      case (wr_offset)
        OFF_MODE: shadow_reg[7:0] <= reg_wr_data[7:0];
        OFF_BLANK: begin
          shadow_reg[`DM_IFM_CFG_THRESHOLD] <= reg_wr_data[11:0];
          shadow_reg[`DM_IFM_CFG_MULT] <= reg_wr_data[27:20];
          shadow_reg[`DM_IFM_CFG_MEAN_SHIFT] <= reg_wr_data[31:28];
        end
        OFF_BLANK_WINDOW: begin
          shadow_reg[`DM_IFM_CFG_PRE]  <= reg_wr_data[9:0];
          shadow_reg[`DM_IFM_CFG_POST] <= reg_wr_data[25:16];
        end
        OFF_OVERLOAD: begin
          shadow_reg[`DM_IFM_CFG_OVL_SET]   <= reg_wr_data[7:0];
          shadow_reg[`DM_IFM_CFG_OVL_CLEAR] <= reg_wr_data[15:8];
          shadow_reg[`DM_IFM_CFG_OVL_HOLD]  <= reg_wr_data[23:16];
        end
        OFF_NOTCH_A: shadow_reg[NOTCH_FIRST+:NOTCH_HALF] <= reg_wr_data & NOTCH_A_MASK;
        OFF_NOTCH_B: shadow_reg[NOTCH_FIRST+NOTCH_HALF+:NOTCH_HALF] <= reg_wr_data;
        OFF_GAIN: begin
          shadow_reg[`DM_IFM_CFG_GAIN_MANUAL] <= reg_wr_data[11:0];
          shadow_reg[`DM_IFM_CFG_GAIN_THRESHOLD] <= reg_wr_data[21:16];
          shadow_reg[`DM_IFM_CFG_GAIN_WINDOW] <= reg_wr_data[28:24];
        end
        OFF_GAIN_TARGET: shadow_reg[`DM_IFM_CFG_GAIN_TARGET] <= reg_wr_data[21:0];
        OFF_GAIN_HYST: shadow_reg[`DM_IFM_CFG_GAIN_HYST] <= reg_wr_data[21:0];
        default: ;
      endcase
    end
  end

  // pending set and apply
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= `DM_IFM_CFG_RESET;
    end else if (apply) begin
      pending_reg <= shadow_reg;
    end
  end

  // dm_ifm takes the pending set in the cycle before cfg_taken, so an APPLY
  // performed in that cycle or with cfg_taken itself stays pending
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_reg <= 1'b0;
      apply_before_reg <= 1'b0;
      restart_reg <= 2'd0;
    end else begin
      apply_before_reg <= apply;
      if (apply) begin
        pending_valid_reg <= 1'b1;
      end else if (cfg_taken && !apply_before_reg) begin
        pending_valid_reg <= 1'b0;
      end
      restart_reg <= ctrl_write ? reg_wr_data[CTRL_RESTART2:CTRL_RESTART1] : 2'd0;
    end
  end

  // read mux
  reg [31:0] data;

  always @* begin
    data = 32'd0;
    case (rd_offset)
      OFF_MODE: data[7:0] = shadow_reg[7:0];
      OFF_BLANK: begin
        data[11:0]  = shadow_reg[`DM_IFM_CFG_THRESHOLD];
        data[27:20] = shadow_reg[`DM_IFM_CFG_MULT];
        data[31:28] = shadow_reg[`DM_IFM_CFG_MEAN_SHIFT];
      end
      OFF_BLANK_WINDOW: begin
        data[9:0]   = shadow_reg[`DM_IFM_CFG_PRE];
        data[25:16] = shadow_reg[`DM_IFM_CFG_POST];
      end
      OFF_OVERLOAD: begin
        data[7:0]   = shadow_reg[`DM_IFM_CFG_OVL_SET];
        data[15:8]  = shadow_reg[`DM_IFM_CFG_OVL_CLEAR];
        data[23:16] = shadow_reg[`DM_IFM_CFG_OVL_HOLD];
      end
      OFF_NOTCH_A: data = shadow_reg[NOTCH_FIRST+:NOTCH_HALF];
      OFF_NOTCH_B: data = shadow_reg[NOTCH_FIRST+NOTCH_HALF+:NOTCH_HALF];
      OFF_GAIN: begin
        data[11:0]  = shadow_reg[`DM_IFM_CFG_GAIN_MANUAL];
        data[21:16] = shadow_reg[`DM_IFM_CFG_GAIN_THRESHOLD];
        data[28:24] = shadow_reg[`DM_IFM_CFG_GAIN_WINDOW];
      end
      OFF_GAIN_TARGET: data[21:0] = shadow_reg[`DM_IFM_CFG_GAIN_TARGET];
      OFF_GAIN_HYST: data[21:0] = shadow_reg[`DM_IFM_CFG_GAIN_HYST];
      OFF_CTRL: data[CTRL_PENDING] = pending_valid_reg;
      OFF_STATUS: begin
        data[4:0] = ifm_status[`DM_IFM_STATUS_INSERT2:`DM_IFM_STATUS_OVERLOAD];
        data[9:8] = ifm_status[`DM_IFM_STATUS_SOURCE];
        data[16]  = ifm_status[`DM_IFM_STATUS_RECORD];
        data[17]  = ifm_status[`DM_IFM_STATUS_EVENTS];
        data[24]  = ifm_status[`DM_IFM_STATUS_IN_FLIGHT];
      end
      OFF_GAIN_NOW: data[11:0] = ifm_status[`DM_IFM_STATUS_GAIN];
      OFF_FREQ: data = {ifm_status[`DM_IFM_STATUS_FREQ2], ifm_status[`DM_IFM_STATUS_FREQ1]};
      OFF_RATIO: data = {ifm_status[`DM_IFM_STATUS_RATIO2], ifm_status[`DM_IFM_STATUS_RATIO1]};
      OFF_BLANKED: data = ifm_status[`DM_IFM_STATUS_BLANKED];
      OFF_SATURATED: data = ifm_status[`DM_IFM_STATUS_SATURATED];
      OFF_EVENTS_LOST: data[15:0] = ifm_status[`DM_IFM_STATUS_LOST];
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (reg_rd_valid) begin
      reg_rd_hit  <= rd_mapped;
      reg_rd_data <= rd_mapped ? data : 32'd0;
    end
  end

  assign cfg_pending = pending_reg;
  assign cfg_pending_valid = pending_valid_reg;
  assign notch_restart = restart_reg;

endmodule
