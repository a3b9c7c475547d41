module dm_acq_fft_twiddle #(
    parameter POINTS     = 1024,
    parameter FROM_RAM   = 0,
    parameter WIDTH      = 16,
    parameter ADDR_WIDTH = $clog2(POINTS / 8),
    parameter LANES      = 1
) (
    input                    clk,
    input                    rst_n,
    input                    run,
    input                    fill_we,
    input  [ ADDR_WIDTH-1:0] fill_addr,
    input  [           31:0] fill_data,
    input                    in_sync,
    input  [LANES*WIDTH-1:0] in_re,
    input  [LANES*WIDTH-1:0] in_im,
    output                   out_sync,
    output [LANES*WIDTH-1:0] out_re,
    output [LANES*WIDTH-1:0] out_im
);

  localparam POS_WIDTH = $clog2(POINTS);
  localparam LATENCY = 8;
  localparam DATA_DELAY = 5;
  localparam integer OCTANT_ENTRIES = POINTS / 8;
  localparam [ADDR_WIDTH:0] OCTANT_SPAN = OCTANT_ENTRIES[ADDR_WIDTH:0];
  localparam [15:0] DIAGONAL = 16'd23170;
  localparam signed [WIDTH+16:0] LIMIT = (1 << (WIDTH - 1)) - 1;
  localparam [WIDTH-1:0] MAX_VALUE = LIMIT[WIDTH-1:0];
  localparam [WIDTH-1:0] MIN_VALUE = -LIMIT[WIDTH-1:0];

  reg [POS_WIDTH-1:0] pos_reg;
  wire [POS_WIDTH-1:0] pos_next;
  wire [POS_WIDTH-3:0] inner;
  wire [POS_WIDTH-1:0] inner_wide;
  reg [POS_WIDTH-1:0] exponent_reg;
  wire [2:0] octant;
  wire [ADDR_WIDTH-1:0] remainder;
  wire [ADDR_WIDTH:0] mirrored;
  reg [ADDR_WIDTH-1:0] addr_reg;
  reg [2:0] octant_reg[1:3];
  reg diagonal_reg[1:3];
  wire [31:0] table_data;
  reg [31:0] table_reg;
  wire [15:0] table_cos;
  wire [15:0] table_sin;
  wire [15:0] base_cos;
  wire [15:0] base_sin;
  wire swap;
  wire negate_cos;
  wire negate_sin;
  reg [LATENCY-1:0] sync_reg;

  // exponent n3 * (k1 + 2 k2) of the sample's twiddle
  assign pos_next   = in_sync ? {POS_WIDTH{1'b0}} : pos_reg + 1'b1;
  assign inner      = pos_next[POS_WIDTH-3:0];
  assign inner_wide = {2'b00, inner};

  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg <= {POS_WIDTH{1'b0}};
    end else begin
      pos_reg <= pos_next;
    end
  end

  always @(posedge clk) begin
    case ({
      pos_next[POS_WIDTH-2], pos_next[POS_WIDTH-1]
    })
      2'd0: exponent_reg <= {POS_WIDTH{1'b0}};
      2'd1: exponent_reg <= inner_wide;
      2'd2: exponent_reg <= inner_wide << 1;
      default: exponent_reg <= inner_wide + (inner_wide << 1);
    endcase
  end

  // octant folding
  assign octant    = exponent_reg[POS_WIDTH-1:POS_WIDTH-3];
  assign remainder = exponent_reg[ADDR_WIDTH-1:0];
  assign mirrored  = OCTANT_SPAN - {1'b0, remainder};
  wire unused_mirrored = mirrored[ADDR_WIDTH];

  always @(posedge clk) begin
    addr_reg        <= octant[0] ? mirrored[ADDR_WIDTH-1:0] : remainder;
    octant_reg[1]   <= octant;
    diagonal_reg[1] <= octant[0] && (remainder == {ADDR_WIDTH{1'b0}});
    octant_reg[2]   <= octant_reg[1];
    diagonal_reg[2] <= diagonal_reg[1];
    octant_reg[3]   <= octant_reg[2];
    diagonal_reg[3] <= diagonal_reg[2];
    table_reg       <= table_data;
  end

  generate
    if (FROM_RAM != 0) begin : g_ram
      dm_ram_sp #(
          .WIDTH     (32),
          .DEPTH     (POINTS / 8),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_table (
          .clk  (clk),
          .en   (run || fill_we),
          .we   (fill_we),
          .addr (fill_we ? fill_addr : addr_reg),
          .wdata(fill_data),
          .rdata(table_data)
      );
    end else begin : g_rom
      wire unused_fill = ^{run, fill_we, fill_addr, fill_data};

      dm_acq_twiddle_rom #(
          .POINTS    (POINTS),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_table (
          .clk (clk),
          .addr(addr_reg),
          .data(table_data)
      );
    end
  endgenerate

  // octant symmetry
  assign table_cos  = diagonal_reg[3] ? DIAGONAL : table_reg[31:16];
  assign table_sin  = diagonal_reg[3] ? DIAGONAL : table_reg[15:0];
  assign swap       = octant_reg[3][0] ^ octant_reg[3][1];
  assign negate_cos = octant_reg[3][1] ^ octant_reg[3][2];
  assign negate_sin = octant_reg[3][2];
  assign base_cos   = swap ? table_sin : table_cos;
  assign base_sin   = swap ? table_cos : table_sin;

  // one multiplier per lane, each with its own copy of the twiddle register
  // to split the fan-out
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg signed  [      15:0] cos_reg;
      reg signed  [      15:0] sin_reg;
      reg         [ WIDTH-1:0] data_re_reg  [1:DATA_DELAY];
      reg         [ WIDTH-1:0] data_im_reg  [1:DATA_DELAY];
      reg signed  [ WIDTH+7:0] upper_ac_reg;
      reg signed  [ WIDTH+8:0] lower_ac_reg;
      reg signed  [ WIDTH+7:0] upper_bs_reg;
      reg signed  [ WIDTH+8:0] lower_bs_reg;
      reg signed  [ WIDTH+7:0] upper_bc_reg;
      reg signed  [ WIDTH+8:0] lower_bc_reg;
      reg signed  [ WIDTH+7:0] upper_as_reg;
      reg signed  [ WIDTH+8:0] lower_as_reg;
      reg signed  [WIDTH+16:0] sum_re_reg;
      reg signed  [WIDTH+16:0] sum_im_reg;
      wire signed [WIDTH+16:0] round_re;
      wire signed [WIDTH+16:0] round_im;
      reg         [ WIDTH-1:0] out_re_reg;
      reg         [ WIDTH-1:0] out_im_reg;
      integer                  i;

      always @(posedge clk) begin
        cos_reg <= negate_cos ? -base_cos : base_cos;
        sin_reg <= negate_sin ? -base_sin : base_sin;
      end

      // (a + jb)(c - js)
      // Each product is taken against the upper and the lower byte of the
      // twiddle and the parts are added with the sums, so no stage holds a
      // whole multiply.
      wire signed [WIDTH-1:0] data_re = data_re_reg[DATA_DELAY];
      wire signed [WIDTH-1:0] data_im = data_im_reg[DATA_DELAY];
      wire signed [7:0] cos_upper = cos_reg[15:8];
      wire signed [8:0] cos_lower = {1'b0, cos_reg[7:0]};
      wire signed [7:0] sin_upper = sin_reg[15:8];
      wire signed [8:0] sin_lower = {1'b0, sin_reg[7:0]};

      wire signed [WIDTH+16:0] part_ac_upper = {upper_ac_reg[WIDTH+7], upper_ac_reg, 8'd0};
      wire signed [WIDTH+16:0] part_ac_lower = {{8{lower_ac_reg[WIDTH+8]}}, lower_ac_reg};
      wire signed [WIDTH+16:0] part_bs_upper = {upper_bs_reg[WIDTH+7], upper_bs_reg, 8'd0};
      wire signed [WIDTH+16:0] part_bs_lower = {{8{lower_bs_reg[WIDTH+8]}}, lower_bs_reg};
      wire signed [WIDTH+16:0] part_bc_upper = {upper_bc_reg[WIDTH+7], upper_bc_reg, 8'd0};
      wire signed [WIDTH+16:0] part_bc_lower = {{8{lower_bc_reg[WIDTH+8]}}, lower_bc_reg};
      wire signed [WIDTH+16:0] part_as_upper = {upper_as_reg[WIDTH+7], upper_as_reg, 8'd0};
      wire signed [WIDTH+16:0] part_as_lower = {{8{lower_as_reg[WIDTH+8]}}, lower_as_reg};

      always @(posedge clk) begin
        data_re_reg[1] <= in_re[WIDTH*lane+:WIDTH];
        data_im_reg[1] <= in_im[WIDTH*lane+:WIDTH];
        for (i = 2; i <= DATA_DELAY; i = i + 1) begin
          data_re_reg[i] <= data_re_reg[i-1];
          data_im_reg[i] <= data_im_reg[i-1];
        end
        upper_ac_reg <= data_re * cos_upper;
        lower_ac_reg <= data_re * cos_lower;
        upper_bs_reg <= data_im * sin_upper;
        lower_bs_reg <= data_im * sin_lower;
        upper_bc_reg <= data_im * cos_upper;
        lower_bc_reg <= data_im * cos_lower;
        upper_as_reg <= data_re * sin_upper;
        lower_as_reg <= data_re * sin_lower;
        sum_re_reg   <= part_ac_upper + part_ac_lower + part_bs_upper + part_bs_lower;
        sum_im_reg   <= part_bc_upper + part_bc_lower - part_as_upper - part_as_lower;
      end

      assign round_re = (sum_re_reg + (1 <<< 14)) >>> 15;
      assign round_im = (sum_im_reg + (1 <<< 14)) >>> 15;
      wire unused_round = ^{round_re[WIDTH+16:WIDTH], round_im[WIDTH+16:WIDTH]};

      always @(posedge clk) begin
        out_re_reg <= (round_re > LIMIT) ? MAX_VALUE : (round_re < -LIMIT) ? MIN_VALUE :
            round_re[WIDTH-1:0];
        out_im_reg <= (round_im > LIMIT) ? MAX_VALUE : (round_im < -LIMIT) ? MIN_VALUE :
            round_im[WIDTH-1:0];
      end

      assign out_re[WIDTH*lane+:WIDTH] = out_re_reg;
      assign out_im[WIDTH*lane+:WIDTH] = out_im_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      sync_reg <= {LATENCY{1'b0}};
    end else begin
      sync_reg <= {sync_reg[LATENCY-2:0], in_sync};
    end
  end

  assign out_sync = sync_reg[LATENCY-1];

endmodule
