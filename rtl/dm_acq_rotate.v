module dm_acq_rotate #(
    parameter DATA_DELAY = 2,
    parameter SHIFT      = 2
) (
    input         clk,
    input  [ 9:0] angle,
    input  [ 5:0] x,
    input  [ 5:0] y,
    output [15:0] out_re,
    output [15:0] out_im
);

  // the angle leads the data by 3 - DATA_DELAY cycles, and the result
  // follows the angle by six
  localparam signed [18:0] HALF = 19'sd1 <<< (SHIFT - 1);

  reg         [ 9:0] angle_reg;
  reg         [10:0] sine_a_reg;
  reg         [10:0] sine_b_reg;
  reg         [ 1:0] quadrant_reg;
  wire        [10:0] sine_a;
  wire        [10:0] sine_b;
  reg signed  [11:0] cos_reg;
  reg signed  [11:0] sin_reg;
  wire signed [ 5:0] x_aligned;
  wire signed [ 5:0] y_aligned;
  reg signed  [17:0] xc_reg;
  reg signed  [17:0] ys_reg;
  reg signed  [17:0] yc_reg;
  reg signed  [17:0] xs_reg;
  reg signed  [18:0] rot_re_reg;
  reg signed  [18:0] rot_im_reg;
  wire signed [18:0] scaled_re;
  wire signed [18:0] scaled_im;
  reg         [15:0] out_re_reg;
  reg         [15:0] out_im_reg;

  generate
    if (DATA_DELAY == 0) begin : g_direct
      assign x_aligned = x;
      assign y_aligned = y;
    end else begin : g_delay
      reg     [5:0] x_reg[1:DATA_DELAY];
      reg     [5:0] y_reg[1:DATA_DELAY];
      integer       i;

      always @(posedge clk) begin
        x_reg[1] <= x;
        y_reg[1] <= y;
        for (i = 2; i <= DATA_DELAY; i = i + 1) begin
          x_reg[i] <= x_reg[i-1];
          y_reg[i] <= y_reg[i-1];
        end
      end

      assign x_aligned = x_reg[DATA_DELAY];
      assign y_aligned = y_reg[DATA_DELAY];
    end
  endgenerate

  // angle, sine table, quadrant, products, sums
  always @(posedge clk) begin
    angle_reg    <= angle;
    sine_a_reg   <= sine_a;
    sine_b_reg   <= sine_b;
    quadrant_reg <= angle_reg[9:8];
    case (quadrant_reg)
      2'd0: begin
        cos_reg <= {1'b0, sine_b_reg};
        sin_reg <= {1'b0, sine_a_reg};
      end
      2'd1: begin
        cos_reg <= -{1'b0, sine_a_reg};
        sin_reg <= {1'b0, sine_b_reg};
      end
      2'd2: begin
        cos_reg <= -{1'b0, sine_b_reg};
        sin_reg <= -{1'b0, sine_a_reg};
      end
      default: begin
        cos_reg <= {1'b0, sine_a_reg};
        sin_reg <= -{1'b0, sine_b_reg};
      end
    endcase
    xc_reg     <= x_aligned * cos_reg;
    ys_reg     <= y_aligned * sin_reg;
    yc_reg     <= y_aligned * cos_reg;
    xs_reg     <= x_aligned * sin_reg;
    rot_re_reg <= xc_reg + ys_reg;
    rot_im_reg <= yc_reg - xs_reg;
    out_re_reg <= scaled_re[15:0];
    out_im_reg <= scaled_im[15:0];
  end

  dm_acq_sine_rom u_sine_a (
      .index(angle_reg[7:0]),
      .sine (sine_a)
  );

  dm_acq_sine_rom u_sine_b (
      .index(~angle_reg[7:0]),
      .sine (sine_b)
  );

  // divide by 2^SHIFT, round half away from zero
  assign scaled_re = (rot_re_reg + (rot_re_reg[18] ? HALF - 19'sd1 : HALF)) >>> SHIFT;
  assign scaled_im = (rot_im_reg + (rot_im_reg[18] ? HALF - 19'sd1 : HALF)) >>> SHIFT;
  wire unused_scaled = ^{scaled_re[18:16], scaled_im[18:16]};

  assign out_re = out_re_reg;
  assign out_im = out_im_reg;

endmodule
