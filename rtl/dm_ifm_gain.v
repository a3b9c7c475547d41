module dm_ifm_gain (
    input             clk,
    input             rst_n,
    input             clear,
    input             run,
    input      [ 2:0] slot,
    input             in_valid,
    input             in_blanked,
    input      [15:0] in_i,
    input      [15:0] in_q,
    input      [ 1:0] mode,
    input      [11:0] manual,
    input      [ 5:0] threshold,
    input      [ 4:0] window,
    input      [21:0] target,
    input      [21:0] hysteresis,
    output reg [ 5:0] out_i,
    output reg [ 5:0] out_q,
    output reg        out_saturated,
    output reg [11:0] out_gain
);

  `include "dm_ifm_defs.vh"

  localparam GAIN_W = `DM_IFM_GAIN_W;
  localparam PRODUCT_W = 16 + GAIN_W + 1;
  localparam COUNT_W = 22;
  localparam WIN_W = 20;
  // target plus hysteresis reaches 2^23 - 2, so the signed bounds take 24 bits
  localparam BOUND_W = COUNT_W + 2;
  localparam [4:0] WINDOW_MIN = 5'd4;
  localparam [4:0] WINDOW_MAX = 5'd20;
  localparam [GAIN_W-1:0] GAIN_MAX = 12'd4095;
  localparam [GAIN_W-1:0] GAIN_MIN = 12'd1;
  localparam signed [PRODUCT_W-1:0] HALF = 29'sd32768;
  localparam signed [12:0] OUT_MAX = 13'sd31;
  localparam signed [12:0] OUT_MIN = -13'sd32;

  reg [GAIN_W-1:0] auto_gain_reg;
  reg signed [PRODUCT_W-1:0] product_i_reg;
  reg signed [PRODUCT_W-1:0] product_q_reg;
  reg signed [PRODUCT_W-1:0] rounded_i_reg;
  reg signed [PRODUCT_W-1:0] rounded_q_reg;
  reg big_i_reg;
  reg big_q_reg;
  reg signed [BOUND_W-1:0] lower_reg;
  reg signed [BOUND_W-1:0] upper_reg;

  // window count
  reg [COUNT_W-1:0] acc_reg;
  reg [WIN_W-1:0] samples_reg;
  reg [COUNT_W-1:0] count_reg;
  reg closed_reg;
  reg up_reg;
  reg down_reg;

  reg [GAIN_W-1:0] gain_used;
  reg [WIN_W-1:0] limit;

  wire signed [15:0] value_i = in_i;
  wire signed [15:0] value_q = in_q;
  wire signed [GAIN_W:0] gain_signed = {1'b0, out_gain};
  // the saturation test needs only the bits above the 16 fractional ones
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] shifted_i = rounded_i_reg >>> 16;
  wire signed [PRODUCT_W-1:0] shifted_q = rounded_q_reg >>> 16;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [12:0] whole_i = shifted_i[12:0];
  wire signed [12:0] whole_q = shifted_q[12:0];
  wire [4:0] window_used = (window < WINDOW_MIN) ? WINDOW_MIN :
                           (window > WINDOW_MAX) ? WINDOW_MAX : window;
  wire [5:0] magnitude_i = out_i[5] ? 6'd0 - out_i : out_i;
  wire [5:0] magnitude_q = out_q[5] ? 6'd0 - out_q : out_q;
  wire [COUNT_W-1:0] summed = acc_reg + {{(COUNT_W - 1) {1'b0}}, big_i_reg} +
                              {{(COUNT_W - 1) {1'b0}}, big_q_reg};
  wire [GAIN_W-1:0] gain_step = (auto_gain_reg[GAIN_W-1:4] == 8'd0) ? 12'd1 :
                                {4'd0, auto_gain_reg[GAIN_W-1:4]};
  wire [GAIN_W:0] raised = {1'b0, auto_gain_reg} + {1'b0, gain_step};
  wire [GAIN_W:0] lowered = {1'b0, auto_gain_reg} - {1'b0, gain_step};

  always @* begin
    limit = {WIN_W{1'b1}} >> (WINDOW_MAX - window_used);
    case (mode)
      `DM_IFM_GAIN_MANUAL_MODE: gain_used = manual;
      `DM_IFM_GAIN_AUTO_MODE: gain_used = auto_gain_reg;
      default: gain_used = `DM_IFM_GAIN_UNITY;
    endcase
  end

  // gain, rounding and saturation (slots 0 to 3)
  always @(posedge clk) begin
    if (run && slot == 3'd0) begin
      out_gain  <= gain_used;
      lower_reg <= {2'b00, target} - {2'b00, hysteresis};
      upper_reg <= {2'b00, target} + {2'b00, hysteresis};
    end
    if (run && slot == 3'd1) begin
      product_i_reg <= value_i * gain_signed;
      product_q_reg <= value_q * gain_signed;
    end
    if (run && slot == 3'd2) begin
      rounded_i_reg <= product_i_reg + HALF;
      rounded_q_reg <= product_q_reg + HALF;
    end
    if (run && slot == 3'd3) begin
      out_i <= (whole_i > OUT_MAX) ? OUT_MAX[5:0] : (whole_i < OUT_MIN) ? OUT_MIN[5:0] : whole_i[5:0];
      out_q <= (whole_q > OUT_MAX) ? OUT_MAX[5:0] : (whole_q < OUT_MIN) ? OUT_MIN[5:0] : whole_q[5:0];
      out_saturated <= (whole_i > OUT_MAX) || (whole_i < OUT_MIN) ||
                       (whole_q > OUT_MAX) || (whole_q < OUT_MIN);
    end
    if (run && slot == 3'd4) begin
      big_i_reg <= (magnitude_i >= threshold);
      big_q_reg <= (magnitude_q >= threshold);
    end
  end

  // gain control window (slots 5 and 6)
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      acc_reg <= {COUNT_W{1'b0}};
      samples_reg <= {WIN_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      closed_reg <= 1'b0;
      up_reg <= 1'b0;
      down_reg <= 1'b0;
    end else begin
      if (run && slot == 3'd5) begin
        closed_reg <= 1'b0;
        if (in_valid && !in_blanked) begin
          if (samples_reg >= limit) begin
            count_reg <= summed;
            acc_reg <= {COUNT_W{1'b0}};
            samples_reg <= {WIN_W{1'b0}};
            closed_reg <= 1'b1;
          end else begin
            acc_reg <= summed;
            samples_reg <= samples_reg + 1'b1;
          end
        end
      end
      if (run && slot == 3'd6) begin
        up_reg   <= closed_reg && ($signed({2'b00, count_reg}) < lower_reg);
        down_reg <= closed_reg && ($signed({2'b00, count_reg}) > upper_reg);
      end
    end
  end

  // automatic gain step (slot 7)
  always @(posedge clk) begin
    if (!rst_n) begin
      auto_gain_reg <= `DM_IFM_GAIN_UNITY;
    end else if (run && slot == 3'd7 && in_valid) begin
      if (mode != `DM_IFM_GAIN_AUTO_MODE) begin
        auto_gain_reg <= out_gain;
      end else if (up_reg) begin
        auto_gain_reg <= raised[GAIN_W] ? GAIN_MAX : raised[GAIN_W-1:0];
      end else if (down_reg) begin
        auto_gain_reg <= (lowered[GAIN_W] || lowered[GAIN_W-1:0] < GAIN_MIN) ? GAIN_MIN :
                         lowered[GAIN_W-1:0];
      end
    end
  end

endmodule
