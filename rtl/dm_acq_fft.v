module dm_acq_fft #(
    parameter POINTS     = 16384,
    parameter WIDTH      = 16,
    parameter LANES      = 1,
    parameter FILL_WIDTH = $clog2(POINTS / 8)
) (
    input                    clk,
    input                    rst_n,
    input                    run,
    input                    fill_we_first,
    input                    fill_we_second,
    input  [ FILL_WIDTH-1:0] fill_addr,
    input  [           31:0] fill_data,
    input                    s_sync,
    input                    s_inverse,
    input  [LANES*WIDTH-1:0] s_re,
    input  [LANES*WIDTH-1:0] s_im,
    output                   m_sync,
    output [      LANES-1:0] m_lane_sync,
    output [LANES*WIDTH-1:0] m_re,
    output [LANES*WIDTH-1:0] m_im
);

  // the lanes run in lockstep: every butterfly of every lane takes its frame
  // sync from the input or from the shared twiddle stage before it, and the
  // twiddle stages share their tables and address logic
  localparam LOG2_POINTS = $clog2(POINTS);
  localparam PAIRS = LOG2_POINTS / 2;
  localparam NODES = 3 * PAIRS;
  localparam BUS = LANES * WIDTH;

  reg                        in_sync_reg;
  reg  [            BUS-1:0] in_re_reg;
  reg  [            BUS-1:0] in_im_reg;

  wire [            NODES:0] node_sync;
  wire [  BUS*(NODES+1)-1:0] node_re;
  wire [  BUS*(NODES+1)-1:0] node_im;
  wire [LANES*(NODES+1)-1:0] lane_sync;

  // input, conjugated for the inverse transform
  always @(posedge clk) begin
    if (!rst_n) begin
      in_sync_reg <= 1'b0;
    end else begin
      in_sync_reg <= s_sync;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_input
      always @(posedge clk) begin
        in_re_reg[WIDTH*lane+:WIDTH] <= s_re[WIDTH*lane+:WIDTH];
        in_im_reg[WIDTH*lane+:WIDTH] <= s_inverse ? -s_im[WIDTH*lane+:WIDTH] :
            s_im[WIDTH*lane+:WIDTH];
      end
      assign lane_sync[(NODES+1)*lane] = in_sync_reg;
    end
  endgenerate

  assign node_sync[0]     = in_sync_reg;
  assign node_re[BUS-1:0] = in_re_reg;
  assign node_im[BUS-1:0] = in_im_reg;

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam SPAN = POINTS >> (2 * pair);

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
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
            .in_re   (node_re[BUS*(3*pair)+WIDTH*lane+:WIDTH]),
            .in_im   (node_im[BUS*(3*pair)+WIDTH*lane+:WIDTH]),
            .out_sync(lane_sync[(NODES+1)*lane+3*pair+1]),
            .out_re  (node_re[BUS*(3*pair+1)+WIDTH*lane+:WIDTH]),
            .out_im  (node_im[BUS*(3*pair+1)+WIDTH*lane+:WIDTH])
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
            .in_re   (node_re[BUS*(3*pair+1)+WIDTH*lane+:WIDTH]),
            .in_im   (node_im[BUS*(3*pair+1)+WIDTH*lane+:WIDTH]),
            .out_sync(lane_sync[(NODES+1)*lane+3*pair+2]),
            .out_re  (node_re[BUS*(3*pair+2)+WIDTH*lane+:WIDTH]),
            .out_im  (node_im[BUS*(3*pair+2)+WIDTH*lane+:WIDTH])
        );

        if (pair < PAIRS - 1) begin : g_turn
          assign lane_sync[(NODES+1)*lane+3*pair+3] = node_sync[3*pair+3];
        end else begin : g_end
          assign lane_sync[(NODES+1)*lane+3*pair+3] = lane_sync[(NODES+1)*lane+3*pair+2];
        end
      end

      // lane 0 carries the frame sync of the butterflies
      assign node_sync[3*pair+1] = lane_sync[3*pair+1];
      assign node_sync[3*pair+2] = lane_sync[3*pair+2];

      if (pair == 0) begin : g_ram_first
        dm_acq_fft_twiddle #(
            .POINTS    (SPAN),
            .FROM_RAM  (1),
            .WIDTH     (WIDTH),
            .ADDR_WIDTH(FILL_WIDTH),
            .LANES     (LANES)
        ) u_twiddle (
            .clk      (clk),
            .rst_n    (rst_n),
            .run      (run),
            .fill_we  (fill_we_first),
            .fill_addr(fill_addr),
            .fill_data(fill_data),
            .in_sync  (node_sync[3*pair+2]),
            .in_re    (node_re[BUS*(3*pair+2)+:BUS]),
            .in_im    (node_im[BUS*(3*pair+2)+:BUS]),
            .out_sync (node_sync[3*pair+3]),
            .out_re   (node_re[BUS*(3*pair+3)+:BUS]),
            .out_im   (node_im[BUS*(3*pair+3)+:BUS])
        );
      end else if (pair == 1) begin : g_ram_second
        dm_acq_fft_twiddle #(
            .POINTS    (SPAN),
            .FROM_RAM  (1),
            .WIDTH     (WIDTH),
            .ADDR_WIDTH(FILL_WIDTH - 2),
            .LANES     (LANES)
        ) u_twiddle (
            .clk      (clk),
            .rst_n    (rst_n),
            .run      (run),
            .fill_we  (fill_we_second),
            .fill_addr(fill_addr[FILL_WIDTH-1:2]),
            .fill_data(fill_data),
            .in_sync  (node_sync[3*pair+2]),
            .in_re    (node_re[BUS*(3*pair+2)+:BUS]),
            .in_im    (node_im[BUS*(3*pair+2)+:BUS]),
            .out_sync (node_sync[3*pair+3]),
            .out_re   (node_re[BUS*(3*pair+3)+:BUS]),
            .out_im   (node_im[BUS*(3*pair+3)+:BUS])
        );
      end else if (pair < PAIRS - 1) begin : g_rom
        dm_acq_fft_twiddle #(
            .POINTS    (SPAN),
            .FROM_RAM  (0),
            .WIDTH     (WIDTH),
            .ADDR_WIDTH($clog2(SPAN / 8)),
            .LANES     (LANES)
        ) u_twiddle (
            .clk      (clk),
            .rst_n    (rst_n),
            .run      (run),
            .fill_we  (1'b0),
            .fill_addr({$clog2(SPAN / 8) {1'b0}}),
            .fill_data(32'd0),
            .in_sync  (node_sync[3*pair+2]),
            .in_re    (node_re[BUS*(3*pair+2)+:BUS]),
            .in_im    (node_im[BUS*(3*pair+2)+:BUS]),
            .out_sync (node_sync[3*pair+3]),
            .out_re   (node_re[BUS*(3*pair+3)+:BUS]),
            .out_im   (node_im[BUS*(3*pair+3)+:BUS])
        );
      end else begin : g_last
        assign node_sync[3*pair+3] = node_sync[3*pair+2];
        assign node_re[BUS*(3*pair+3)+:BUS] = node_re[BUS*(3*pair+2)+:BUS];
        assign node_im[BUS*(3*pair+3)+:BUS] = node_im[BUS*(3*pair+2)+:BUS];
      end
    end
  endgenerate

  // output sync of each lane's last butterfly, for the lockstep check
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_output
      assign m_lane_sync[lane] = lane_sync[(NODES+1)*lane+NODES];
    end
  endgenerate

  wire unused_lane_sync = ^lane_sync;

  assign m_sync = node_sync[NODES];
  assign m_re   = node_re[BUS*NODES+:BUS];
  assign m_im   = node_im[BUS*NODES+:BUS];

endmodule
