module dm_corr_acc #(
    parameter ENGINE = 0
) (
    input clk,
    input rst_n,

    input         dump_request,
    input [  2:0] dump_slot,
    input [238:0] dump_header,

    input         acc_valid,
    input [  2:0] acc_channel,
    input         acc_restart,
    input [191:0] acc_products,

    output reg         dump_valid,
    output reg [  4:0] dump_channel,
    output reg [383:0] dump_sums,
    output reg [ 63:0] dump_first_index,
    output reg [ 17:0] dump_length,
    output reg [ 43:0] dump_code_phase,
    output reg [  4:0] dump_epoch,
    output reg [ 15:0] dump_second,
    output reg [  7:0] dump_jumps,
    output reg [  7:0] dump_slews,
    output reg [ 31:0] dump_code_rate,
    output reg [ 31:0] dump_carr_rate,
    output reg [  7:0] dump_flags,
    output reg [  3:0] dump_run
);

  `include "dm_defs.vh"

  localparam CHANNELS = 8;
  localparam SUMS = 12;
  localparam PRODUCT_W = 16;
  localparam ACC_W = `DM_ACC_W;
  localparam [1:0] ENGINE_ID = ENGINE;

  reg [SUMS*ACC_W-1:0] sums_reg[0:CHANNELS-1];

  // dump of the finished sums, before this sample's product lands
  always @(posedge clk) begin
    if (!rst_n) begin
      dump_valid <= 1'b0;
    end else begin
      dump_valid <= dump_request;
    end
  end

  always @(posedge clk) begin
    dump_channel <= {ENGINE_ID, dump_slot};
    dump_sums <= sums_reg[dump_slot];
    {dump_first_index, dump_length, dump_code_phase, dump_epoch, dump_second, dump_jumps,
        dump_slews, dump_code_rate, dump_carr_rate, dump_flags, dump_run} <= dump_header;
  end

  // read, then add and write back
  reg add_valid_reg;
  reg [2:0] add_channel_reg;
  // the accumulator checker reads the restart of each add
  /* verilator lint_off UNUSEDSIGNAL */
  reg add_restart_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SUMS*PRODUCT_W-1:0] add_products_reg;
  reg [SUMS*ACC_W-1:0] add_sums_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      add_valid_reg <= 1'b0;
    end else begin
      add_valid_reg <= acc_valid;
    end
  end

  always @(posedge clk) begin
    add_channel_reg <= acc_channel;
    add_restart_reg <= acc_restart;
    add_products_reg <= acc_products;
    add_sums_reg <= acc_restart ? {SUMS * ACC_W{1'b0}} : sums_reg[acc_channel];
  end

  // a restart clears the sums as they are read, so the add starts from a register
  reg [SUMS*ACC_W-1:0] sums_next;
  reg [ACC_W-1:0] base;
  reg [PRODUCT_W-1:0] product;
  integer k;

  always @(*) begin
    for (k = 0; k < SUMS; k = k + 1) begin
      base = add_sums_reg[k*ACC_W+:ACC_W];
      product = add_products_reg[k*PRODUCT_W+:PRODUCT_W];
      sums_next[k*ACC_W+:ACC_W] = base + {{(ACC_W - PRODUCT_W) {product[PRODUCT_W-1]}}, product};
    end
  end

  always @(posedge clk) begin
    if (add_valid_reg) begin
      sums_reg[add_channel_reg] <= sums_next;
    end
  end

endmodule
