module dm_ifm_evt (
    input             clk,
    input             rst_n,
    input      [ 2:0] slot,
    input             changed_valid,
    input      [ 5:0] changed,
    input             enable,
    input      [63:0] index,
    input      [15:0] freq1,
    input      [15:0] ratio1,
    input      [15:0] freq2,
    input      [15:0] ratio2,
    input             latch,
    input             armed,
    output reg        m_evt_valid,
    input             m_evt_ready,
    output reg [63:0] m_evt_data,
    output reg        m_evt_last,
    output reg        irq_event,
    output reg [15:0] lost_count
);

  `include "dm_defs.vh"

  localparam KINDS = 6;
  localparam DEPTH = 4;
  localparam PTR_W = 2;
  localparam COUNT_W = 16;
  localparam [COUNT_W-1:0] COUNT_MAX = 16'hFFFF;
  localparam [2:0] LAST_BEAT = 3'd7;

  // queue entries
  reg [2:0] kind_reg[0:DEPTH-1];
  reg entry_lost_reg[0:DEPTH-1];
  reg [63:0] index_reg[0:DEPTH-1];
  reg [31:0] detail_reg[0:DEPTH-1];
  reg [COUNT_W-1:0] left_out_reg[0:DEPTH-1];
  reg [COUNT_W-1:0] lost_at_reg[0:DEPTH-1];
  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] tail_reg;
  reg [PTR_W:0] used_reg;

  // rate limit
  reg [KINDS-1:0] sent_reg;
  reg [COUNT_W-1:0] suppressed_reg[0:KINDS-1];
  reg lost_pending_reg;

  // writer
  reg [2:0] beat_reg;

  reg [31:0] detail;
  reg [COUNT_W-1:0] suppressed;
  reg [63:0] word;
  reg [2:0] next_beat;

  wire check = changed_valid && (slot >= 3'd1) && (slot <= 3'd6);
  wire [2:0] check_kind = slot - 3'd1;
  wire [KINDS-1:0] kind_hot = check ? (6'b000001 << check_kind) : 6'b000000;
  wire raised = ((kind_hot & changed) != 6'b000000) && enable;
  wire limited = raised && ((kind_hot & sent_reg) != 6'b000000);
  wire advance = !m_evt_valid || m_evt_ready;
  wire finishing = m_evt_valid && (beat_reg == LAST_BEAT);
  wire starting = advance && (!m_evt_valid || finishing) && (used_reg != {(PTR_W + 1) {1'b0}});
  wire continuing = advance && m_evt_valid && !finishing;
  wire pop = continuing && (beat_reg == LAST_BEAT - 3'd1);
  wire room = (used_reg != DEPTH);
  wire push = raised && !limited && room;

  integer k;

  // detail word and left-out count of a kind
  always @* begin
    suppressed = {COUNT_W{1'b0}};
    for (k = 0; k < KINDS; k = k + 1) begin
      if (kind_hot[k]) begin
        suppressed = suppressed_reg[k];
      end
    end
    case (check_kind)
      3'd0, 3'd1: detail = {ratio1, freq1};
      3'd2, 3'd3: detail = {ratio2, freq2};
      default: detail = 32'd0;
    endcase
  end

  // queue
  always @(posedge clk) begin
    if (push) begin
      kind_reg[tail_reg] <= check_kind;
      entry_lost_reg[tail_reg] <= lost_pending_reg;
      index_reg[tail_reg] <= index;
      detail_reg[tail_reg] <= detail;
      left_out_reg[tail_reg] <= suppressed;
      lost_at_reg[tail_reg] <= lost_count;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {PTR_W{1'b0}};
      tail_reg <= {PTR_W{1'b0}};
      used_reg <= {(PTR_W + 1) {1'b0}};
      irq_event <= 1'b0;
      lost_count <= {COUNT_W{1'b0}};
      lost_pending_reg <= 1'b0;
    end else begin
      irq_event <= push;
      if (push) begin
        tail_reg <= tail_reg + 1'b1;
        lost_pending_reg <= 1'b0;
      end
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
      if (push && !pop) begin
        used_reg <= used_reg + 1'b1;
      end else if (pop && !push) begin
        used_reg <= used_reg - 1'b1;
      end
      if (raised && !limited && !room) begin
        lost_pending_reg <= 1'b1;
        if (lost_count != COUNT_MAX) begin
          lost_count <= lost_count + 1'b1;
        end
      end
    end
  end

  // rate limit per kind
  always @(posedge clk) begin
    if (!rst_n) begin
      sent_reg <= {KINDS{1'b0}};
      for (k = 0; k < KINDS; k = k + 1) begin
        suppressed_reg[k] <= {COUNT_W{1'b0}};
      end
    end else begin
      if (!armed || latch) begin
        sent_reg <= {KINDS{1'b0}};
      end
      for (k = 0; k < KINDS; k = k + 1) begin
        if (kind_hot[k] && push) begin
          suppressed_reg[k] <= {COUNT_W{1'b0}};
          if (armed) begin
            sent_reg[k] <= 1'b1;
          end
        end else if (kind_hot[k] && limited && suppressed_reg[k] != COUNT_MAX) begin
          suppressed_reg[k] <= suppressed_reg[k] + 1'b1;
        end
      end
    end
  end

  // writer
  always @* begin
    next_beat = starting ? 3'd0 : beat_reg + 3'd1;
    case (next_beat)
      3'd0: begin
        word = 64'd0;
        word[3:0] = `DM_REC_EVENT;
        word[9] = entry_lost_reg[head_reg];
        case (kind_reg[head_reg])
          3'd0: word[31:16] = {8'd1, `DM_EVT_TONE_DETECTED};
          3'd1: word[31:16] = {8'd1, `DM_EVT_TONE_CLEARED};
          3'd2: word[31:16] = {8'd2, `DM_EVT_TONE_DETECTED};
          3'd3: word[31:16] = {8'd2, `DM_EVT_TONE_CLEARED};
          3'd4: word[31:16] = {8'd0, `DM_EVT_OVERLOAD_START};
          default: word[31:16] = {8'd0, `DM_EVT_OVERLOAD_END};
        endcase
      end
      3'd1: word = index_reg[head_reg];
      3'd2: word = {32'd0, detail_reg[head_reg]};
      3'd3: word = {48'd0, left_out_reg[head_reg]};
      3'd7: word = {48'd0, lost_at_reg[head_reg]};
      default: word = 64'd0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_evt_valid <= 1'b0;
      m_evt_last <= 1'b0;
      beat_reg <= 3'd0;
    end else if (advance) begin
      if (starting || continuing) begin
        m_evt_valid <= 1'b1;
        m_evt_last <= (next_beat == LAST_BEAT);
        beat_reg <= next_beat;
        m_evt_data <= word;
      end else begin
        m_evt_valid <= 1'b0;
        m_evt_last  <= 1'b0;
      end
    end
  end

endmodule
