module dm_acq_delay #(
    parameter WIDTH     = 32,
    parameter LENGTH    = 256,
    parameter RAM_BELOW = 256
) (
    input              clk,
    input              rst_n,
    input              run,
    input  [WIDTH-1:0] din,
    output [WIDTH-1:0] dout
);

  generate
    if (LENGTH >= RAM_BELOW) begin : g_ram
      // two samples share a word, so the single port writes on one cycle and
      // reads on the next. A word comes out 2 * WORDS + 2 cycles after its
      // first sample went in. The RAM has one word more than the line uses,
      // to keep its depth a power of two.
      localparam WORDS = LENGTH / 2 - 1;
      localparam ADDR_WIDTH = $clog2(WORDS);
      localparam integer LAST_WORD = WORDS - 1;
      localparam [ADDR_WIDTH-1:0] LAST = LAST_WORD[ADDR_WIDTH-1:0];

      reg                   phase_reg;
      reg  [ADDR_WIDTH-1:0] addr_reg;
      reg  [     WIDTH-1:0] hold_reg;
      reg  [   2*WIDTH-1:0] word_reg;
      wire [   2*WIDTH-1:0] rdata;

      always @(posedge clk) begin
        if (!rst_n) begin
          phase_reg <= 1'b0;
          addr_reg  <= {ADDR_WIDTH{1'b0}};
        end else if (run) begin
          phase_reg <= !phase_reg;
          if (phase_reg) begin
            addr_reg <= (addr_reg == LAST) ? {ADDR_WIDTH{1'b0}} : addr_reg + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (run && !phase_reg) begin
          hold_reg <= din;
        end
        if (run) begin
          word_reg <= rdata;
        end
      end

      dm_ram_sp #(
          .WIDTH     (2 * WIDTH),
          .DEPTH     (1 << ADDR_WIDTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_ram (
          .clk  (clk),
          .en   (run),
          .we   (phase_reg),
          .addr (addr_reg),
          .wdata({din, hold_reg}),
          .rdata(rdata)
      );

      assign dout = phase_reg ? word_reg[2*WIDTH-1:WIDTH] : word_reg[WIDTH-1:0];
    end else if (LENGTH > 1) begin : g_shift
      wire unused_reset = rst_n;
      reg [WIDTH-1:0] stage_reg[0:LENGTH-1];
      integer i;

      always @(posedge clk) begin
        if (run) begin
          stage_reg[0] <= din;
          for (i = 1; i < LENGTH; i = i + 1) begin
            stage_reg[i] <= stage_reg[i-1];
          end
        end
      end

      assign dout = stage_reg[LENGTH-1];
    end else begin : g_single
      wire unused_reset = rst_n;
      reg [WIDTH-1:0] stage_reg;

      always @(posedge clk) begin
        if (run) begin
          stage_reg <= din;
        end
      end

      assign dout = stage_reg;
    end
  endgenerate

endmodule
