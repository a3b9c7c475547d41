module dm_bj_evt (
    input             clk,
    input             rst_n,
    input             push,
    input      [ 7:0] push_code,
    input      [ 4:0] push_channel,
    input      [63:0] push_index,
    input      [ 1:0] push_dir,
    input      [ 7:0] push_jumps,
    input      [ 7:0] push_slews,
    input      [ 5:0] push_early,
    input      [ 5:0] push_late,
    input      [15:0] push_status,
    input      [95:0] push_powers,
    input      [ 4:0] push_shift,
    input      [15:0] push_trk,
    input      [15:0] push_cfg,
    input      [ 1:0] push_replica,
    input      [ 4:0] push_run,
    input      [12:0] push_window,
    input      [17:0] push_length,
    output reg        m_evt_valid,
    input             m_evt_ready,
    output     [63:0] m_evt_data,
    output reg        m_evt_last
);

  `include "dm_defs.vh"

  localparam DEPTH = 8;
  localparam PTR_W = 3;
  localparam COUNT_W = 4;
  localparam LOST_W = 16;
  localparam [LOST_W-1:0] LOST_MAX = 16'hffff;
  localparam [2:0] LAST_BEAT = 3'd7;

  // entry layout, lowest field first
  localparam E_CODE = 0;
  localparam E_CHANNEL = E_CODE + 8;
  localparam E_LOST = E_CHANNEL + 5;
  localparam E_LOST_COUNT = E_LOST + 1;
  localparam E_INDEX = E_LOST_COUNT + LOST_W;
  localparam E_DIR = E_INDEX + 64;
  localparam E_JUMPS = E_DIR + 2;
  localparam E_SLEWS = E_JUMPS + 8;
  localparam E_EARLY = E_SLEWS + 8;
  localparam E_LATE = E_EARLY + 6;
  localparam E_STATUS = E_LATE + 6;
  localparam E_POWERS = E_STATUS + 16;
  localparam E_SHIFT = E_POWERS + 96;
  localparam E_TRK = E_SHIFT + 5;
  localparam E_CFG = E_TRK + 16;
  localparam E_REPLICA = E_CFG + 16;
  localparam E_RUN = E_REPLICA + 2;
  localparam E_WINDOW = E_RUN + 5;
  localparam E_LENGTH = E_WINDOW + 13;
  localparam ENTRY_W = E_LENGTH + 18;

  reg  [ENTRY_W-1:0] fifo                                                 [0:DEPTH-1];
  reg  [COUNT_W-1:0] count_reg;
  reg  [  PTR_W-1:0] head_reg;
  reg  [  PTR_W-1:0] tail_reg;
  reg                lost_flag_reg;
  reg  [ LOST_W-1:0] lost_count_reg;
  reg  [      511:0] record_reg;
  reg  [        2:0] beat_reg;

  wire               full = count_reg == DEPTH;
  wire               write = push & ~full;
  wire               take = ~m_evt_valid & (count_reg != {COUNT_W{1'b0}});
  wire               advance = m_evt_valid & m_evt_ready;

  // fifo
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg      <= {COUNT_W{1'b0}};
      head_reg       <= {PTR_W{1'b0}};
      tail_reg       <= {PTR_W{1'b0}};
      lost_flag_reg  <= 1'b0;
      lost_count_reg <= {LOST_W{1'b0}};
    end else begin
      if (write) begin
        tail_reg      <= tail_reg + 3'd1;
        lost_flag_reg <= 1'b0;
      end
      if (push && full) begin
        lost_flag_reg <= 1'b1;
        if (lost_count_reg != LOST_MAX) begin
          lost_count_reg <= lost_count_reg + 16'd1;
        end
      end
      if (take) begin
        head_reg <= head_reg + 3'd1;
      end
      case ({
        write, take
      })
        2'b10:   count_reg <= count_reg + 4'd1;
        2'b01:   count_reg <= count_reg - 4'd1;
        default: count_reg <= count_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (write) begin
      fifo[tail_reg] <= {
        push_length,
        push_window,
        push_run,
        push_replica,
        push_cfg,
        push_trk,
        push_shift,
        push_powers,
        push_status,
        push_late,
        push_early,
        push_slews,
        push_jumps,
        push_dir,
        push_index,
        lost_count_reg,
        lost_flag_reg,
        push_channel,
        push_code
      };
    end
  end

  // record words
  wire [ENTRY_W-1:0] head = fifo[head_reg];
  wire [63:0] word0 = {
    32'd0, 3'd0, head[E_CHANNEL+:5], head[E_CODE+:8], 6'd0, head[E_LOST], 5'd0, `DM_REC_EVENT
  };
  wire [63:0] word1 = head[E_INDEX+:64];
  wire [63:0] word2 = {
    head[E_STATUS+:16],
    10'd0,
    head[E_LATE+:6],
    2'd0,
    head[E_EARLY+:6],
    head[E_SLEWS+:8],
    head[E_JUMPS+:8],
    6'd0,
    head[E_DIR+:2]
  };
  wire [63:0] word3 = head[E_POWERS+:64];
  wire [63:0] word4 = {head[E_TRK+:16], 11'd0, head[E_SHIFT+:5], head[E_POWERS+64+:32]};
  wire [63:0] word5 = {
    head[E_LENGTH+:18],
    1'b0,
    head[E_WINDOW+:13],
    7'd0,
    head[E_RUN+:5],
    2'd0,
    head[E_REPLICA+:2],
    head[E_CFG+:16]
  };
  wire [63:0] word7 = {48'd0, head[E_LOST_COUNT+:LOST_W]};

  // writer
  always @(posedge clk) begin
    if (!rst_n) begin
      m_evt_valid <= 1'b0;
      m_evt_last  <= 1'b0;
      beat_reg    <= 3'd0;
    end else if (take) begin
      m_evt_valid <= 1'b1;
      m_evt_last  <= 1'b0;
      beat_reg    <= 3'd0;
    end else if (advance) begin
      beat_reg   <= beat_reg + 3'd1;
      m_evt_last <= beat_reg == LAST_BEAT - 3'd1;
      if (beat_reg == LAST_BEAT) begin
        m_evt_valid <= 1'b0;
      end
    end
  end

  // The port is driven from the low word of the record register, which
  // rotates by one word per beat.
  always @(posedge clk) begin
    if (take) begin
      record_reg <= {word7, 64'd0, word5, word4, word3, word2, word1, word0};
    end else if (advance) begin
      record_reg <= {record_reg[63:0], record_reg[511:64]};
    end
  end

  assign m_evt_data = record_reg[63:0];

endmodule
