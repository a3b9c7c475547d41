module dm_fe_dc (
    input            clk,
    input            rst_n,
    input            start,
    input      [3:0] x,
    input            enable,
    input            freeze,
    input      [4:0] shift,
    output reg [5:0] y,
    output reg [5:0] estimate
);

  localparam FRAC_W = 24;
  localparam EST_W = FRAC_W + 6;
  localparam MAX_SHIFT = 5'd24;

  reg signed  [EST_W-1:0] est_reg;
  reg signed  [EST_W-1:0] diff_reg;
  reg signed  [EST_W-1:0] step_reg;
  reg         [      2:0] stage_reg;
  reg         [      4:0] shift_reg;
  reg                     enable_reg;
  reg                     freeze_reg;

  wire signed [      5:0] twice = {x[3], x, 1'b0};
  wire signed [EST_W-1:0] target = {twice, {FRAC_W{1'b0}}};
  wire        [      4:0] shift_used = (shift > MAX_SHIFT) ? MAX_SHIFT : shift;
  wire signed [      5:0] rounded = est_reg[EST_W-1:FRAC_W] + {5'd0, est_reg[FRAC_W-1]};

  // output and difference
  always @(posedge clk) begin
    if (!rst_n) begin
      y <= 6'd0;
      stage_reg <= 3'd0;
      enable_reg <= 1'b0;
      freeze_reg <= 1'b0;
      shift_reg <= 5'd0;
    end else begin
      stage_reg <= {stage_reg[1:0], start};
      if (start) begin
        y <= enable ? twice - estimate : twice;
        enable_reg <= enable;
        freeze_reg <= freeze;
        shift_reg <= shift_used;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      diff_reg <= target - est_reg;
    end
    if (stage_reg[0]) begin
      step_reg <= diff_reg >>> shift_reg;
    end
  end

  // estimate update and rounding
  always @(posedge clk) begin
    if (!rst_n) begin
      est_reg  <= {EST_W{1'b0}};
      estimate <= 6'd0;
    end else begin
      if (stage_reg[1]) begin
        if (!enable_reg) begin
          est_reg <= {EST_W{1'b0}};
        end else if (!freeze_reg) begin
          est_reg <= est_reg + step_reg;
        end
      end
      if (stage_reg[2]) begin
        estimate <= rounded;
      end
    end
  end

endmodule
