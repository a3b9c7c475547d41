module dm_acq_mul #(
    parameter POINTS = 16384,
    parameter DWELLS = 4,
    parameter DELAY  = 0
) (
    input         clk,
    input         rst_n,
    input         sink_sync,
    input  [ 1:0] sink_kind,
    input  [ 2:0] sink_dwell,
    input         sink_code,
    input  [15:0] sink_re,
    input  [15:0] sink_im,
    input  [15:0] sink_turned_re,
    input  [15:0] sink_turned_im,
    input         src_start,
    input  [ 2:0] src_dwell,
    input         src_code,
    input  [ 6:0] src_bin,
    input         src_pass,
    input         flip,
    output        out_valid,
    output [15:0] out_re,
    output [15:0] out_im,
    output [15:0] out_turned_re,
    output [15:0] out_turned_im,
    output        sink_done
);

  localparam LOG2_POINTS = $clog2(POINTS);
  localparam [LOG2_POINTS-1:0] LAST_SAMPLE = {LOG2_POINTS{1'b1}};
  localparam [1:0] KIND_CODE = 2'd1;
  localparam [1:0] KIND_FORWARD = 2'd2;
  localparam signed [32:0] LIMIT = 33'sd32767;

  function [LOG2_POINTS-1:0] bit_reverse;
    input [LOG2_POINTS-1:0] value;
    integer b;
    begin
      bit_reverse = {LOG2_POINTS{1'b0}};
      for (b = 0; b < LOG2_POINTS; b = b + 1) begin
        bit_reverse[b] = value[LOG2_POINTS-1-b];
      end
    end
  endfunction

  // transform output into the spectrum or code-spectrum RAMs
  reg                    sink_active_reg;
  reg  [LOG2_POINTS-1:0] sink_pos_reg;
  reg  [            1:0] sink_kind_reg;
  reg  [            2:0] sink_dwell_reg;
  reg                    sink_code_reg;
  reg  [           15:0] sink_re_reg;
  reg  [           15:0] sink_im_reg;
  reg  [           15:0] sink_turned_re_reg;
  reg  [           15:0] sink_turned_im_reg;
  reg                    sink_sync_reg;
  wire [LOG2_POINTS-1:0] sink_pos;
  wire [LOG2_POINTS-1:0] sink_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      sink_sync_reg <= 1'b0;
    end else begin
      sink_sync_reg <= sink_sync;
    end
  end

  always @(posedge clk) begin
    sink_re_reg <= sink_re;
    sink_im_reg <= sink_im;
    sink_turned_re_reg <= sink_turned_re;
    sink_turned_im_reg <= sink_turned_im;
    if (sink_sync) begin
      sink_kind_reg  <= sink_kind;
      sink_dwell_reg <= sink_dwell;
      sink_code_reg  <= sink_code;
    end
  end

  assign sink_pos  = sink_sync_reg ? {LOG2_POINTS{1'b0}} : sink_pos_reg + 1'b1;
  assign sink_addr = bit_reverse(sink_pos);

  always @(posedge clk) begin
    if (!rst_n) begin
      sink_active_reg <= 1'b0;
      sink_pos_reg    <= {LOG2_POINTS{1'b0}};
    end else begin
      sink_pos_reg <= sink_pos;
      if (sink_sync_reg) begin
        sink_active_reg <= 1'b1;
      end else if (sink_pos == LAST_SAMPLE) begin
        sink_active_reg <= 1'b0;
      end
    end
  end

  wire sink_writing = sink_sync_reg || (sink_active_reg && sink_pos != {LOG2_POINTS{1'b0}});
  reg  sink_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sink_done_reg <= 1'b0;
    end else begin
      sink_done_reg <= sink_writing && (sink_pos == LAST_SAMPLE) &&
          ((sink_kind_reg == KIND_CODE) || (sink_kind_reg == KIND_FORWARD));
    end
  end

  // rotated spectrum read
  wire                   start;
  reg                    src_active_reg;
  reg  [LOG2_POINTS-1:0] src_pos_reg;
  reg  [            2:0] src_dwell_reg;
  reg                    src_code_reg;
  reg                    src_pass_reg;
  reg  [LOG2_POINTS-1:0] src_shift_reg;
  reg  [LOG2_POINTS-1:0] src_turned_shift_reg;
  wire [LOG2_POINTS-1:0] spectrum_addr;
  wire [LOG2_POINTS-1:0] turned_addr;

  dm_acq_pulse_delay #(
      .LENGTH(DELAY)
  ) u_start_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (src_start),
      .dout (start)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      src_active_reg <= 1'b0;
      src_pos_reg    <= {LOG2_POINTS{1'b0}};
    end else if (start) begin
      src_active_reg <= 1'b1;
      src_pos_reg    <= {LOG2_POINTS{1'b0}};
    end else if (src_active_reg) begin
      src_pos_reg <= src_pos_reg + 1'b1;
      if (src_pos_reg == LAST_SAMPLE) begin
        src_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      src_dwell_reg <= src_dwell;
      src_code_reg  <= src_code;
      src_pass_reg  <= src_pass;
      src_shift_reg <= {{(LOG2_POINTS - 7) {src_bin[6]}}, src_bin};
      src_turned_shift_reg <= {{(LOG2_POINTS - 7) {src_bin[6]}}, src_bin} +
          {{(LOG2_POINTS - 1) {1'b0}}, src_pass};
    end
  end

  // lane 0 reads set p at f + k, lane 1 reads set 1 - p at f + k + p
  assign spectrum_addr = src_pos_reg + src_shift_reg;
  assign turned_addr   = src_pos_reg + src_turned_shift_reg;

  // RAMs: dwell d of set s is spectrum RAM s DWELLS + d
  wire [2*DWELLS-1:0] spectrum_write;
  wire [2*DWELLS-1:0] spectrum_read;
  wire [         1:0] code_write;
  wire [         1:0] code_read;
  wire [        31:0] spectrum_rdata [0:2*DWELLS-1];
  wire [        63:0] code_rdata     [         0:1];
  reg  [         2:0] read_dwell_reg;
  reg                 read_pass_reg;
  reg                 read_code_reg;

  genvar d;
  generate
    for (d = 0; d < 2 * DWELLS; d = d + 1) begin : g_spectrum
      localparam SET = d / DWELLS;
      localparam [2:0] DWELL = d % DWELLS;
      wire turned = (SET != 0) ^ src_pass_reg;
      assign spectrum_write[d] = sink_writing && (sink_kind_reg == KIND_FORWARD) &&
          (sink_dwell_reg == DWELL);
      assign spectrum_read[d] = src_active_reg && (src_dwell_reg == DWELL);
      dm_ram_sp #(
          .WIDTH     (32),
          .DEPTH     (POINTS),
          .ADDR_WIDTH(LOG2_POINTS)
      ) u_ram (
          .clk  (clk),
          .en   (spectrum_write[d] || spectrum_read[d]),
          .we   (spectrum_write[d]),
          .addr (spectrum_write[d] ? sink_addr : turned ? turned_addr : spectrum_addr),
          .wdata(SET != 0 ? {sink_turned_re_reg, sink_turned_im_reg} : {sink_re_reg, sink_im_reg}),
          .rdata(spectrum_rdata[d])
      );
    end
    for (d = 0; d < 2; d = d + 1) begin : g_code
      assign code_write[d] = sink_writing && (sink_kind_reg == KIND_CODE) && (sink_code_reg == d);
      assign code_read[d]  = src_active_reg && (src_code_reg == d);
      dm_ram_sp #(
          .WIDTH     (64),
          .DEPTH     (POINTS),
          .ADDR_WIDTH(LOG2_POINTS)
      ) u_ram (
          .clk  (clk),
          .en   (code_write[d] || code_read[d]),
          .we   (code_write[d]),
          .addr (code_write[d] ? sink_addr : src_pos_reg),
          .wdata({sink_turned_re_reg, -sink_turned_im_reg, sink_re_reg, -sink_im_reg}),
          .rdata(code_rdata[d])
      );
    end
  endgenerate

  // X(f + k) times the stored conjugate code spectrum, in each lane
  reg         valid_reg [1:5];
  reg         flip_reg;
  reg  [31:0] lane_word [  0:1];
  wire [15:0] product_re[  0:1];
  wire [15:0] product_im[  0:1];
  integer     i;

  always @(*) begin
    lane_word[0] = 32'd0;
    lane_word[1] = 32'd0;
    for (i = 0; i < DWELLS; i = i + 1) begin
      if (read_dwell_reg == i[2:0]) begin
        lane_word[0] = read_pass_reg ? spectrum_rdata[DWELLS+i] : spectrum_rdata[i];
        lane_word[1] = read_pass_reg ? spectrum_rdata[i] : spectrum_rdata[DWELLS+i];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 1; i <= 5; i = i + 1) valid_reg[i] <= 1'b0;
      flip_reg <= 1'b0;
    end else begin
      valid_reg[1] <= src_active_reg;
      for (i = 2; i <= 5; i = i + 1) valid_reg[i] <= valid_reg[i-1];
      flip_reg <= flip;
    end
  end

  always @(posedge clk) begin
    read_dwell_reg <= src_dwell_reg;
    read_pass_reg  <= src_pass_reg;
    read_code_reg  <= src_code_reg;
  end

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      reg signed  [15:0] a_reg;
      reg signed  [15:0] b_reg;
      reg signed  [15:0] c_reg;
      reg signed  [15:0] d_reg;
      reg signed  [23:0] upper_ac_reg;
      reg signed  [24:0] lower_ac_reg;
      reg signed  [23:0] upper_bd_reg;
      reg signed  [24:0] lower_bd_reg;
      reg signed  [23:0] upper_ad_reg;
      reg signed  [24:0] lower_ad_reg;
      reg signed  [23:0] upper_bc_reg;
      reg signed  [24:0] lower_bc_reg;
      reg signed  [32:0] re_reg;
      reg signed  [32:0] im_reg;
      wire signed [32:0] re_round;
      wire signed [32:0] im_round;
      reg         [15:0] out_re_reg;
      reg         [15:0] out_im_reg;
      wire        [31:0] code_half = code_rdata[read_code_reg][32*lane+:32];
      wire               live = (lane == 0) || flip_reg;

      // Each product is taken against the upper and the lower byte of the
      // code spectrum and the parts are added with the sums, so no stage
      // holds a whole multiply.
      wire signed [ 7:0] c_upper = c_reg[15:8];
      wire signed [ 8:0] c_lower = {1'b0, c_reg[7:0]};
      wire signed [ 7:0] d_upper = d_reg[15:8];
      wire signed [ 8:0] d_lower = {1'b0, d_reg[7:0]};
      wire signed [32:0] part_ac_upper = {upper_ac_reg[23], upper_ac_reg, 8'd0};
      wire signed [32:0] part_ac_lower = {{8{lower_ac_reg[24]}}, lower_ac_reg};
      wire signed [32:0] part_bd_upper = {upper_bd_reg[23], upper_bd_reg, 8'd0};
      wire signed [32:0] part_bd_lower = {{8{lower_bd_reg[24]}}, lower_bd_reg};
      wire signed [32:0] part_ad_upper = {upper_ad_reg[23], upper_ad_reg, 8'd0};
      wire signed [32:0] part_ad_lower = {{8{lower_ad_reg[24]}}, lower_ad_reg};
      wire signed [32:0] part_bc_upper = {upper_bc_reg[23], upper_bc_reg, 8'd0};
      wire signed [32:0] part_bc_lower = {{8{lower_bc_reg[24]}}, lower_bc_reg};

      // lane 1 is fed zeros without FLIP
      always @(posedge clk) begin
        a_reg <= lane_word[lane][31:16];
        b_reg <= lane_word[lane][15:0];
        c_reg <= code_half[31:16];
        d_reg <= code_half[15:0];
        upper_ac_reg <= a_reg * c_upper;
        lower_ac_reg <= a_reg * c_lower;
        upper_bd_reg <= b_reg * d_upper;
        lower_bd_reg <= b_reg * d_lower;
        upper_ad_reg <= a_reg * d_upper;
        lower_ad_reg <= a_reg * d_lower;
        upper_bc_reg <= b_reg * c_upper;
        lower_bc_reg <= b_reg * c_lower;
        re_reg <= part_ac_upper + part_ac_lower - part_bd_upper - part_bd_lower;
        im_reg <= part_ad_upper + part_ad_lower + part_bc_upper + part_bc_lower;
        out_re_reg <= !live ? 16'd0 : (re_round > LIMIT) ? 16'sd32767 :
            (re_round < -LIMIT) ? -16'sd32767 : re_round[15:0];
        out_im_reg <= !live ? 16'd0 : (im_round > LIMIT) ? 16'sd32767 :
            (im_round < -LIMIT) ? -16'sd32767 : im_round[15:0];
      end

      assign re_round = (re_reg + 33'sd16384) >>> 15;
      assign im_round = (im_reg + 33'sd16384) >>> 15;
      assign product_re[lane] = out_re_reg;
      assign product_im[lane] = out_im_reg;
    end
  endgenerate

  assign out_valid     = valid_reg[5];
  assign out_re        = product_re[0];
  assign out_im        = product_im[0];
  assign out_turned_re = product_re[1];
  assign out_turned_im = product_im[1];
  assign sink_done     = sink_done_reg;

endmodule
