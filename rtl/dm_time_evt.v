module dm_time_evt (
    input             clk,
    input             rst_n,
    input      [63:0] sample_index,
    input             pps_fired,
    input             pps_skipped,
    input      [31:0] pps_qerr,
    input      [95:0] pps_record_time,
    input      [63:0] pps_record_index,
    input      [ 2:0] pps_record_slot,
    input      [63:0] pps_record_count,
    input             tm_valid,
    input      [95:0] tm_time,
    input             drop_valid,
    input      [63:0] drop_index,
    input      [31:0] drop_number,
    output            pps_queue_empty,
    output reg        m_evt_valid,
    input             m_evt_ready,
    output reg [63:0] m_evt_data,
    output reg        m_evt_last
);

  `include "dm_defs.vh"

  localparam HALF_W = 32;
  localparam WORD_W = 64;
  localparam TIME_W = 96;
  localparam LOST_W = 16;
  localparam LOST_BIT = 9;
  localparam SOURCES = 3;
  localparam DEPTH = 2;
  localparam PTR_W = 1;
  localparam [1:0] COUNT_FULL = 2'd2;
  localparam [LOST_W-1:0] LOST_MAX = {LOST_W{1'b1}};
  localparam [1:0] SOURCE_PPS = 2'd0;
  localparam [1:0] SOURCE_MARK = 2'd1;
  localparam [1:0] SOURCE_DROP = 2'd2;

  // queue control, one per source
  reg [1:0] count_reg[0:SOURCES-1];
  reg [PTR_W-1:0] head_reg[0:SOURCES-1];
  reg [PTR_W-1:0] tail_reg[0:SOURCES-1];
  reg [LOST_W-1:0] lost_reg[0:SOURCES-1];
  reg [SOURCES-1:0] lost_flag_reg;

  // queue entries
  reg pps_fired_reg[0:DEPTH-1];
  reg [WORD_W-1:0] pps_index_reg[0:DEPTH-1];
  reg [TIME_W-1:0] pps_time_reg[0:DEPTH-1];
  reg [HALF_W-1:0] pps_qerr_reg[0:DEPTH-1];
  reg [2:0] pps_slot_reg[0:DEPTH-1];
  reg [WORD_W-1:0] pps_count_reg[0:DEPTH-1];
  reg pps_lost_flag_reg[0:DEPTH-1];
  reg [LOST_W-1:0] pps_lost_reg[0:DEPTH-1];
  reg [TIME_W-1:0] mark_time_reg[0:DEPTH-1];
  reg mark_lost_flag_reg[0:DEPTH-1];
  reg [LOST_W-1:0] mark_lost_reg[0:DEPTH-1];
  reg [WORD_W-1:0] drop_index_reg[0:DEPTH-1];
  reg [HALF_W-1:0] drop_number_reg[0:DEPTH-1];
  reg drop_lost_flag_reg[0:DEPTH-1];
  reg [LOST_W-1:0] drop_lost_reg[0:DEPTH-1];

  // record writer
  reg sending_reg;
  reg [1:0] source_reg;
  reg [1:0] last_reg;
  reg [2:0] beat_reg;

  reg [SOURCES-1:0] waiting;
  reg [SOURCES-1:0] full;
  reg [SOURCES-1:0] pop;
  reg [1:0] chosen;
  reg [WORD_W-1:0] pps_word;
  reg [WORD_W-1:0] mark_word;
  reg [WORD_W-1:0] drop_word;
  reg [WORD_W-1:0] word;

  integer s;

  wire [SOURCES-1:0] pulse = {drop_valid, tm_valid, pps_fired || pps_skipped};
  // room is judged on the count alone, which keeps m_evt_ready off the write enables
  wire [SOURCES-1:0] push = pulse & ~full;
  wire advance = !m_evt_valid || m_evt_ready;
  wire begin_record = advance && !sending_reg && (waiting != {SOURCES{1'b0}});
  wire load = begin_record || (advance && sending_reg);
  wire [1:0] source = sending_reg ? source_reg : chosen;
  wire [2:0] beat = sending_reg ? beat_reg : 3'd0;
  wire finish_record = load && (beat == 3'd7);
  wire [PTR_W-1:0] pps_head = head_reg[SOURCE_PPS];
  wire [PTR_W-1:0] mark_head = head_reg[SOURCE_MARK];
  wire [PTR_W-1:0] drop_head = head_reg[SOURCE_DROP];
  wire [PTR_W-1:0] pps_tail = tail_reg[SOURCE_PPS];
  wire [PTR_W-1:0] mark_tail = tail_reg[SOURCE_MARK];
  wire [PTR_W-1:0] drop_tail = tail_reg[SOURCE_DROP];

  always @* begin
    for (s = 0; s < SOURCES; s = s + 1) begin
      waiting[s] = (count_reg[s] != 2'd0);
      full[s] = (count_reg[s] == COUNT_FULL);
      pop[s] = finish_record && (source == s[1:0]);
    end
  end

  // round robin, starting after the source served last
  always @* begin
    case (last_reg)
      SOURCE_PPS: begin
        if (waiting[SOURCE_MARK]) chosen = SOURCE_MARK;
        else if (waiting[SOURCE_DROP]) chosen = SOURCE_DROP;
        else chosen = SOURCE_PPS;
      end
      SOURCE_MARK: begin
        if (waiting[SOURCE_DROP]) chosen = SOURCE_DROP;
        else if (waiting[SOURCE_PPS]) chosen = SOURCE_PPS;
        else chosen = SOURCE_MARK;
      end
      default: begin
        if (waiting[SOURCE_PPS]) chosen = SOURCE_PPS;
        else if (waiting[SOURCE_MARK]) chosen = SOURCE_MARK;
        else chosen = SOURCE_DROP;
      end
    endcase
  end

  // queue control and lost counts
  always @(posedge clk) begin
    if (!rst_n) begin
      lost_flag_reg <= {SOURCES{1'b0}};
      for (s = 0; s < SOURCES; s = s + 1) begin
        count_reg[s] <= 2'd0;
        head_reg[s]  <= {PTR_W{1'b0}};
        tail_reg[s]  <= {PTR_W{1'b0}};
        lost_reg[s]  <= {LOST_W{1'b0}};
      end
    end else begin
      for (s = 0; s < SOURCES; s = s + 1) begin
        if (push[s]) begin
          tail_reg[s] <= tail_reg[s] + 1'b1;
          lost_flag_reg[s] <= 1'b0;
        end else if (pulse[s]) begin
          lost_flag_reg[s] <= 1'b1;
          if (lost_reg[s] != LOST_MAX) begin
            lost_reg[s] <= lost_reg[s] + 1'b1;
          end
        end
        if (pop[s]) begin
          head_reg[s] <= head_reg[s] + 1'b1;
        end
        if (push[s] && !pop[s]) begin
          count_reg[s] <= count_reg[s] + 2'd1;
        end else if (pop[s] && !push[s]) begin
          count_reg[s] <= count_reg[s] - 2'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (push[SOURCE_PPS]) begin
      pps_fired_reg[pps_tail] <= pps_fired;
      pps_index_reg[pps_tail] <= pps_fired ? pps_record_index : sample_index;
      pps_time_reg[pps_tail] <= pps_record_time;
      pps_qerr_reg[pps_tail] <= pps_fired ? pps_qerr : {HALF_W{1'b0}};
      pps_slot_reg[pps_tail] <= pps_fired ? pps_record_slot : 3'd0;
      pps_count_reg[pps_tail] <= pps_record_count;
      pps_lost_flag_reg[pps_tail] <= lost_flag_reg[SOURCE_PPS];
      pps_lost_reg[pps_tail] <= lost_reg[SOURCE_PPS];
    end
    if (push[SOURCE_MARK]) begin
      mark_time_reg[mark_tail] <= tm_time;
      mark_lost_flag_reg[mark_tail] <= lost_flag_reg[SOURCE_MARK];
      mark_lost_reg[mark_tail] <= lost_reg[SOURCE_MARK];
    end
    if (push[SOURCE_DROP]) begin
      drop_index_reg[drop_tail] <= drop_index;
      drop_number_reg[drop_tail] <= drop_number;
      drop_lost_flag_reg[drop_tail] <= lost_flag_reg[SOURCE_DROP];
      drop_lost_reg[drop_tail] <= lost_reg[SOURCE_DROP];
    end
  end

  // record words of each queue head
  always @* begin
    pps_word = {WORD_W{1'b0}};
    case (beat)
      3'd0: begin
        pps_word[3:0] = `DM_REC_EVENT;
        pps_word[LOST_BIT] = pps_lost_flag_reg[pps_head];
        pps_word[23:16] = pps_fired_reg[pps_head] ? `DM_EVT_PPS_FIRED : `DM_EVT_PPS_SKIPPED;
      end
      3'd1: pps_word = pps_index_reg[pps_head];
      3'd2: pps_word = pps_time_reg[pps_head][TIME_W-1:HALF_W];
      3'd3: pps_word = {pps_qerr_reg[pps_head], pps_time_reg[pps_head][HALF_W-1:0]};
      3'd4: begin
        if (pps_fired_reg[pps_head]) pps_word[2:0] = pps_slot_reg[pps_head];
        else pps_word = pps_count_reg[pps_head];
      end
      3'd7: pps_word[LOST_W-1:0] = pps_lost_reg[pps_head];
      default: pps_word = {WORD_W{1'b0}};
    endcase
  end

  always @* begin
    mark_word = {WORD_W{1'b0}};
    case (beat)
      3'd0: begin
        mark_word[3:0] = `DM_REC_EVENT;
        mark_word[LOST_BIT] = mark_lost_flag_reg[mark_head];
        mark_word[23:16] = `DM_EVT_TIME_MARK;
      end
      3'd1: mark_word = mark_time_reg[mark_head][TIME_W-1:HALF_W];
      3'd2: mark_word = mark_time_reg[mark_head][TIME_W-1:HALF_W];
      3'd3: mark_word[HALF_W-1:0] = mark_time_reg[mark_head][HALF_W-1:0];
      3'd7: mark_word[LOST_W-1:0] = mark_lost_reg[mark_head];
      default: mark_word = {WORD_W{1'b0}};
    endcase
  end

  always @* begin
    drop_word = {WORD_W{1'b0}};
    case (beat)
      3'd0: begin
        drop_word[3:0] = `DM_REC_EVENT;
        drop_word[LOST_BIT] = drop_lost_flag_reg[drop_head];
        drop_word[23:16] = `DM_EVT_EPOCH_DROPPED;
      end
      3'd1: drop_word = drop_index_reg[drop_head];
      3'd2: drop_word[HALF_W-1:0] = drop_number_reg[drop_head];
      3'd7: drop_word[LOST_W-1:0] = drop_lost_reg[drop_head];
      default: drop_word = {WORD_W{1'b0}};
    endcase
  end

  always @* begin
    case (source)
      SOURCE_PPS: word = pps_word;
      SOURCE_MARK: word = mark_word;
      default: word = drop_word;
    endcase
  end

  // record writer
  always @(posedge clk) begin
    if (!rst_n) begin
      sending_reg <= 1'b0;
      source_reg <= SOURCE_PPS;
      last_reg <= SOURCE_DROP;
      beat_reg <= 3'd0;
      m_evt_valid <= 1'b0;
      m_evt_last <= 1'b0;
    end else begin
      if (m_evt_valid && m_evt_ready) begin
        m_evt_valid <= 1'b0;
      end
      if (begin_record) begin
        last_reg <= chosen;
      end
      if (load) begin
        m_evt_valid <= 1'b1;
        m_evt_last <= (beat == 3'd7);
        source_reg <= source;
        beat_reg <= beat + 1'b1;
        sending_reg <= (beat != 3'd7);
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      m_evt_data <= word;
    end
  end

  assign pps_queue_empty = !waiting[SOURCE_PPS];

endmodule
