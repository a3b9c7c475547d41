module dm_ram_sp #(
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

`ifdef DM_RAM_MACROS
  localparam BITS = WIDTH * DEPTH;

  generate
    if (BITS > 4096) begin : g_macro
      dm_ram_tiles #(
          .WIDTH     (WIDTH),
          .DEPTH     (DEPTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_tiles (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : g_flops
      dm_ram_model #(
          .WIDTH     (WIDTH),
          .DEPTH     (DEPTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_model (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end
  endgenerate
`else
  dm_ram_model #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_model (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );
`endif

endmodule
