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

    input         sample_valid,
    input  [63:0] sample_index,
    input         sync_slew_valid,
    output        sync_slew_ready,
    input  [ 4:0] sync_slew_channel,
    input  [31:0] sync_slew_chips,
    input  [31:0] trk_stale,

    input  [32*ENGINES-1:0] ch_state,
    input  [64*ENGINES-1:0] ch_late_count,
    input  [   ENGINES-1:0] mode_applied_valid,
    input  [ 5*ENGINES-1:0] mode_applied_channel,
    input  [   ENGINES-1:0] start_late_valid,
    input  [ 5*ENGINES-1:0] start_late_channel,
    input  [   ENGINES-1:0] run_valid,
    input  [ 5*ENGINES-1:0] run_channel,
    input  [   ENGINES-1:0] ev_valid,
    input  [ 5*ENGINES-1:0] ev_channel,
    input  [ 8*ENGINES-1:0] ev_code,
    input  [         511:0] trk_status,
    input  [         511:0] bj_status,
    input  [         511:0] sync_status,
    output [       10239:0] ch_loop_cfg,
    output [         511:0] ch_bj_cfg,
    output [          31:0] ch_bj_enable,
    output [          63:0] ch_pilot_replica,
    output [          63:0] ch_sec_sel,
    output                  start_late_any,
    output                  run_refused_any
);

  `include "dm_defs.vh"

  localparam CHANNELS = 8 * ENGINES;
  localparam CHANNEL_W = ENGINES > 2 ? 5 : ENGINES > 1 ? 4 : 3;
  localparam PAGES = 32;
  // 0x11000 to 0x11fff in words
  localparam [4:0] BLOCK_TAG = 5'b10001;
  localparam [4:0] OFF_CMD = 5'd0;
  localparam [4:0] OFF_LAST = 5'd29;

  // CH_CMD bits
  localparam CMD_BIT_START = 0;
  localparam CMD_BIT_STOP = 1;
  localparam CMD_BIT_SLEW = 2;
  localparam CMD_BIT_APPLY = 3;

  // sample_valid of sample c delayed to cycle t0(c) + 8
  localparam WINDOW_END = 8;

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

  // A START acts on its page only when the engine reports it accepted, in the
  // cycle after the command is on the bus. The shadow set still holds the
  // START's values then, because a later write is performed one cycle after
  // the report at the earliest.
  reg       start_sent_reg;
  reg [4:0] start_sent_channel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_sent_reg <= 1'b0;
    end else begin
      start_sent_reg <= cmd_valid && cmd_op == `DM_CMD_START;
    end
  end

  always @(posedge clk) begin
    start_sent_channel_reg <= cmd_channel;
  end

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
      wire start_taken = start_sent_reg && start_sent_channel_reg == number
          && run_valid[ENGINE] && run_channel[5*ENGINE+:5] == number;
      wire update_late = ev_valid[ENGINE] && ev_channel[5*ENGINE+:5] == number
          && ev_code[8*ENGINE+:8] == `DM_EVT_UPDATE_LATE;
      wire run_refused = ev_valid[ENGINE] && ev_channel[5*ENGINE+:5] == number
          && ev_code[8*ENGINE+:8] == `DM_EVT_RUN_REFUSED;

      dm_regs_page u_page (
          .clk           (clk),
          .rst_n         (rst_n),
          .wr_en         (page_write & selected),
          .wr_offset     (wr_offset),
          .wr_data       (reg_wr_data),
          .start_accepted(start_taken),
          .apply         (cmd_go & selected & cmd_bits[CMD_BIT_APPLY]),
          .rd_offset     (rd_offset),
          .rd_data       (page_rd_data[channel]),
          .engine_state  (ch_state[4*channel+:4]),
          .trk_status    (trk_status[16*channel+:16]),
          .late_count    (ch_late_count[8*channel+:8]),
          .mode_applied  (mode_applied),
          .start_late    (start_late),
          .update_late   (update_late),
          .run_refused   (run_refused),
          .bj_status     (bj_status[16*channel+:16]),
          .sync_status   (sync_status[16*channel+:16]),
          .start_index   (page_start[channel]),
          .code_phase    (page_phase[channel]),
          .carr_phase    (page_carr[channel]),
          .code_rate     (page_code_rate[channel]),
          .carr_rate     (page_carr_rate[channel]),
          .slew          (page_slew[channel]),
          .mode          (page_mode[channel]),
          .loop_cfg      (ch_loop_cfg[320*channel+:320]),
          .bj_cfg        (ch_bj_cfg[16*channel+:16]),
          .bj_enable     (ch_bj_enable[channel]),
          .pilot_replica (ch_pilot_replica[2*channel+:2]),
          .sec_sel       (ch_sec_sel[2*channel+:2])
      );
    end

    if (CHANNELS < PAGES) begin : g_absent
      assign ch_loop_cfg[10239:320*CHANNELS] = {320 * (PAGES - CHANNELS) {1'b0}};
      assign ch_bj_cfg[511:16*CHANNELS] = {16 * (PAGES - CHANNELS) {1'b0}};
      assign ch_bj_enable[31:CHANNELS] = {(PAGES - CHANNELS) {1'b0}};
      assign ch_pilot_replica[63:2*CHANNELS] = {2 * (PAGES - CHANNELS) {1'b0}};
      assign ch_sec_sel[63:2*CHANNELS] = {2 * (PAGES - CHANNELS) {1'b0}};
      wire unused_status = ^{
        trk_status[511:16*CHANNELS], bj_status[511:16*CHANNELS], sync_status[511:16*CHANNELS]
      };
    end
  endgenerate

  wire [ CHANNEL_W-1:0] wr_channel = wr_page[CHANNEL_W-1:0];
  wire [ CHANNEL_W-1:0] rd_channel = rd_page[CHANNEL_W-1:0];
  wire [ CHANNEL_W-1:0] sync_channel = sync_slew_channel[CHANNEL_W-1:0];

  // a sync slew waits for the end of a sample's command window, when every
  // firmware command of that sample has been decoded, and goes out only in a
  // sample without one, so the two never meet on the bus
  reg  [WINDOW_END-1:0] window_age_reg;
  reg                   window_fw_reg;
  reg  [          63:0] window_index_reg;
  reg                   sync_ready_reg;

  // held request
  localparam STATE_SLEW_PENDING = 2;
  reg [CHANNELS-1:0] slew_now_reg;
  reg [CHANNELS-1:0] slew_last_reg;

  wire slew_go = cmd_go & cmd_bits[CMD_BIT_SLEW];
  wire sync_present = sync_slew_channel < CHANNELS;

  // A request that meets its channel stale in dm_trk belongs to a run that an
  // accepted START or STOP has ended, and is discarded in any sample.
  wire sync_void = trk_stale[sync_slew_channel];

  // A firmware SLEW that has not applied yet is not replaced. SLEW_PENDING
  // shows a SLEW only after the engine's commit, so a SLEW of the previous
  // sample also holds the request. One of this sample holds it as a command.
  wire slew_pending = ch_state[4*sync_channel+STATE_SLEW_PENDING];
  wire sync_slew_busy = sync_present & (slew_pending | slew_last_reg[sync_channel]);

  wire window_end = window_age_reg[WINDOW_END-1];
  wire window_fw = window_fw_reg | cmd_go;
  wire sync_take = window_end & sync_slew_valid & (sync_void | (~window_fw & ~sync_slew_busy));
  wire sync_send = sync_take & sync_present & ~sync_void;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_age_reg <= {WINDOW_END{1'b0}};
      window_fw_reg  <= 1'b0;
      sync_ready_reg <= 1'b0;
    end else begin
      window_age_reg <= {window_age_reg[WINDOW_END-2:0], sample_valid};
      window_fw_reg  <= ~sample_valid & window_fw;
      sync_ready_reg <= sync_take;
    end
  end

  always @(posedge clk) begin
    if (sample_valid) begin
      window_index_reg <= sample_index;
    end
  end

  assign sync_slew_ready = sync_ready_reg;

  // firmware slews of this and the previous sample
  always @(posedge clk) begin
    if (!rst_n) begin
      slew_now_reg  <= {CHANNELS{1'b0}};
      slew_last_reg <= {CHANNELS{1'b0}};
    end else if (window_end) begin
      slew_now_reg  <= {CHANNELS{1'b0}};
      slew_last_reg <= slew_now_reg;
      if (slew_go) begin
        slew_last_reg[wr_channel] <= 1'b1;
      end
    end else if (slew_go) begin
      slew_now_reg[wr_channel] <= 1'b1;
    end
  end

  // command bus
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else begin
      cmd_valid <= cmd_go | sync_send;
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
    end else if (sync_send) begin
      cmd_channel <= sync_slew_channel;
      cmd_op <= `DM_CMD_SLEW;
      cmd_index <= window_index_reg;
      cmd_start_index <= page_start[sync_channel];
      cmd_code_phase <= page_phase[sync_channel];
      cmd_carr_phase <= page_carr[sync_channel];
      cmd_code_rate <= page_code_rate[sync_channel];
      cmd_carr_rate <= page_carr_rate[sync_channel];
      cmd_slew <= {sync_slew_chips, 32'd0};
      cmd_mode <= page_mode[sync_channel];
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

  // run-tag refusals of every engine
  reg run_refused_seen;
  integer refusing;
  always @(*) begin
    run_refused_seen = 1'b0;
    for (refusing = 0; refusing < ENGINES; refusing = refusing + 1) begin
      if (ev_valid[refusing] && ev_code[8*refusing+:8] == `DM_EVT_RUN_REFUSED) begin
        run_refused_seen = 1'b1;
      end
    end
  end

  assign run_refused_any = run_refused_seen;

endmodule
