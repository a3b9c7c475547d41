`include "dm_defs.vh"

module dm_sync_queue #(
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input         clk,
    input         rst_n,
    input         reserve,
    input         write_valid,
    input  [ 1:0] write_word,
    input  [63:0] write_data,
    output        full,
    output        m_rec_valid,
    input         m_rec_ready,
    output [63:0] m_rec_data,
    output        m_rec_last
);

  localparam WORDS = 4;
  localparam WORD_W = 64;
  localparam LAST_WORD = 2'd3;
  localparam LAST_BEAT = 3'd7;

  reg [ADDR_W-1:0] head_reg;
  reg [ADDR_W-1:0] tail_reg;
  reg [ADDR_W:0] used_reg;
  reg [ADDR_W:0] stored_reg;
  reg [2:0] read_count_reg;
  reg read_pending_reg;
  reg [1:0] read_word_reg;
  reg [WORDS*WORD_W-1:0] entry_reg;
  reg sending_reg;
  reg [2:0] beat_reg;
  reg out_valid_reg;
  reg [WORD_W-1:0] out_data_reg;
  reg out_last_reg;

  // used counts records from their slot cycle until the writer has fetched
  // them, stored only the records whose four words are in the RAM
  wire commit = write_valid && write_word == LAST_WORD;
  wire fetched = read_pending_reg && read_word_reg == LAST_WORD;
  wire read_now = !write_valid && !sending_reg && stored_reg != 0 && read_count_reg != WORDS;
  wire out_fire = out_valid_reg && m_rec_ready;
  wire [WORD_W-1:0] ram_rdata;

  assign full = used_reg == DEPTH;

  dm_ram_sp #(
      .WIDTH     (WORD_W),
      .DEPTH     (DEPTH * WORDS),
      .ADDR_WIDTH(ADDR_W + 2)
  ) u_ram (
      .clk  (clk),
      .en   (write_valid || read_now),
      .we   (write_valid),
      .addr (write_valid ? {tail_reg, write_word} : {head_reg, read_count_reg[1:0]}),
      .wdata(write_data),
      .rdata(ram_rdata)
  );

  // occupancy
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg         <= {ADDR_W{1'b0}};
      tail_reg         <= {ADDR_W{1'b0}};
      used_reg         <= {(ADDR_W + 1) {1'b0}};
      stored_reg       <= {(ADDR_W + 1) {1'b0}};
      read_count_reg   <= 3'd0;
      read_pending_reg <= 1'b0;
    end else begin
      read_pending_reg <= read_now;
      if (commit) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (fetched) begin
        head_reg       <= head_reg + 1'b1;
        read_count_reg <= 3'd0;
      end else if (read_now) begin
        read_count_reg <= read_count_reg + 3'd1;
      end
      used_reg   <= used_reg + {{ADDR_W{1'b0}}, reserve} - {{ADDR_W{1'b0}}, fetched};
      stored_reg <= stored_reg + {{ADDR_W{1'b0}}, commit} - {{ADDR_W{1'b0}}, fetched};
    end
  end

  always @(posedge clk) begin
    if (read_now) begin
      read_word_reg <= read_count_reg[1:0];
    end
    if (read_pending_reg) begin
      entry_reg[read_word_reg*WORD_W+:WORD_W] <= ram_rdata;
    end
  end

  // record words from the queue words
  wire [WORD_W-1:0] word0 = entry_reg[0+:WORD_W];
  wire [WORD_W-1:0] word1 = entry_reg[WORD_W+:WORD_W];
  wire [WORD_W-1:0] word2 = entry_reg[2*WORD_W+:WORD_W];
  wire [WORD_W-1:0] word3 = entry_reg[3*WORD_W+:WORD_W];
  wire              symbol = word0[3:0] == `DM_REC_SYMBOL;

  function [WORD_W-1:0] record_word;
    input [2:0] beat;
    begin
      case (beat)
        3'd0: record_word = {32'd0, word0[31:16], 5'd0, word0[10:0]};
        3'd1: record_word = word2;
        3'd2:
        record_word = symbol ? {27'd0, word0[15:11], word0[63:32]} : {word1[31:0], word0[63:32]};
        3'd3: record_word = word3;
        3'd4: record_word = symbol ? word1 : {WORD_W{1'b0}};
        default: record_word = {WORD_W{1'b0}};
      endcase
    end
  endfunction

  // record writer
  always @(posedge clk) begin
    if (!rst_n) begin
      sending_reg   <= 1'b0;
      beat_reg      <= 3'd0;
      out_valid_reg <= 1'b0;
      out_last_reg  <= 1'b0;
    end else if (fetched) begin
      sending_reg   <= 1'b1;
      beat_reg      <= 3'd0;
      out_valid_reg <= 1'b1;
      out_last_reg  <= 1'b0;
    end else if (out_fire) begin
      if (beat_reg == LAST_BEAT) begin
        sending_reg   <= 1'b0;
        out_valid_reg <= 1'b0;
        out_last_reg  <= 1'b0;
      end else begin
        beat_reg     <= beat_reg + 1'b1;
        out_last_reg <= beat_reg + 1'b1 == LAST_BEAT;
      end
    end
  end

  always @(posedge clk) begin
    if (fetched) begin
      out_data_reg <= {32'd0, word0[31:16], 5'd0, word0[10:0]};
    end else if (out_fire && beat_reg != LAST_BEAT) begin
      out_data_reg <= record_word(beat_reg + 1'b1);
    end
  end

  assign m_rec_valid = out_valid_reg;
  assign m_rec_data  = out_data_reg;
  assign m_rec_last  = out_last_reg;

endmodule
