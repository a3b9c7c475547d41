module dm_acq_pulse_delay #(
    parameter LENGTH = 1
) (
    input  clk,
    input  rst_n,
    input  din,
    output dout
);

  generate
    if (LENGTH == 0) begin : g_wire
      wire unused_clock = ^{clk, rst_n};
      assign dout = din;
    end else if (LENGTH == 1) begin : g_single
      reg stage_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          stage_reg <= 1'b0;
        end else begin
          stage_reg <= din;
        end
      end
      assign dout = stage_reg;
    end else begin : g_shift
      reg [LENGTH-1:0] stage_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          stage_reg <= {LENGTH{1'b0}};
        end else begin
          stage_reg <= {stage_reg[LENGTH-2:0], din};
        end
      end
      assign dout = stage_reg[LENGTH-1];
    end
  endgenerate

endmodule
