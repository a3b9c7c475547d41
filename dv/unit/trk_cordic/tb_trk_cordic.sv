module tb_trk_cordic;
  localparam VECTORS = 4000;
  localparam LATENCY = 18;

  reg clk = 1'b0;
  reg in_valid = 1'b0;
  reg in_linear = 1'b0;
  reg signed [17:0] in_x = 18'sd0;
  reg signed [17:0] in_y = 18'sd0;
  wire [15:0] out_angle;
  wire [17:0] out_mag;
  wire signed [15:0] out_quot;
  integer n;
  integer seed;
  integer magnitude;

  always #1 clk = ~clk;

  dm_trk_cordic u_dut (
      .clk      (clk),
      .in_valid (in_valid),
      .in_linear(in_linear),
      .in_x     (in_x),
      .in_y     (in_y),
      .out_angle(out_angle),
      .out_mag  (out_mag),
      .out_quot (out_quot)
  );

  // one operation at a time, as the sequencer issues them
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (n = 0; n < VECTORS; n = n + 1) begin
      @(negedge clk);
      in_valid  = 1'b1;
      in_linear = n[0];
      if (in_linear) begin
        in_x = $urandom_range(32768, 65535);
        in_y = $signed($urandom_range(0, 2 * in_x)) - in_x;
      end else begin
        magnitude = 1 << $urandom_range(0, 15);
        in_x = $signed($urandom_range(0, 2 * magnitude - 1)) - magnitude;
        in_y = $signed($urandom_range(0, 2 * magnitude - 1)) - magnitude;
        if (n % 97 == 0) in_x = -18'sd32768;
        if (n % 89 == 0) in_y = 18'sd0;
      end
      @(negedge clk);
      in_valid = 1'b0;
      repeat (LATENCY) @(negedge clk);
      $display("%0d %0d %0d %0d %0d %0d", in_linear, in_x, in_y, out_angle, out_mag, out_quot);
    end
    $finish;
  end

endmodule
