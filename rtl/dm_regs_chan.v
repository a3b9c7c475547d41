module dm_regs_chan #(
    parameter ENGINES = 4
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

    output reg        cmd_valid,
    output reg [ 4:0] cmd_channel,
    output reg [ 2:0] cmd_op,
    output reg [63:0] cmd_index,
    output reg [63:0] cmd_start_index,
    output reg [64:0] cmd_code_phase,
    output reg [31:0] cmd_carr_phase,
    output reg [31:0] cmd_code_rate,
    output reg [31:0] cmd_carr_rate,
    output reg [63:0] cmd_slew,
    output reg [63:0] cmd_mode,

    input  [32*ENGINES-1:0] ch_state,
    input  [64*ENGINES-1:0] ch_late_count,
    input  [   ENGINES-1:0] mode_applied_valid,
    input  [ 5*ENGINES-1:0] mode_applied_channel,
    input  [   ENGINES-1:0] start_late_valid,
    input  [ 5*ENGINES-1:0] start_late_channel,
    input  [   ENGINES-1:0] ev_valid,
    input  [ 5*ENGINES-1:0] ev_channel,
    input  [ 8*ENGINES-1:0] ev_code,
    input  [         511:0] trk_status,
    output [       10239:0] ch_loop_cfg,
    output [         511:0] ch_bj_cfg,
    output [          31:0] ch_bj_enable,
    output [          63:0] ch_coh_len,
    output [          63:0] ch_sec_sel,

    output start_late_any
);

  `include "dm_defs.vh"

  localparam CHANNELS = 8 * ENGINES;
  localparam CHANNEL_W = ENGINES > 2 ? 5 : ENGINES > 1 ? 4 : 3;
  localparam PAGES = 32;

  // 0x11000 to 0x11fff in words
  localparam [4:0] BLOCK_TAG = 5'b10001;
  localparam [4:0] OFF_CMD = 5'd0;
  localparam [4:0] OFF_LAST = 5'd27;

  // CH_CMD bits
  localparam CMD_BIT_START = 0;
  localparam CMD_BIT_STOP = 1;
  localparam CMD_BIT_SLEW = 2;
  localparam CMD_BIT_APPLY = 3;

  wire       wr_block = reg_wr_addr[14:10] == BLOCK_TAG;
  wire [4:0] wr_page = reg_wr_addr[9:5];
  wire [4:0] wr_offset = reg_wr_addr[4:0];
  wire       wr_mapped = wr_block && wr_offset <= OFF_LAST;
  wire       wr_exists = wr_page < CHANNELS;
  wire       rd_block = reg_rd_addr[14:10] == BLOCK_TAG;
  wire [4:0] rd_page = reg_rd_addr[9:5];
  wire [4:0] rd_offset = reg_rd_addr[4:0];
  wire       rd_mapped = rd_block && rd_offset <= OFF_LAST;

  // command decode
  wire [3:0] cmd_bits = reg_wr_data[3:0];
  wire       cmd_write = reg_wr_valid & wr_mapped & (wr_offset == OFF_CMD);
  wire       cmd_several = (cmd_bits & (cmd_bits - 4'd1)) != 4'd0;
  wire       cmd_go = cmd_write & wr_exists & ~cmd_several & (cmd_bits != 4'd0);
  wire       page_write = reg_wr_valid & wr_mapped & (wr_offset != OFF_CMD) & wr_exists;

  reg  [2:0] op;
  always @* begin
    op = `DM_CMD_MODE;
    if (cmd_bits[CMD_BIT_START]) begin
      op = `DM_CMD_START;
    end else if (cmd_bits[CMD_BIT_STOP]) begin
      op = `DM_CMD_STOP;
    end else if (cmd_bits[CMD_BIT_SLEW]) begin
      op = `DM_CMD_SLEW;
    end
  end

  assign reg_wr_hit   = wr_mapped;
  assign reg_wr_error = cmd_write & cmd_several;

  // pages
  wire [31:0] page_rd_data  [0:CHANNELS-1];
  wire [63:0] page_start    [0:CHANNELS-1];
  wire [64:0] page_phase    [0:CHANNELS-1];
  wire [31:0] page_carr     [0:CHANNELS-1];
  wire [31:0] page_code_rate[0:CHANNELS-1];
  wire [31:0] page_carr_rate[0:CHANNELS-1];
  wire [63:0] page_slew     [0:CHANNELS-1];
  wire [63:0] page_mode     [0:CHANNELS-1];

  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_page
      localparam ENGINE = channel / 8;
      wire [4:0] number = channel;
      wire selected = wr_page == number;
      wire mode_applied = mode_applied_valid[ENGINE] && mode_applied_channel[5*ENGINE+:5] == number;
      wire start_late = start_late_valid[ENGINE] && start_late_channel[5*ENGINE+:5] == number;
      wire update_late = ev_valid[ENGINE] && ev_channel[5*ENGINE+:5] == number
          && ev_code[8*ENGINE+:8] == `DM_EVT_UPDATE_LATE;

      dm_regs_page u_page (
          .clk         (clk),
          .rst_n       (rst_n),
          .wr_en       (page_write & selected),
          .wr_offset   (wr_offset),
          .wr_data     (reg_wr_data),
          .start       (cmd_go & selected & cmd_bits[CMD_BIT_START]),
          .apply       (cmd_go & selected & cmd_bits[CMD_BIT_APPLY]),
          .rd_offset   (rd_offset),
          .rd_data     (page_rd_data[channel]),
          .engine_state(ch_state[4*channel+:4]),
          .trk_status  (trk_status[16*channel+:16]),
          .late_count  (ch_late_count[8*channel+:8]),
          .mode_applied(mode_applied),
          .start_late  (start_late),
          .update_late (update_late),
          .start_index (page_start[channel]),
          .code_phase  (page_phase[channel]),
          .carr_phase  (page_carr[channel]),
          .code_rate   (page_code_rate[channel]),
          .carr_rate   (page_carr_rate[channel]),
          .slew        (page_slew[channel]),
          .mode        (page_mode[channel]),
          .loop_cfg    (ch_loop_cfg[320*channel+:320]),
          .bj_cfg      (ch_bj_cfg[16*channel+:16]),
          .bj_enable   (ch_bj_enable[channel]),
          .coh_len     (ch_coh_len[2*channel+:2]),
          .sec_sel     (ch_sec_sel[2*channel+:2])
      );
    end

    if (CHANNELS < PAGES) begin : g_absent
      assign ch_loop_cfg[10239:320*CHANNELS] = {320 * (PAGES - CHANNELS) {1'b0}};
      assign ch_bj_cfg[511:16*CHANNELS] = {16 * (PAGES - CHANNELS) {1'b0}};
      assign ch_bj_enable[31:CHANNELS] = {(PAGES - CHANNELS) {1'b0}};
      assign ch_coh_len[63:2*CHANNELS] = {2 * (PAGES - CHANNELS) {1'b0}};
      assign ch_sec_sel[63:2*CHANNELS] = {2 * (PAGES - CHANNELS) {1'b0}};
      wire unused_trk_status = ^trk_status[511:16*CHANNELS];
    end
  endgenerate

  wire [CHANNEL_W-1:0] wr_channel = wr_page[CHANNEL_W-1:0];
  wire [CHANNEL_W-1:0] rd_channel = rd_page[CHANNEL_W-1:0];

  // command bus
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else begin
      cmd_valid <= cmd_go;
    end
  end

  always @(posedge clk) begin
    if (cmd_go) begin
      cmd_channel <= wr_page;
      cmd_op <= op;
      cmd_index <= reg_wr_index;
      cmd_start_index <= page_start[wr_channel];
      cmd_code_phase <= page_phase[wr_channel];
      cmd_carr_phase <= page_carr[wr_channel];
      cmd_code_rate <= page_code_rate[wr_channel];
      cmd_carr_rate <= page_carr_rate[wr_channel];
      cmd_slew <= page_slew[wr_channel];
      cmd_mode <= page_mode[wr_channel];
    end
  end

  // read: pages above the build's channels read as zero
  always @(posedge clk) begin
    if (reg_rd_valid) begin
      reg_rd_hit  <= rd_mapped;
      reg_rd_data <= 32'd0;
      if (rd_mapped && rd_page < CHANNELS) begin
        reg_rd_data <= page_rd_data[rd_channel];
      end
    end
  end

  assign start_late_any = |start_late_valid;

endmodule
