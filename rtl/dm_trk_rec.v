module dm_trk_rec (
    input               clk,
    input               rst_n,
    input               load,
    input      [1023:0] words,
    output              busy,
    output reg          m_rec_valid,
    input               m_rec_ready,
    output     [  63:0] m_rec_data,
    output reg          m_rec_last
);

  localparam [3:0] LAST_BEAT = 4'd15;

  reg [1023:0] buffer_reg;
  reg [   3:0] beat_reg;

  wire start = load && !m_rec_valid;
  wire advance = m_rec_valid && m_rec_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_rec_valid <= 1'b0;
      m_rec_last  <= 1'b0;
      beat_reg    <= 4'd0;
    end else if (start) begin
      m_rec_valid <= 1'b1;
      m_rec_last  <= 1'b0;
      beat_reg    <= 4'd0;
    end else if (advance) begin
      beat_reg   <= beat_reg + 4'd1;
      m_rec_last <= beat_reg == LAST_BEAT - 4'd1;
      if (beat_reg == LAST_BEAT) begin
        m_rec_valid <= 1'b0;
      end
    end
  end

  // The port is driven straight from word 0 of the buffer, which rotates by one
  // word per beat, so the data leaves from a register.
  always @(posedge clk) begin
    if (start) begin
      buffer_reg <= words;
    end else if (advance) begin
      buffer_reg <= {buffer_reg[63:0], buffer_reg[1023:64]};
    end
  end

  assign busy       = m_rec_valid;
  assign m_rec_data = buffer_reg[63:0];

endmodule
