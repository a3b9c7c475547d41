module dm_sync_queue #(
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input          clk,
    input          rst_n,
    input          push_valid,
    input  [287:0] push_data,
    output         full,
    output         m_rec_valid,
    input          m_rec_ready,
    output [ 63:0] m_rec_data,
    output         m_rec_last
);

  localparam ENTRY_W = 288;
  localparam HEADER_W = 32;
  localparam BEAT_W = 64;
  localparam LAST_BEAT = 3'd7;

  reg [ADDR_W-1:0] head_reg;
  reg [ADDR_W-1:0] tail_reg;
  reg [ADDR_W:0] used_reg;
  reg read_pending_reg;
  reg entry_valid_reg;
  reg [ENTRY_W-1:0] entry_reg;
  reg [2:0] beat_reg;
  reg out_valid_reg;
  reg [BEAT_W-1:0] out_data_reg;
  reg out_last_reg;

  wire write_now = push_valid && !full;
  wire read_now = !write_now && !read_pending_reg && !entry_valid_reg && used_reg != 0;
  wire out_fire = out_valid_reg && m_rec_ready;
  wire [ENTRY_W-1:0] ram_rdata;

  assign full = used_reg == DEPTH;

  dm_ram_sp #(
      .WIDTH     (ENTRY_W),
      .DEPTH     (DEPTH),
      .ADDR_WIDTH(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (write_now || read_now),
      .we   (write_now),
      .addr (write_now ? tail_reg : head_reg),
      .wdata(push_data),
      .rdata(ram_rdata)
  );

  // occupancy
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg         <= {ADDR_W{1'b0}};
      tail_reg         <= {ADDR_W{1'b0}};
      used_reg         <= {(ADDR_W + 1) {1'b0}};
      read_pending_reg <= 1'b0;
    end else begin
      read_pending_reg <= read_now;
      if (write_now) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (read_now) begin
        head_reg <= head_reg + 1'b1;
      end
      used_reg <= used_reg + {{ADDR_W{1'b0}}, write_now} - {{ADDR_W{1'b0}}, read_now};
    end
  end

  // record words
  function [BEAT_W-1:0] record_word;
    input [ENTRY_W-1:0] entry;
    input [2:0] beat;
    begin
      case (beat)
        3'd0: record_word = {{(BEAT_W - HEADER_W) {1'b0}}, entry[HEADER_W-1:0]};
        3'd1: record_word = entry[HEADER_W+:BEAT_W];
        3'd2: record_word = entry[HEADER_W+BEAT_W+:BEAT_W];
        3'd3: record_word = entry[HEADER_W+2*BEAT_W+:BEAT_W];
        3'd4: record_word = entry[HEADER_W+3*BEAT_W+:BEAT_W];
        default: record_word = {BEAT_W{1'b0}};
      endcase
    end
  endfunction

  // record writer
  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= 1'b0;
      beat_reg        <= 3'd0;
      out_valid_reg   <= 1'b0;
      out_last_reg    <= 1'b0;
    end else if (read_pending_reg) begin
      entry_valid_reg <= 1'b1;
      beat_reg        <= 3'd0;
      out_valid_reg   <= 1'b1;
      out_last_reg    <= 1'b0;
    end else if (out_fire) begin
      if (beat_reg == LAST_BEAT) begin
        entry_valid_reg <= 1'b0;
        out_valid_reg   <= 1'b0;
        out_last_reg    <= 1'b0;
      end else begin
        beat_reg     <= beat_reg + 1'b1;
        out_last_reg <= beat_reg + 1'b1 == LAST_BEAT;
      end
    end
  end

  always @(posedge clk) begin
    if (read_pending_reg) begin
      entry_reg    <= ram_rdata;
      out_data_reg <= record_word(ram_rdata, 3'd0);
    end else if (out_fire && beat_reg != LAST_BEAT) begin
      out_data_reg <= record_word(entry_reg, beat_reg + 1'b1);
    end
  end

  assign m_rec_valid = out_valid_reg;
  assign m_rec_data  = out_data_reg;
  assign m_rec_last  = out_last_reg;

endmodule
