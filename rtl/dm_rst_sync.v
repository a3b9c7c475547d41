module dm_rst_sync (
    input  clk,
    input  rst_async_n,
    output rst_n
);

  // the release is synchronized; assertion reaches the core a cycle later,
  // which is fine because every consumer uses it as a synchronous reset
  reg meta_reg;
  reg sync_reg;

  always @(posedge clk) begin
    meta_reg <= rst_async_n;
    sync_reg <= meta_reg & rst_async_n;
  end

  assign rst_n = sync_reg;

endmodule
