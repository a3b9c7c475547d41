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

  localparam CH_ADDR_W = (NCH == 8) ? 3 : 5;
  localparam SLOTS = 6;
  localparam LAST_WORD = 2'd3;

  // push slots in queue order
  localparam SLOT_BEFORE = 0;
  localparam SLOT_AFTER = 1;
  localparam SLOT_LOST = 2;
  localparam SLOT_GAINED = 3;
  localparam SLOT_POLARITY = 4;
  localparam SLOT_STEP = 5;

  reg  [      NCH-1:0] lost_pending_reg;
  reg  [      NCH-1:0] lost_sticky_reg;
  wire                 queue_full;
  wire [CH_ADDR_W-1:0] ch_index = channel[CH_ADDR_W-1:0];
  wire                 lost_flag = lost_pending_reg[ch_index];
  wire                 push_valid = |(slot & push_mask);
  wire                 dropped = push_valid && queue_full;
  wire                 accepted = push_valid && !queue_full;
  wire                 symbol_push = slot[SLOT_BEFORE] || slot[SLOT_AFTER];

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

  // write sequence
  // A record is accepted in its slot cycle and written word by word after the
  // records before it. Its fields are written before the next beat reloads
  // them, except the channel and the first sample index, which are copied in
  // the first slot cycle.
  reg  [SLOTS-1:0] pending_reg;
  reg  [      1:0] loss_reg;
  reg  [      4:0] record_channel_reg;
  reg  [     63:0] record_index_reg;
  reg  [SLOTS-1:0] current_reg;
  reg  [      1:0] word_reg;
  reg              busy_reg;
  wire [SLOTS-1:0] lowest = pending_reg & (~pending_reg + 1'b1);
  wire             next_record = !busy_reg || word_reg == LAST_WORD;

  always @(posedge clk) begin
    if (slot[SLOT_BEFORE]) begin
      record_channel_reg <= channel;
      record_index_reg   <= first_index;
    end
    if (accepted && slot[SLOT_BEFORE]) begin
      loss_reg[0] <= lost_flag;
    end
    if (accepted && slot[SLOT_AFTER]) begin
      loss_reg[1] <= lost_flag;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {SLOTS{1'b0}};
      current_reg <= {SLOTS{1'b0}};
      word_reg    <= 2'd0;
      busy_reg    <= 1'b0;
    end else begin
      pending_reg <= (pending_reg & ~(next_record ? lowest : {SLOTS{1'b0}})) |
          (accepted ? slot : {SLOTS{1'b0}});
      if (next_record) begin
        busy_reg    <= pending_reg != {SLOTS{1'b0}};
        current_reg <= lowest;
        word_reg    <= 2'd0;
      end else begin
        word_reg <= word_reg + 2'd1;
      end
    end
  end

  // queue words of the current record
  // Word 0 holds the header and the low half of record word 2, word 1 the
  // symbols 8 to 15 or the high half of word 2, word 2 the first sample index
  // and word 3 record word 3. A symbol record keeps its code count in header
  // bits [15:11], which are zero in every record on m_rec.
  wire [ 7:0] ch_byte = {3'd0, record_channel_reg};
  reg  [31:0] header;
  reg  [31:0] low_half;
  reg  [63:0] upper_word;
  reg  [63:0] index_word;
  reg  [63:0] third_word;
  reg  [63:0] write_data;

  always @* begin
    header     = 32'd0;
    low_half   = 32'd0;
    upper_word = 64'd0;
    index_word = record_index_reg;
    third_word = 64'd0;
    if (current_reg[SLOT_BEFORE]) begin
      header = {
        ch_byte, 3'd0, old_count, old_epoch, loss_reg[0], old_polarity, 5'd0, `DM_REC_SYMBOL
      };
      low_half = old_number;
      upper_word = old_symbols[127:64];
      index_word = old_index;
      third_word = old_symbols[63:0];
    end else if (current_reg[SLOT_AFTER]) begin
      header = {
        ch_byte, 3'd0, new_count, new_epoch, loss_reg[1], new_polarity, 5'd0, `DM_REC_SYMBOL
      };
      low_half = new_number;
      upper_word = new_symbols[127:64];
      index_word = new_index;
      third_word = new_symbols[63:0];
    end else if (current_reg[SLOT_LOST]) begin
      header   = {ch_byte, `DM_EVT_SYNC_LOST, 12'd0, `DM_REC_EVENT};
      low_half = {19'd0, lost_errors, 6'd0, lost_reason};
    end else if (current_reg[SLOT_GAINED]) begin
      header     = {ch_byte, `DM_EVT_SYNC_GAINED, 12'd0, `DM_REC_EVENT};
      low_half   = {22'd0, data_polarity, pilot_polarity, 3'd0, offset};
      upper_word = {32'd0, chips};
    end else if (current_reg[SLOT_POLARITY]) begin
      header   = {ch_byte, `DM_EVT_DATA_POLARITY, 12'd0, `DM_REC_EVENT};
      low_half = {30'd0, pilot_polarity, data_polarity};
    end else if (current_reg[SLOT_STEP]) begin
      header     = {ch_byte, `DM_EVT_SYNC_STEP, 12'd0, `DM_REC_EVENT};
      low_half   = {30'd0, step_back, step_dir};
      third_word = {step_after, step_before};
    end

    case (word_reg)
      2'd0: write_data = {low_half, header};
      2'd1: write_data = upper_word;
      2'd2: write_data = index_word;
      default: write_data = third_word;
    endcase
  end

  dm_sync_queue u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .reserve    (accepted),
      .write_valid(busy_reg),
      .write_word (word_reg),
      .write_data (write_data),
      .full       (queue_full),
      .m_rec_valid(m_rec_valid),
      .m_rec_ready(m_rec_ready),
      .m_rec_data (m_rec_data),
      .m_rec_last (m_rec_last)
  );

  assign lost_sticky = lost_sticky_reg;

endmodule
