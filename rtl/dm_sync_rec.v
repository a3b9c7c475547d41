`include "dm_defs.vh"

module dm_sync_rec #(
    parameter NCH = 32
) (
    input            clk,
    input            rst_n,
    input  [    5:0] slot,
    input  [    5:0] push_mask,
    input            restart,
    input  [    4:0] channel,
    input  [   63:0] first_index,
    input  [    4:0] old_count,
    input  [   63:0] old_index,
    input  [   31:0] old_number,
    input  [    4:0] old_epoch,
    input            old_polarity,
    input  [  127:0] old_symbols,
    input  [    4:0] new_count,
    input  [   63:0] new_index,
    input  [   31:0] new_number,
    input  [    4:0] new_epoch,
    input            new_polarity,
    input  [  127:0] new_symbols,
    input  [    1:0] lost_reason,
    input  [    4:0] lost_errors,
    input  [    4:0] offset,
    input            pilot_polarity,
    input            data_polarity,
    input  [   31:0] chips,
    input            step_dir,
    input            step_back,
    input  [   31:0] step_before,
    input  [   31:0] step_after,
    output [NCH-1:0] lost_sticky,
    output           m_rec_valid,
    input            m_rec_ready,
    output [   63:0] m_rec_data,
    output           m_rec_last
);

  localparam ENTRY_W = 288;
  localparam CH_ADDR_W = (NCH == 8) ? 3 : 5;

  // push slots in queue order
  localparam SLOT_BEFORE = 0;
  localparam SLOT_AFTER = 1;
  localparam SLOT_LOST = 2;
  localparam SLOT_GAINED = 3;
  localparam SLOT_POLARITY = 4;
  localparam SLOT_STEP = 5;

  reg  [      NCH-1:0] lost_pending_reg;
  reg  [      NCH-1:0] lost_sticky_reg;
  reg                  push_valid;
  reg  [  ENTRY_W-1:0] push_data;
  wire                 queue_full;
  wire [CH_ADDR_W-1:0] ch_index = channel[CH_ADDR_W-1:0];
  wire [          7:0] ch_byte = {3'd0, channel};
  wire                 lost_flag = lost_pending_reg[ch_index];
  wire                 dropped = push_valid && queue_full;
  wire                 symbol_push = slot[SLOT_BEFORE] || slot[SLOT_AFTER];

  // record images
  always @* begin
    push_valid = |(slot & push_mask);
    push_data  = {ENTRY_W{1'b0}};
    if (slot[SLOT_BEFORE]) begin
      push_data = {
        old_symbols,
        27'd0,
        old_epoch,
        old_number,
        old_index,
        ch_byte,
        3'd0,
        old_count,
        5'd0,
        lost_flag,
        old_polarity,
        5'd0,
        `DM_REC_SYMBOL
      };
    end else if (slot[SLOT_AFTER]) begin
      push_data = {
        new_symbols,
        27'd0,
        new_epoch,
        new_number,
        new_index,
        ch_byte,
        3'd0,
        new_count,
        5'd0,
        lost_flag,
        new_polarity,
        5'd0,
        `DM_REC_SYMBOL
      };
    end else if (slot[SLOT_LOST]) begin
      push_data = {
        128'd0,
        51'd0,
        lost_errors,
        6'd0,
        lost_reason,
        first_index,
        ch_byte,
        `DM_EVT_SYNC_LOST,
        12'd0,
        `DM_REC_EVENT
      };
    end else if (slot[SLOT_GAINED]) begin
      push_data = {
        128'd0,
        chips,
        22'd0,
        data_polarity,
        pilot_polarity,
        3'd0,
        offset,
        first_index,
        ch_byte,
        `DM_EVT_SYNC_GAINED,
        12'd0,
        `DM_REC_EVENT
      };
    end else if (slot[SLOT_POLARITY]) begin
      push_data = {
        128'd0,
        62'd0,
        pilot_polarity,
        data_polarity,
        first_index,
        ch_byte,
        `DM_EVT_DATA_POLARITY,
        12'd0,
        `DM_REC_EVENT
      };
    end else if (slot[SLOT_STEP]) begin
      push_data = {
        64'd0,
        step_after,
        step_before,
        62'd0,
        step_back,
        step_dir,
        first_index,
        ch_byte,
        `DM_EVT_SYNC_STEP,
        12'd0,
        `DM_REC_EVENT
      };
    end
  end

  // records lost at a full queue
  always @(posedge clk) begin
    if (!rst_n) begin
      lost_pending_reg <= {NCH{1'b0}};
      lost_sticky_reg  <= {NCH{1'b0}};
    end else begin
      if (restart) begin
        lost_sticky_reg[ch_index] <= 1'b0;
      end
      if (dropped) begin
        lost_pending_reg[ch_index] <= 1'b1;
        lost_sticky_reg[ch_index]  <= 1'b1;
      end else if (push_valid && symbol_push) begin
        lost_pending_reg[ch_index] <= 1'b0;
      end
    end
  end

  dm_sync_queue u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (push_valid),
      .push_data  (push_data),
      .full       (queue_full),
      .m_rec_valid(m_rec_valid),
      .m_rec_ready(m_rec_ready),
      .m_rec_data (m_rec_data),
      .m_rec_last (m_rec_last)
  );

  assign lost_sticky = lost_sticky_reg;

endmodule
