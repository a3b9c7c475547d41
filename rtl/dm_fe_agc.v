module dm_fe_agc (
    input             clk,
    input             rst_n,
    input             start,
    input             restart,
    input             exclude,
    input      [ 3:0] x_i,
    input      [ 3:0] x_q,
    input      [ 4:0] window,
    input      [ 3:0] threshold,
    input      [21:0] target,
    input      [21:0] hysteresis,
    input      [ 5:0] gain_min,
    input      [ 5:0] gain_max,
    input             freeze,
    input             manual,
    input      [ 5:0] manual_gain,
    output reg [ 5:0] gain,
    output reg [21:0] count,
    output reg        window_done
);

  localparam COUNT_W = 22;
  localparam WIN_W = 20;
  // target plus hysteresis reaches 2^23 - 2, so the signed bounds take 24 bits
  localparam BOUND_W = COUNT_W + 2;
  localparam [4:0] WINDOW_MIN = 5'd4;
  localparam [4:0] WINDOW_MAX = 5'd20;
  localparam [5:0] GAIN_RESET = 6'd32;

  reg [COUNT_W-1:0] acc_reg;
  reg [WIN_W-1:0] samples_reg;
  reg signed [BOUND_W-1:0] lower_reg;
  reg signed [BOUND_W-1:0] upper_reg;
  reg [5:0] min_reg;
  reg [5:0] max_reg;
  reg freeze_reg;
  reg up_reg;
  reg down_reg;
  reg decide_reg;

  reg [WIN_W-1:0] limit;
  reg [7:0] stepped;
  reg [7:0] raised;
  reg [5:0] gain_next;

  wire        [          4:0] window_used = (window < WINDOW_MIN) ? WINDOW_MIN :
                                            (window > WINDOW_MAX) ? WINDOW_MAX : window;
  wire [3:0] magnitude_i = x_i[3] ? -x_i : x_i;
  wire [3:0] magnitude_q = x_q[3] ? -x_q : x_q;
  wire big_i = !exclude && (magnitude_i >= threshold);
  wire big_q = !exclude && (magnitude_q >= threshold);
  wire        [  COUNT_W-1:0] summed = acc_reg + {{(COUNT_W - 1) {1'b0}}, big_i} +
                                       {{(COUNT_W - 1) {1'b0}}, big_q};
  wire window_end = (samples_reg >= limit);
  wire signed [BOUND_W-1:0] count_signed = {2'b00, count};

  // window length
  always @* begin
    limit = {WIN_W{1'b1}} >> (WINDOW_MAX - window_used);
  end

  // count over the window
  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg <= {COUNT_W{1'b0}};
      samples_reg <= {WIN_W{1'b0}};
      count <= {COUNT_W{1'b0}};
      window_done <= 1'b0;
    end else begin
      window_done <= 1'b0;
      if (restart) begin
        acc_reg <= {COUNT_W{1'b0}};
        samples_reg <= {WIN_W{1'b0}};
      end else if (start) begin
        if (window_end) begin
          count <= summed;
          acc_reg <= {COUNT_W{1'b0}};
          samples_reg <= {WIN_W{1'b0}};
          window_done <= 1'b1;
        end else begin
          acc_reg <= summed;
          samples_reg <= samples_reg + 1'b1;
        end
      end
    end
  end

  // band and limits of the closing window
  always @(posedge clk) begin
    if (start && window_end) begin
      lower_reg <= {2'b00, target} - {2'b00, hysteresis};
      upper_reg <= {2'b00, target} + {2'b00, hysteresis};
      min_reg <= gain_min;
      max_reg <= gain_max;
      freeze_reg <= freeze;
    end
    if (window_done) begin
      up_reg   <= (count_signed < lower_reg);
      down_reg <= (count_signed > upper_reg);
    end
  end

  // gain step
  always @* begin
    stepped = {2'b0, gain} + {7'd0, up_reg} - {7'd0, down_reg};
    raised = ($signed(stepped) < $signed({2'b0, min_reg})) ? {2'b0, min_reg} : stepped;
    gain_next = gain;
    if (manual) begin
      gain_next = manual_gain;
    end else if (decide_reg && !freeze_reg) begin
      gain_next = ($signed(raised) > $signed({2'b0, max_reg})) ? max_reg : raised[5:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gain <= GAIN_RESET;
      decide_reg <= 1'b0;
    end else begin
      gain <= gain_next;
      decide_reg <= window_done;
    end
  end

endmodule
