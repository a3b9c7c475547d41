module dm_acq_fft_bf #(
    parameter LENGTH = 8,
    parameter HALVE  = 0,
    parameter NEGJ   = 0,
    parameter WIDTH  = 16
) (
    input              clk,
    input              rst_n,
    input              run,
    input              in_sync,
    input  [WIDTH-1:0] in_re,
    input  [WIDTH-1:0] in_im,
    output             out_sync,
    output [WIDTH-1:0] out_re,
    output [WIDTH-1:0] out_im
);

  // a halving element keeps the full sum in its delay line and rounds outside
  // the feedback loop, to half even, because the bias of rounding half up
  // builds up to several LSB in the low bins
  localparam POS_WIDTH = $clog2(2 * LENGTH);
  localparam [POS_WIDTH-1:0] HALF = LENGTH[POS_WIDTH-1:0];
  localparam STORE_WIDTH = (HALVE != 0) ? WIDTH + 1 : WIDTH;
  localparam signed [WIDTH:0] LIMIT = (1 << (WIDTH - 1)) - 1;
  localparam [WIDTH-1:0] MAX_VALUE = LIMIT[WIDTH-1:0];
  localparam [WIDTH-1:0] MIN_VALUE = -LIMIT[WIDTH-1:0];

  reg         [    POS_WIDTH-1:0] pos_reg;
  reg                             armed_reg;
  wire        [    POS_WIDTH-1:0] pos_next;
  wire        [    POS_WIDTH-1:0] out_pos;
  wire                            second_half;
  wire                            turn;

  wire        [2*STORE_WIDTH-1:0] stored;
  wire signed [  STORE_WIDTH-1:0] stored_re;
  wire signed [  STORE_WIDTH-1:0] stored_im;
  wire signed [          WIDTH:0] operand_re;
  wire signed [          WIDTH:0] operand_im;
  wire signed [          WIDTH:0] sum_re;
  wire signed [          WIDTH:0] sum_im;
  wire signed [          WIDTH:0] diff_re;
  wire signed [          WIDTH:0] diff_im;
  wire        [  STORE_WIDTH-1:0] sum_re_fit;
  wire        [  STORE_WIDTH-1:0] sum_im_fit;
  wire        [  STORE_WIDTH-1:0] diff_re_fit;
  wire        [  STORE_WIDTH-1:0] diff_im_fit;
  wire        [  STORE_WIDTH-1:0] in_re_fit;
  wire        [  STORE_WIDTH-1:0] in_im_fit;
  wire        [  STORE_WIDTH-1:0] feed_re;
  wire        [  STORE_WIDTH-1:0] feed_im;

  reg                             mid_sync_reg;
  reg                             mid_turn_reg;
  reg         [  STORE_WIDTH-1:0] mid_re_reg;
  reg         [  STORE_WIDTH-1:0] mid_im_reg;
  wire        [        WIDTH-1:0] mid_re;
  wire        [        WIDTH-1:0] mid_im;
  reg                             out_sync_reg;
  reg         [        WIDTH-1:0] out_re_reg;
  reg         [        WIDTH-1:0] out_im_reg;

  // position in the butterfly span
  assign pos_next    = in_sync ? {POS_WIDTH{1'b0}} : pos_reg + 1'b1;
  assign second_half = pos_next[POS_WIDTH-1];
  assign out_pos     = pos_next ^ HALF;

  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg   <= {POS_WIDTH{1'b0}};
      armed_reg <= 1'b0;
    end else begin
      pos_reg <= pos_next;
      if (in_sync) begin
        armed_reg <= 1'b1;
      end else if (out_pos == {POS_WIDTH{1'b0}}) begin
        armed_reg <= 1'b0;
      end
    end
  end

  // butterfly
  assign stored_re = stored[2*STORE_WIDTH-1:STORE_WIDTH];
  assign stored_im = stored[STORE_WIDTH-1:0];
  assign sum_re    = operand_re + {in_re[WIDTH-1], in_re};
  assign sum_im    = operand_im + {in_im[WIDTH-1], in_im};
  assign diff_re   = operand_re - {in_re[WIDTH-1], in_re};
  assign diff_im   = operand_im - {in_im[WIDTH-1], in_im};

  generate
    if (HALVE != 0) begin : g_wide
      assign operand_re = stored_re;
      assign operand_im = stored_im;
      assign sum_re_fit = sum_re;
      assign sum_im_fit = sum_im;
      assign diff_re_fit = diff_re;
      assign diff_im_fit = diff_im;
      assign in_re_fit = {in_re[WIDTH-1], in_re};
      assign in_im_fit = {in_im[WIDTH-1], in_im};
      assign mid_re = mid_re_reg[WIDTH:1] + {{(WIDTH - 1) {1'b0}}, mid_re_reg[0] & mid_re_reg[1]};
      assign mid_im = mid_im_reg[WIDTH:1] + {{(WIDTH - 1) {1'b0}}, mid_im_reg[0] & mid_im_reg[1]};
    end else begin : g_saturate
      assign operand_re = {stored_re[WIDTH-1], stored_re};
      assign operand_im = {stored_im[WIDTH-1], stored_im};
      assign sum_re_fit  = (sum_re > LIMIT) ? MAX_VALUE :
          (sum_re < -LIMIT) ? MIN_VALUE : sum_re[WIDTH-1:0];
      assign sum_im_fit  = (sum_im > LIMIT) ? MAX_VALUE :
          (sum_im < -LIMIT) ? MIN_VALUE : sum_im[WIDTH-1:0];
      assign diff_re_fit = (diff_re > LIMIT) ? MAX_VALUE :
          (diff_re < -LIMIT) ? MIN_VALUE : diff_re[WIDTH-1:0];
      assign diff_im_fit = (diff_im > LIMIT) ? MAX_VALUE :
          (diff_im < -LIMIT) ? MIN_VALUE : diff_im[WIDTH-1:0];
      assign in_re_fit = in_re;
      assign in_im_fit = in_im;
      assign mid_re = mid_re_reg;
      assign mid_im = mid_im_reg;
    end
  endgenerate

  assign feed_re = second_half ? diff_re_fit : in_re_fit;
  assign feed_im = second_half ? diff_im_fit : in_im_fit;

  dm_acq_delay #(
      .WIDTH (2 * STORE_WIDTH),
      .LENGTH(LENGTH)
  ) u_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .run  (run),
      .din  ({feed_re, feed_im}),
      .dout (stored)
  );

  // output, then rounding or the trivial rotation by -j in the last quarter
  generate
    if (NEGJ != 0) begin : g_turn
      assign turn = &out_pos[POS_WIDTH-1:POS_WIDTH-2];
    end else begin : g_straight
      assign turn = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      mid_sync_reg <= 1'b0;
      out_sync_reg <= 1'b0;
    end else begin
      mid_sync_reg <= armed_reg && !in_sync && (out_pos == {POS_WIDTH{1'b0}});
      out_sync_reg <= mid_sync_reg;
    end
  end

  always @(posedge clk) begin
    mid_re_reg   <= second_half ? sum_re_fit : stored_re;
    mid_im_reg   <= second_half ? sum_im_fit : stored_im;
    mid_turn_reg <= turn;
    if (mid_turn_reg) begin
      out_re_reg <= mid_im;
      out_im_reg <= -mid_re;
    end else begin
      out_re_reg <= mid_re;
      out_im_reg <= mid_im;
    end
  end

  assign out_sync = out_sync_reg;
  assign out_re   = out_re_reg;
  assign out_im   = out_im_reg;

endmodule
