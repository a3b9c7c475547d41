module dm_ifm_line #(
    parameter STAGES = 1024
) (
    input            clk,
    input            rst_n,
    input            clear,
    input            step,
    input      [2:0] slot,
    input            in_valid,
    input      [5:0] in_i,
    input      [5:0] in_q,
    input            in_hot,
    input            in_overload,
    input      [9:0] pre,
    output           out_valid,
    output     [5:0] out_i,
    output     [5:0] out_q,
    output           out_overload,
    output reg       tap
);

  localparam GROUP_BITS = (STAGES >= 32) ? 5 : $clog2(STAGES);
  localparam GROUP = 1 << GROUP_BITS;
  localparam HIGH_BITS = 10 - GROUP_BITS;
  localparam GROUPS = 1 << HIGH_BITS;
  localparam PAD = 1024;
  localparam DATA_W = 13;
  localparam integer PRE_LIMIT = STAGES - 1;
  localparam [9:0] PRE_MAX = PRE_LIMIT[9:0];

  // stage 1 is the input register, stages 2 to STAGES + 1 the line
  reg [STAGES:0] valid_reg;
  reg [STAGES:0] hot_reg;
  reg [DATA_W-1:0] data_reg[0:STAGES];

  reg [GROUPS-1:0] group_reg;
  wire [9:0] distance;
  reg [PAD-1:0] taps;
  wire [GROUPS-1:0] picked;
  wire [HIGH_BITS-1:0] group_index = distance[9:GROUP_BITS];

  integer s;

  // shift at every step
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_reg <= {(STAGES + 1) {1'b0}};
      hot_reg   <= {(STAGES + 1) {1'b0}};
    end else if (step) begin
      valid_reg <= {valid_reg[STAGES-1:0], in_valid};
      hot_reg   <= {hot_reg[STAGES-1:0], in_valid && in_hot};
    end
  end

  always @(posedge clk) begin
    if (step) begin
      data_reg[0] <= {in_overload, in_i, in_q};
      for (s = 1; s <= STAGES; s = s + 1) begin
        data_reg[s] <= data_reg[s-1];
      end
    end
  end

  assign out_valid = valid_reg[STAGES];
  assign out_overload = data_reg[STAGES][12];
  assign out_i = data_reg[STAGES][11:6];
  assign out_q = data_reg[STAGES][5:0];

  // pre-window tap: entry d is the hot flag of the sample d stages ahead of the last
  always @* begin
    taps = {PAD{1'b0}};
    for (s = 0; s < STAGES; s = s + 1) begin
      taps[s] = hot_reg[STAGES-s];
    end
  end

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [GROUP-1:0] slice = taps[g*GROUP+:GROUP];
      assign picked[g] = slice[distance[GROUP_BITS-1:0]];
    end
  endgenerate

  generate
    if (STAGES >= 1024) begin : g_full
      assign distance = pre;
    end else begin : g_short
      assign distance = (pre > PRE_MAX) ? PRE_MAX : pre;
    end
  endgenerate

  always @(posedge clk) begin
    if (slot == 3'd0) begin
      group_reg <= picked;
    end
    if (slot == 3'd1) begin
      tap <= group_reg[group_index];
    end
  end

endmodule
