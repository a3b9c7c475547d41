module dm_acq_fft #(
    parameter POINTS     = 16384,
    parameter WIDTH      = 16,
    parameter FILL_WIDTH = $clog2(POINTS / 8)
) (
    input                   clk,
    input                   rst_n,
    input                   run,
    input                   fill_we_first,
    input                   fill_we_second,
    input  [FILL_WIDTH-1:0] fill_addr,
    input  [          31:0] fill_data,
    input                   s_sync,
    input                   s_inverse,
    input  [     WIDTH-1:0] s_re,
    input  [     WIDTH-1:0] s_im,
    output                  m_sync,
    output [     WIDTH-1:0] m_re,
    output [     WIDTH-1:0] m_im
);

  localparam LOG2_POINTS = $clog2(POINTS);
  localparam PAIRS = LOG2_POINTS / 2;
  localparam NODES = 3 * PAIRS;

  reg                        in_sync_reg;
  reg  [          WIDTH-1:0] in_re_reg;
  reg  [          WIDTH-1:0] in_im_reg;

  wire [            NODES:0] node_sync;
  wire [WIDTH*(NODES+1)-1:0] node_re;
  wire [WIDTH*(NODES+1)-1:0] node_im;

  // input, conjugated for the inverse transform
  always @(posedge clk) begin
    if (!rst_n) begin
      in_sync_reg <= 1'b0;
    end else begin
      in_sync_reg <= s_sync;
    end
  end

  always @(posedge clk) begin
    in_re_reg <= s_re;
    in_im_reg <= s_inverse ? -s_im : s_im;
  end

  assign node_sync[0]       = in_sync_reg;
  assign node_re[WIDTH-1:0] = in_re_reg;
  assign node_im[WIDTH-1:0] = in_im_reg;

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam SPAN = POINTS >> (2 * pair);

      dm_acq_fft_bf #(
          .LENGTH(SPAN / 2),
          .HALVE (0),
          .NEGJ  (1),
          .WIDTH (WIDTH)
      ) u_first (
          .clk     (clk),
          .rst_n   (rst_n),
          .run     (run),
          .in_sync (node_sync[3*pair]),
          .in_re   (node_re[WIDTH*(3*pair)+:WIDTH]),
          .in_im   (node_im[WIDTH*(3*pair)+:WIDTH]),
          .out_sync(node_sync[3*pair+1]),
          .out_re  (node_re[WIDTH*(3*pair+1)+:WIDTH]),
          .out_im  (node_im[WIDTH*(3*pair+1)+:WIDTH])
      );

      dm_acq_fft_bf #(
          .LENGTH(SPAN / 4),
          .HALVE (1),
          .NEGJ  (0),
          .WIDTH (WIDTH)
      ) u_second (
          .clk     (clk),
          .rst_n   (rst_n),
          .run     (run),
          .in_sync (node_sync[3*pair+1]),
          .in_re   (node_re[WIDTH*(3*pair+1)+:WIDTH]),
          .in_im   (node_im[WIDTH*(3*pair+1)+:WIDTH]),
          .out_sync(node_sync[3*pair+2]),
          .out_re  (node_re[WIDTH*(3*pair+2)+:WIDTH]),
          .out_im  (node_im[WIDTH*(3*pair+2)+:WIDTH])
      );

      if (pair == 0) begin : g_ram_first
        dm_acq_fft_twiddle #(
            .POINTS    (SPAN),
            .FROM_RAM  (1),
            .WIDTH     (WIDTH),
            .ADDR_WIDTH(FILL_WIDTH)
        ) u_twiddle (
            .clk      (clk),
            .rst_n    (rst_n),
            .run      (run),
            .fill_we  (fill_we_first),
            .fill_addr(fill_addr),
            .fill_data(fill_data),
            .in_sync  (node_sync[3*pair+2]),
            .in_re    (node_re[WIDTH*(3*pair+2)+:WIDTH]),
            .in_im    (node_im[WIDTH*(3*pair+2)+:WIDTH]),
            .out_sync (node_sync[3*pair+3]),
            .out_re   (node_re[WIDTH*(3*pair+3)+:WIDTH]),
            .out_im   (node_im[WIDTH*(3*pair+3)+:WIDTH])
        );
      end else if (pair == 1) begin : g_ram_second
        dm_acq_fft_twiddle #(
            .POINTS    (SPAN),
            .FROM_RAM  (1),
            .WIDTH     (WIDTH),
            .ADDR_WIDTH(FILL_WIDTH - 2)
        ) u_twiddle (
            .clk      (clk),
            .rst_n    (rst_n),
            .run      (run),
            .fill_we  (fill_we_second),
            .fill_addr(fill_addr[FILL_WIDTH-1:2]),
            .fill_data(fill_data),
            .in_sync  (node_sync[3*pair+2]),
            .in_re    (node_re[WIDTH*(3*pair+2)+:WIDTH]),
            .in_im    (node_im[WIDTH*(3*pair+2)+:WIDTH]),
            .out_sync (node_sync[3*pair+3]),
            .out_re   (node_re[WIDTH*(3*pair+3)+:WIDTH]),
            .out_im   (node_im[WIDTH*(3*pair+3)+:WIDTH])
        );
      end else if (pair < PAIRS - 1) begin : g_rom
        dm_acq_fft_twiddle #(
            .POINTS    (SPAN),
            .FROM_RAM  (0),
            .WIDTH     (WIDTH),
            .ADDR_WIDTH($clog2(SPAN / 8))
        ) u_twiddle (
            .clk      (clk),
            .rst_n    (rst_n),
            .run      (run),
            .fill_we  (1'b0),
            .fill_addr({$clog2(SPAN / 8) {1'b0}}),
            .fill_data(32'd0),
            .in_sync  (node_sync[3*pair+2]),
            .in_re    (node_re[WIDTH*(3*pair+2)+:WIDTH]),
            .in_im    (node_im[WIDTH*(3*pair+2)+:WIDTH]),
            .out_sync (node_sync[3*pair+3]),
            .out_re   (node_re[WIDTH*(3*pair+3)+:WIDTH]),
            .out_im   (node_im[WIDTH*(3*pair+3)+:WIDTH])
        );
      end else begin : g_last
        assign node_sync[3*pair+3] = node_sync[3*pair+2];
        assign node_re[WIDTH*(3*pair+3)+:WIDTH] = node_re[WIDTH*(3*pair+2)+:WIDTH];
        assign node_im[WIDTH*(3*pair+3)+:WIDTH] = node_im[WIDTH*(3*pair+2)+:WIDTH];
      end
    end
  endgenerate

  assign m_sync = node_sync[NODES];
  assign m_re   = node_re[WIDTH*NODES+:WIDTH];
  assign m_im   = node_im[WIDTH*NODES+:WIDTH];

endmodule
