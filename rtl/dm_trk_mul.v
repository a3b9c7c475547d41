module dm_trk_mul (
    input                clk,
    input                in_valid,
    input  signed [17:0] in_a,
    input  signed [17:0] in_b,
    output signed [35:0] out_p
);

  reg signed  [17:0] a_reg;
  reg signed  [17:0] b_reg;
  reg signed  [26:0] high_reg;
  reg signed  [27:0] low_reg;
  reg         [26:0] sum_reg;
  reg         [ 8:0] bottom_reg;

  // b splits into a signed upper and an unsigned lower 9 bits
  wire signed [ 8:0] b_high = b_reg[17:9];
  wire signed [ 9:0] b_low = {1'b0, b_reg[8:0]};

  // The low 9 bits of the product come from the lower partial product alone,
  // so the second stage adds only 27 bits.
  wire        [26:0] low_aligned = {{8{low_reg[27]}}, low_reg[27:9]};

  always @(posedge clk) begin
    if (in_valid) begin
      a_reg <= in_a;
      b_reg <= in_b;
    end
    high_reg   <= a_reg * b_high;
    low_reg    <= a_reg * b_low;
    sum_reg    <= high_reg + low_aligned;
    bottom_reg <= low_reg[8:0];
  end

  assign out_p = {sum_reg, bottom_reg};

endmodule
