module dm_regs_overrun #(
    parameter ENGINES = 4
) (
    input clk,
    input rst_n,

    input      [14:0] reg_wr_addr,
    output            reg_wr_hit,
    input             reg_rd_valid,
    input      [14:0] reg_rd_addr,
    output reg [31:0] reg_rd_data,
    output reg        reg_rd_hit,

    input  [ENGINES-1:0] trk_dump_overrun,
    input  [ENGINES-1:0] trk_evt_overrun,
    output               overrun_counted
);

  // TRK_OVERRUN at 0x10030 in words
  localparam [14:0] REG_ADDR = 15'h400c;

  localparam COUNT_W = 16;
  localparam ONES_W = 4;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  function [ONES_W-1:0] ones;
    input [ENGINES-1:0] bits;
    integer engine;
    begin
      ones = {ONES_W{1'b0}};
      for (engine = 0; engine < ENGINES; engine = engine + 1) begin
        ones = ones + {{(ONES_W - 1) {1'b0}}, bits[engine]};
      end
    end
  endfunction

  function [COUNT_W-1:0] saturating_add;
    input [COUNT_W-1:0] count;
    input [ONES_W-1:0] step;
    reg [COUNT_W:0] sum;
    begin
      sum = {1'b0, count} + {{(COUNT_W + 1 - ONES_W) {1'b0}}, step};
      saturating_add = sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
    end
  endfunction

  // decode
  wire wr_mapped = reg_wr_addr == REG_ADDR;
  wire rd_mapped = reg_rd_addr == REG_ADDR;

  assign reg_wr_hit = wr_mapped;

  // lost record counts
  reg  [COUNT_W-1:0] dump_lost_reg;
  reg  [COUNT_W-1:0] event_lost_reg;
  wire [COUNT_W-1:0] dump_lost_next = saturating_add(dump_lost_reg, ones(trk_dump_overrun));
  wire [COUNT_W-1:0] event_lost_next = saturating_add(event_lost_reg, ones(trk_evt_overrun));

  always @(posedge clk) begin
    if (!rst_n) begin
      dump_lost_reg  <= {COUNT_W{1'b0}};
      event_lost_reg <= {COUNT_W{1'b0}};
    end else begin
      dump_lost_reg  <= dump_lost_next;
      event_lost_reg <= event_lost_next;
    end
  end

  // a loss raises the interrupt only while its count can still move
  assign overrun_counted = (|trk_dump_overrun && dump_lost_reg != COUNT_MAX) ||
      (|trk_evt_overrun && event_lost_reg != COUNT_MAX);

  // read
  always @(posedge clk) begin
    if (reg_rd_valid) begin
      reg_rd_hit  <= rd_mapped;
      reg_rd_data <= rd_mapped ? {event_lost_reg, dump_lost_reg} : 32'd0;
    end
  end

endmodule
