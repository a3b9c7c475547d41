module dm_trk_norm (
    input              clk,
    input              in_valid,
    input      [  5:0] in_mask,
    input              in_top,
    input      [203:0] in_x,
    output reg [107:0] out_n,
    output reg         out_zero
);

  localparam LANES = 6;
  localparam IW = 34;
  localparam OW = 18;
  localparam SW = IW + 16;

  reg        [LANES*IW-1:0] x_reg;
  reg                       top_reg;
  reg        [      IW-1:0] or_reg;
  reg        [LANES*IW-1:0] x2_reg;
  reg                       top2_reg;
  reg        [         5:0] p_reg;
  reg                       zero_reg;

  reg        [      IW-1:0] or_next;
  reg        [         5:0] p_next;
  reg        [LANES*OW-1:0] n_next;
  reg signed [      SW-1:0] wide;
  integer                   lane;
  integer                   bit_index;

  // redundant sign bits of the group
  always @(*) begin
    or_next = {IW{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (in_mask[lane]) begin
        or_next = or_next | (in_x[lane*IW+:IW] ^ {IW{in_x[lane*IW+IW-1]}});
      end
    end
  end

  // leading one
  always @(*) begin
    p_next = 6'd0;
    for (bit_index = 0; bit_index < IW; bit_index = bit_index + 1) begin
      if (or_reg[bit_index]) begin
        p_next = bit_index[5:0];
      end
    end
  end

  // scale to 2^(top - p)
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      wide = {{(SW - IW) {x2_reg[lane*IW+IW-1]}}, x2_reg[lane*IW+:IW]};
      wide = top2_reg ? (wide <<< 15) : (wide <<< 14);
      wide = wide >>> p_reg;
      n_next[lane*OW+:OW] = wide[OW-1:0];
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      x_reg   <= in_x;
      top_reg <= in_top;
      or_reg  <= or_next;
    end
    x2_reg   <= x_reg;
    top2_reg <= top_reg;
    p_reg    <= p_next;
    zero_reg <= ~|or_reg;
    out_n    <= n_next;
    out_zero <= zero_reg;
  end

endmodule
