module dm_acq_twiddle #(
    parameter POINTS     = 16384,
    parameter FILL_WIDTH = $clog2(POINTS / 8)
) (
    input                   clk,
    input                   rst_n,
    output                  fill_we_first,
    output                  fill_we_second,
    output [FILL_WIDTH-1:0] fill_addr,
    output [          31:0] fill_data,
    output                  ready
);

  localparam ITERATIONS = 18;
  localparam STEP_WIDTH = 5;
  localparam XY_WIDTH = 21;
  localparam Z_WIDTH = 26;
  localparam TURN_BITS = 24;
  localparam ANGLE_SHIFT = TURN_BITS - $clog2(POINTS);
  localparam signed [XY_WIDTH-1:0] START_X = 21'sd159183;
  localparam integer LAST_STEP_COUNT = ITERATIONS + 1;
  localparam [STEP_WIDTH-1:0] LAST_STEP = LAST_STEP_COUNT[STEP_WIDTH-1:0];
  localparam integer LAST_ENTRY = POINTS / 8 - 1;
  localparam [FILL_WIDTH-1:0] LAST_INDEX = LAST_ENTRY[FILL_WIDTH-1:0];

  // atan(2^-k) in 2^-24 turn
  function [Z_WIDTH-1:0] arctangent;
    input [STEP_WIDTH-1:0] k;
    begin
      case (k)
        5'd0: arctangent = 26'd2097152;
        5'd1: arctangent = 26'd1238021;
        5'd2: arctangent = 26'd654136;
        5'd3: arctangent = 26'd332050;
        5'd4: arctangent = 26'd166669;
        5'd5: arctangent = 26'd83416;
        5'd6: arctangent = 26'd41718;
        5'd7: arctangent = 26'd20860;
        5'd8: arctangent = 26'd10430;
        5'd9: arctangent = 26'd5215;
        5'd10: arctangent = 26'd2608;
        5'd11: arctangent = 26'd1304;
        5'd12: arctangent = 26'd652;
        5'd13: arctangent = 26'd326;
        5'd14: arctangent = 26'd163;
        5'd15: arctangent = 26'd81;
        5'd16: arctangent = 26'd41;
        default: arctangent = 26'd20;
      endcase
    end
  endfunction

  reg                          running_reg;
  reg                          ready_reg;
  reg         [FILL_WIDTH-1:0] index_reg;
  reg         [STEP_WIDTH-1:0] step_reg;
  reg signed  [  XY_WIDTH-1:0] x_reg;
  reg signed  [  XY_WIDTH-1:0] y_reg;
  reg signed  [   Z_WIDTH-1:0] z_reg;
  wire        [STEP_WIDTH-1:0] shift;
  wire signed [  XY_WIDTH-1:0] x_shifted;
  wire signed [  XY_WIDTH-1:0] y_shifted;
  wire signed [   Z_WIDTH-1:0] angle;
  wire                         write;
  wire signed [  XY_WIDTH-1:0] x_rounded;
  wire signed [  XY_WIDTH-1:0] y_rounded;
  wire        [          15:0] cosine;
  wire        [          15:0] sine;
  reg                          we_first_reg;
  reg                          we_second_reg;
  reg         [FILL_WIDTH-1:0] addr_reg;
  reg         [          31:0] data_reg;

  // one rotation step per cycle, step 0 loads the entry's angle
  assign shift     = step_reg - 1'b1;
  assign x_shifted = x_reg >>> shift;
  assign y_shifted = y_reg >>> shift;
  assign angle     = arctangent(shift);
  assign write     = running_reg && (step_reg == LAST_STEP);

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b1;
      ready_reg   <= 1'b0;
      index_reg   <= {FILL_WIDTH{1'b0}};
      step_reg    <= {STEP_WIDTH{1'b0}};
    end else if (running_reg) begin
      if (write) begin
        step_reg  <= {STEP_WIDTH{1'b0}};
        index_reg <= index_reg + 1'b1;
        if (index_reg == LAST_INDEX) begin
          running_reg <= 1'b0;
        end
      end else begin
        step_reg <= step_reg + 1'b1;
      end
    end else begin
      ready_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (step_reg == {STEP_WIDTH{1'b0}}) begin
      x_reg <= START_X;
      y_reg <= {XY_WIDTH{1'b0}};
      z_reg <= $signed({{(Z_WIDTH - FILL_WIDTH) {1'b0}}, index_reg} << ANGLE_SHIFT);
    end else if (!z_reg[Z_WIDTH-1]) begin
      x_reg <= x_reg - y_shifted;
      y_reg <= y_reg + x_shifted;
      z_reg <= z_reg - angle;
    end else begin
      x_reg <= x_reg + y_shifted;
      y_reg <= y_reg - x_shifted;
      z_reg <= z_reg + angle;
    end
  end

  // round to 15 fraction bits and clip to the first octant's range
  assign x_rounded = (x_reg + 21'sd4) >>> 3;
  assign y_rounded = (y_reg + 21'sd4) >>> 3;
  assign cosine = x_rounded[XY_WIDTH-1] ? 16'd0 :
      (x_rounded > 21'sd32767) ? 16'd32767 : x_rounded[15:0];
  assign sine = y_rounded[XY_WIDTH-1] ? 16'd0 :
      (y_rounded > 21'sd32767) ? 16'd32767 : y_rounded[15:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      we_first_reg  <= 1'b0;
      we_second_reg <= 1'b0;
    end else begin
      we_first_reg  <= write;
      we_second_reg <= write && (index_reg[1:0] == 2'd0);
    end
  end

  always @(posedge clk) begin
    addr_reg <= index_reg;
    data_reg <= {cosine, sine};
  end

  assign fill_we_first  = we_first_reg;
  assign fill_we_second = we_second_reg;
  assign fill_addr      = addr_reg;
  assign fill_data      = data_reg;
  assign ready          = ready_reg;

endmodule
