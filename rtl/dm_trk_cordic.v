module dm_trk_cordic (
    input                    clk,
    input                    in_valid,
    input                    in_linear,
    input  signed     [17:0] in_x,
    input  signed     [17:0] in_y,
    output reg        [15:0] out_angle,
    output reg        [17:0] out_mag,
    output reg signed [15:0] out_quot
);

  localparam ITER = 16;
  localparam XW = 20;
  localparam ZW = 24;
  localparam signed [ZW-1:0] HALF_CYCLE = 24'sd524288;
  localparam signed [ZW-1:0] QUOT_MAX = 24'sd32767;

  function signed [ZW-1:0] atan_step;
    input integer i;
    begin
      case (i)
        0: atan_step = 24'sd131072;
        1: atan_step = 24'sd77376;
        2: atan_step = 24'sd40884;
        3: atan_step = 24'sd20753;
        4: atan_step = 24'sd10417;
        5: atan_step = 24'sd5213;
        6: atan_step = 24'sd2607;
        7: atan_step = 24'sd1304;
        8: atan_step = 24'sd652;
        9: atan_step = 24'sd326;
        10: atan_step = 24'sd163;
        11: atan_step = 24'sd81;
        12: atan_step = 24'sd41;
        13: atan_step = 24'sd20;
        14: atan_step = 24'sd10;
        default: atan_step = 24'sd5;
      endcase
    end
  endfunction

  reg signed  [XW-1:0] x_reg                                        [0:ITER];
  reg signed  [XW-1:0] y_reg                                        [0:ITER];
  reg signed  [ZW-1:0] z_reg                                        [0:ITER];
  reg                  linear_reg                                   [0:ITER];

  wire signed [XW-1:0] x_in = {{(XW - 20) {in_x[17]}}, in_x, 2'b00};
  wire signed [XW-1:0] y_in = {{(XW - 20) {in_y[17]}}, in_y, 2'b00};

  // quadrant correction
  always @(posedge clk) begin
    if (in_valid) begin
      linear_reg[0] <= in_linear;
      if (!in_linear && in_x[17]) begin
        x_reg[0] <= -x_in;
        y_reg[0] <= -y_in;
        z_reg[0] <= in_y[17] ? -HALF_CYCLE : HALF_CYCLE;
      end else begin
        x_reg[0] <= x_in;
        y_reg[0] <= y_in;
        z_reg[0] <= {ZW{1'b0}};
      end
    end
  end

  // iterations
  genvar stage;
  generate
    for (stage = 0; stage < ITER; stage = stage + 1) begin : g_iter
      wire signed [XW-1:0] x_shift = x_reg[stage] >>> stage;
      wire signed [XW-1:0] y_shift = y_reg[stage] >>> stage;
      wire signed [ZW-1:0] z_step = linear_reg[stage] ? (24'sd32768 >>> stage) : atan_step(stage);
      wire up = ~y_reg[stage][XW-1];

      always @(posedge clk) begin
        linear_reg[stage+1] <= linear_reg[stage];
        if (linear_reg[stage]) begin
          x_reg[stage+1] <= x_reg[stage];
        end else begin
          x_reg[stage+1] <= up ? x_reg[stage] + y_shift : x_reg[stage] - y_shift;
        end
        y_reg[stage+1] <= up ? y_reg[stage] - x_shift : y_reg[stage] + x_shift;
        z_reg[stage+1] <= up ? z_reg[stage] + z_step : z_reg[stage] - z_step;
      end
    end
  endgenerate

  // results
  always @(posedge clk) begin
    out_angle <= z_reg[ITER][19:4];
    out_mag   <= x_reg[ITER][19:2];
    if (z_reg[ITER] > QUOT_MAX) begin
      out_quot <= QUOT_MAX[15:0];
    end else if (z_reg[ITER] < -QUOT_MAX) begin
      out_quot <= -QUOT_MAX[15:0];
    end else begin
      out_quot <= z_reg[ITER][15:0];
    end
  end

endmodule
