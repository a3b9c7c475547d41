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
    output            reg_wr_hit,
    input             reg_rd_valid,
    input      [14:0] reg_rd_addr,
    output reg [31:0] reg_rd_data,
    output reg        reg_rd_hit,

    input [63:0] sample_index,

    output [99:0] sec_code,
    output [31:0] sync_cfg,

    input  [3:0] irq_coal_set,
    input  [3:0] irq_halt_set,
    input        search_done,
    input        capture_done,
    input        cmd_refused,
    input        capture_late,
    input        meas_late,
    input        start_late_any,
    input        pps_fired,
    input        pps_skipped,
    input        tm_valid,
    input        meas_dropped,
    input        trk_overrun_any,
    input        bj_irq_jump,
    input        bj_irq_fail,
    input        sync_irq,
    input        ifm_irq,
    output [3:0] coal_clear,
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

  // 0x10000 to 0x101ff in words
  localparam [7:0] TAG_GLOBAL = 8'h80;

  localparam [6:0] OFF_ID = 7'h00;
  localparam [6:0] OFF_VERSION = 7'h01;
  localparam [6:0] OFF_CAPS = 7'h02;
  localparam [6:0] OFF_IRQ_STATUS = 7'h04;
  localparam [6:0] OFF_IRQ_ENABLE = 7'h05;
  localparam [6:0] OFF_TIME_LO = 7'h06;
  localparam [6:0] OFF_TIME_HI = 7'h07;
  localparam [6:0] OFF_SEC_CODE0 = 7'h08;
  localparam [6:0] OFF_SEC_CODE3 = 7'h0b;
  localparam [6:0] OFF_SYNC_CFG = 7'h0d;

  // interrupt bits
  localparam IRQ_BITS = 22;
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
  localparam IRQ_BJ_JUMP = 18;
  localparam IRQ_BJ_VERIFY_FAILED = 19;
  localparam IRQ_SYNC_CHANGE = 20;
  localparam IRQ_IFM = `DM_IRQ_IFM;

  localparam SEC_W = `DM_E1_SECONDARY;

  // decode
  wire [7:0] wr_tag = reg_wr_addr[14:7];
  wire [6:0] wr_offset = reg_wr_addr[6:0];
  wire wr_global = reg_wr_valid && wr_tag == TAG_GLOBAL;
  wire [7:0] rd_tag = reg_rd_addr[14:7];
  wire [6:0] rd_offset = reg_rd_addr[6:0];

  // TRK_OVERRUN at offset 0x0c belongs to dm_regs_overrun
  function mapped;
    input [7:0] tag;
    input [6:0] offset;
    begin
      mapped = tag == TAG_GLOBAL && (offset <= OFF_SEC_CODE3 || offset == OFF_SYNC_CFG);
    end
  endfunction

  assign reg_wr_hit = mapped(wr_tag, wr_offset);

  function write_to;
    input block;
    input [6:0] offset;
    input [6:0] target;
    begin
      write_to = block && offset == target;
    end
  endfunction

  reg [IRQ_BITS-1:0] irq_status_reg;
  reg [IRQ_BITS-1:0] irq_enable_reg;
  reg [IRQ_BITS-1:0] irq_set;
  reg irq_reg;
  reg [3:0] coal_clear_reg;
  reg [31:0] time_hi_reg;
  reg [SEC_W-1:0] sec_code_reg[0:3];
  reg [31:0] sync_cfg_reg;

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
    irq_set[IRQ_BJ_JUMP] = bj_irq_jump;
    irq_set[IRQ_BJ_VERIFY_FAILED] = bj_irq_fail;
    irq_set[IRQ_SYNC_CHANGE] = sync_irq;
    irq_set[IRQ_IFM] = ifm_irq;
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

  // sync configuration
  always @(posedge clk) begin
    if (!rst_n) begin
      sync_cfg_reg <= 32'd0;
    end else if (write_to(wr_global, wr_offset, OFF_SYNC_CFG)) begin
      sync_cfg_reg <= reg_wr_data;
    end
  end

  // reading TIME_NOW_LO latches the upper word of the same sample index
  always @(posedge clk) begin
    if (!rst_n) begin
      time_hi_reg <= 32'd0;
    end else if (reg_rd_valid && rd_tag == TAG_GLOBAL && rd_offset == OFF_TIME_LO) begin
      time_hi_reg <= sample_index[63:32];
    end
  end

  // read mux
  reg [31:0] global_data;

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
      OFF_SYNC_CFG: global_data = sync_cfg_reg;
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (reg_rd_valid) begin
      reg_rd_hit  <= mapped(rd_tag, rd_offset);
      reg_rd_data <= rd_tag == TAG_GLOBAL ? global_data : 32'd0;
    end
  end

  assign sync_cfg = sync_cfg_reg;
  assign coal_clear = coal_clear_reg;
  assign irq = irq_reg & rst_n;

endmodule
