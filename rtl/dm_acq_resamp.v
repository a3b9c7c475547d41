module dm_acq_resamp (
    input        clk,
    input        rst_n,
    input        step,
    input        restart,
    input  [5:0] in_i,
    input  [5:0] in_q,
    output       out_valid,
    output [5:0] out_i,
    output [5:0] out_q
);

  // 2^32 * 4.096 / 56.25 rounded up, so that 225,000 inputs make exactly
  // 16,384 outputs and 56,250 make 4,096
  localparam [31:0] RATE = 32'd312749975;
  localparam SUM_WIDTH = 10;

  reg  [         31:0] phase_reg;
  reg  [SUM_WIDTH-1:0] sum_i_reg;
  reg  [SUM_WIDTH-1:0] sum_q_reg;
  wire [         32:0] phase_next;
  wire [SUM_WIDTH-1:0] total_i;
  wire [SUM_WIDTH-1:0] total_q;
  reg                  done_reg;
  reg  [SUM_WIDTH-1:0] done_i_reg;
  reg  [SUM_WIDTH-1:0] done_q_reg;
  reg                  out_valid_reg;
  reg  [          5:0] out_i_reg;
  reg  [          5:0] out_q_reg;

  // boxcar over the inputs up to and including the one that carries
  assign phase_next = {1'b0, restart ? 32'd0 : phase_reg} + {1'b0, RATE};
  assign total_i = (restart ? {SUM_WIDTH{1'b0}} : sum_i_reg) + {{(SUM_WIDTH - 6) {in_i[5]}}, in_i};
  assign total_q = (restart ? {SUM_WIDTH{1'b0}} : sum_q_reg) + {{(SUM_WIDTH - 6) {in_q[5]}}, in_q};

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 32'd0;
      sum_i_reg <= {SUM_WIDTH{1'b0}};
      sum_q_reg <= {SUM_WIDTH{1'b0}};
      done_reg  <= 1'b0;
    end else begin
      done_reg <= step && phase_next[32];
      if (step) begin
        phase_reg <= phase_next[31:0];
        sum_i_reg <= phase_next[32] ? {SUM_WIDTH{1'b0}} : total_i;
        sum_q_reg <= phase_next[32] ? {SUM_WIDTH{1'b0}} : total_q;
      end
    end
  end

  always @(posedge clk) begin
    if (step) begin
      done_i_reg <= total_i;
      done_q_reg <= total_q;
    end
  end

  // divide by four, round half away from zero, clip to +-31
  function [5:0] requantize;
    input [SUM_WIDTH-1:0] sum;
    reg [SUM_WIDTH-1:0] biased;
    reg [SUM_WIDTH-1:0] scaled;
    begin
      biased = sum + (sum[SUM_WIDTH-1] ? 10'd1 : 10'd2);
      scaled = {{2{biased[SUM_WIDTH-1]}}, biased[SUM_WIDTH-1:2]};
      if (!scaled[SUM_WIDTH-1] && (scaled[SUM_WIDTH-2:5] != 0)) begin
        requantize = 6'd31;
      end else if (scaled[SUM_WIDTH-1] && (scaled[SUM_WIDTH-2:5] != {(SUM_WIDTH - 6) {1'b1}} ||
                   scaled[4:0] == 5'd0)) begin
        requantize = 6'h21;
      end else begin
        requantize = scaled[5:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= done_reg;
    end
  end

  always @(posedge clk) begin
    if (done_reg) begin
      out_i_reg <= requantize(done_i_reg);
      out_q_reg <= requantize(done_q_reg);
    end
  end

  assign out_valid = out_valid_reg;
  assign out_i     = out_i_reg;
  assign out_q     = out_q_reg;

endmodule
