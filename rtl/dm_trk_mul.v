module dm_trk_mul (
    input                clk,
    input                in_valid,
    input  signed [17:0] in_a,
    input  signed [17:0] in_b,
    output signed [35:0] out_p
);

  reg signed [17:0] a_reg;
  reg signed [17:0] b_reg;
  reg signed [35:0] p_reg;

  always @(posedge clk) begin
    if (in_valid) begin
      a_reg <= in_a;
      b_reg <= in_b;
    end
    p_reg <= a_reg * b_reg;
  end

  assign out_p = p_reg;

endmodule
