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
    input             tm_valid,
    input      [95:0] tm_time,
    output reg        m_evt_valid,
    input             m_evt_ready,
    output reg [63:0] m_evt_data,
    output reg        m_evt_last
);

  `include "dm_defs.vh"

  localparam HALF_W = 32;
  localparam WORD_W = 64;
  localparam TIME_W = 96;
  localparam SOURCE_PPS = 1'b0;
  localparam SOURCE_MARK = 1'b1;

  // holding registers
  reg pps_full_reg;
  reg [7:0] pps_code_reg;
  reg [WORD_W-1:0] pps_index_reg;
  reg [TIME_W-1:0] pps_time_reg;
  reg [HALF_W-1:0] pps_qerr_reg;
  reg [2:0] pps_slot_reg;
  reg mark_full_reg;
  reg [TIME_W-1:0] mark_time_reg;

  // record writer
  reg sending_reg;
  reg source_reg;
  reg [2:0] beat_reg;

  reg source;
  reg [2:0] beat;
  reg [WORD_W-1:0] word;

  wire advance = !m_evt_valid || m_evt_ready;
  wire begin_record = advance && !sending_reg && (pps_full_reg || mark_full_reg);
  wire load = advance && (sending_reg || begin_record);
  wire release_pps = load && (beat == 3'd7) && (source == SOURCE_PPS);
  wire release_mark = load && (beat == 3'd7) && (source == SOURCE_MARK);

  always @* begin
    source = sending_reg ? source_reg : (pps_full_reg ? SOURCE_PPS : SOURCE_MARK);
    beat   = sending_reg ? beat_reg : 3'd0;
  end

  // holding registers
  always @(posedge clk) begin
    if (!rst_n) begin
      pps_full_reg  <= 1'b0;
      mark_full_reg <= 1'b0;
    end else begin
      if (release_pps) begin
        pps_full_reg <= 1'b0;
      end
      if ((pps_fired || pps_skipped) && (!pps_full_reg || release_pps)) begin
        pps_full_reg <= 1'b1;
      end
      if (release_mark) begin
        mark_full_reg <= 1'b0;
      end
      if (tm_valid && (!mark_full_reg || release_mark)) begin
        mark_full_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if ((pps_fired || pps_skipped) && (!pps_full_reg || release_pps)) begin
      pps_code_reg  <= pps_fired ? `DM_EVT_PPS_FIRED : `DM_EVT_PPS_SKIPPED;
      pps_index_reg <= pps_fired ? pps_record_index : sample_index;
      pps_time_reg  <= pps_record_time;
      pps_qerr_reg  <= pps_fired ? pps_qerr : {HALF_W{1'b0}};
      pps_slot_reg  <= pps_fired ? pps_record_slot : 3'd0;
    end
    if (tm_valid && (!mark_full_reg || release_mark)) begin
      mark_time_reg <= tm_time;
    end
  end

  // record words
  always @* begin
    word = {WORD_W{1'b0}};
    if (source == SOURCE_PPS) begin
      case (beat)
        3'd0: begin
          word[3:0]   = `DM_REC_EVENT;
          word[23:16] = pps_code_reg;
        end
        3'd1: word = pps_index_reg;
        3'd2: word = pps_time_reg[TIME_W-1:HALF_W];
        3'd3: word = {pps_qerr_reg, pps_time_reg[HALF_W-1:0]};
        3'd4: word[2:0] = pps_slot_reg;
        default: word = {WORD_W{1'b0}};
      endcase
    end else begin
      case (beat)
        3'd0: begin
          word[3:0]   = `DM_REC_EVENT;
          word[23:16] = `DM_EVT_TIME_MARK;
        end
        3'd1: word = mark_time_reg[TIME_W-1:HALF_W];
        3'd2: word = mark_time_reg[TIME_W-1:HALF_W];
        3'd3: word[HALF_W-1:0] = mark_time_reg[HALF_W-1:0];
        default: word = {WORD_W{1'b0}};
      endcase
    end
  end

  // record writer
  always @(posedge clk) begin
    if (!rst_n) begin
      sending_reg <= 1'b0;
      source_reg <= SOURCE_PPS;
      beat_reg <= 3'd0;
      m_evt_valid <= 1'b0;
      m_evt_last <= 1'b0;
    end else begin
      if (m_evt_valid && m_evt_ready) begin
        m_evt_valid <= 1'b0;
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

endmodule
