module dm_rst_sync (
    input  clk,
    input  rst_async_n,
    output rst_n
);

  // assertion and release both pass two flops
  reg meta_reg;
  reg sync_reg;

  always @(posedge clk) begin
    meta_reg <= rst_async_n;
    sync_reg <= meta_reg;
  end

  assign rst_n = sync_reg;

endmodule
