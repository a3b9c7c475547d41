module dm_ram_model #(
    parameter WIDTH      = 32,
    parameter DEPTH      = 1024,
    parameter ADDR_WIDTH = 10
) (
    input                   clk,
    input                   en,
    input                   we,
    input  [ADDR_WIDTH-1:0] addr,
    input  [   WIDTH-1:0]   wdata,
    output [   WIDTH-1:0]   rdata
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (en && we) begin
      mem_reg[addr] <= wdata;
    end
    if (en && !we) begin
      rdata_reg <= mem_reg[addr];
    end
  end

  assign rdata = rdata_reg;

endmodule
