module dm_time_mark (
    input             clk,
    input             rst_n,
    input      [63:0] sample_index,
    input      [ 2:0] slot,
    input      [ 1:0] pps_mode,
    input             time_mark_sync,
    output reg        tm_valid,
    output reg [95:0] tm_time,
    output reg [ 7:0] tm_missed
);

  localparam [1:0] MODE_MARK = 2'd3;
  localparam GAP_W = 5;
  localparam [GAP_W-1:0] MIN_GAP = 5'd16;
  localparam [7:0] MISSED_MAX = 8'd255;
  localparam FRAC_ZEROS = 29;

  reg level_reg;
  reg take_reg;
  reg [GAP_W-1:0] gap_reg;

  wire rise = time_mark_sync && !level_reg && (pps_mode == MODE_MARK);
  wire store = rise && (gap_reg == MIN_GAP);
  wire missed = rise && (gap_reg != MIN_GAP);

  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg <= 1'b0;
      take_reg  <= 1'b0;
      gap_reg   <= MIN_GAP;
      tm_valid  <= 1'b0;
      tm_missed <= 8'd0;
    end else begin
      level_reg <= time_mark_sync;
      take_reg  <= store;
      tm_valid  <= take_reg;
      if (store) begin
        gap_reg <= 5'd1;
      end else if (gap_reg != MIN_GAP) begin
        gap_reg <= gap_reg + 1'b1;
      end
      if (missed && tm_missed != MISSED_MAX) begin
        tm_missed <= tm_missed + 1'b1;
      end
    end
  end

  // stamp one cycle after the rise, which is the edge that first saw the pin high
  always @(posedge clk) begin
    if (!rst_n) begin
      tm_time <= 96'd0;
    end else if (take_reg) begin
      tm_time <= {sample_index, slot, {FRAC_ZEROS{1'b0}}};
    end
  end

endmodule
