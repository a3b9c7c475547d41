module dm_acq_ncoh #(
    parameter POINTS = 16384
) (
    input                       clk,
    input                       rst_n,
    input                       fft_sync,
    input  [              15:0] fft_re,
    input  [              15:0] fft_im,
    input  [              15:0] fft_turned_re,
    input  [              15:0] fft_turned_im,
    input                       flip,
    input                       frame_inverse,
    input                       frame_first,
    input                       frame_last,
    input                       frame_odd,
    input                       frame_fold,
    input                       frame_profile_first,
    input  [               7:0] frame_bin,
    output                      frame_done,
    input                       peak_read,
    input  [$clog2(POINTS)-2:0] peak_addr,
    output [              79:0] peak_rdata
);

  localparam LOG2_POINTS = $clog2(POINTS);
  localparam WORD_WIDTH = LOG2_POINTS - 1;
  localparam WORDS = POINTS / 2;
  localparam [LOG2_POINTS-1:0] LAST_SAMPLE = {LOG2_POINTS{1'b1}};
  localparam DONE_DELAY = 12;

  function [WORD_WIDTH-1:0] bit_reverse;
    input [WORD_WIDTH-1:0] value;
    integer b;
    begin
      bit_reverse = {WORD_WIDTH{1'b0}};
      for (b = 0; b < WORD_WIDTH; b = b + 1) begin
        bit_reverse[b] = value[WORD_WIDTH-1-b];
      end
    end
  endfunction

  // frame settings, taken at the transform's output sync
  reg       taken_inverse_reg;
  reg [5:0] taken_flags_reg;
  reg [7:0] taken_bin_reg;
  reg [3:0] sync_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sync_reg          <= 4'd0;
      taken_inverse_reg <= 1'b0;
    end else begin
      sync_reg <= {sync_reg[2:0], fft_sync};
      if (fft_sync) begin
        taken_inverse_reg <= frame_inverse;
      end
    end
  end

  always @(posedge clk) begin
    if (fft_sync) begin
      taken_flags_reg <= {
        frame_first, frame_last, frame_odd, frame_fold, frame_profile_first, 1'b0
      };
      taken_bin_reg <= frame_bin;
    end
  end

  wire        unused_flag = taken_flags_reg[0];

  // |y|^2 / 8 in each lane
  // Each square is taken as y times its upper byte and y times its lower
  // byte, and the four products are added in the next stage, so no stage
  // holds a whole 16 by 16 multiply.
  wire [31:0] lane_power                       [0:1];
  reg         flip_reg;
  reg  [31:0] power_reg;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      reg        [15:0] y_re_reg;
      reg        [15:0] y_im_reg;
      reg signed [23:0] re_upper_reg;
      reg signed [24:0] re_lower_reg;
      reg signed [23:0] im_upper_reg;
      reg signed [24:0] im_lower_reg;
      reg        [31:0] square_reg;
      wire       [33:0] power_sum;

      always @(posedge clk) begin
        y_re_reg     <= (lane == 0) ? fft_re : fft_turned_re;
        y_im_reg     <= (lane == 0) ? fft_im : fft_turned_im;
        re_upper_reg <= $signed(y_re_reg) * $signed(y_re_reg[15:8]);
        re_lower_reg <= $signed(y_re_reg) * $signed({1'b0, y_re_reg[7:0]});
        im_upper_reg <= $signed(y_im_reg) * $signed(y_im_reg[15:8]);
        im_lower_reg <= $signed(y_im_reg) * $signed({1'b0, y_im_reg[7:0]});
        square_reg   <= {3'd0, power_sum[31:3]};
      end

      assign power_sum = {{2{re_upper_reg[23]}}, re_upper_reg, 8'd0} +
          {{9{re_lower_reg[24]}}, re_lower_reg} + {{2{im_upper_reg[23]}}, im_upper_reg, 8'd0} +
          {{9{im_lower_reg[24]}}, im_lower_reg};
      wire unused_power = ^{power_sum[33:32], power_sum[2:0]};

      assign lane_power[lane] = square_reg;
    end
  endgenerate

  // the frame keeps lane 0's power, or with FLIP the larger of the two
  always @(posedge clk) begin
    if (!rst_n) begin
      flip_reg <= 1'b0;
    end else begin
      flip_reg <= flip;
    end
  end

  always @(posedge clk) begin
    power_reg <= (flip_reg && (lane_power[1] > lane_power[0])) ? lane_power[1] : lane_power[0];
  end

  // position of the power sample in the frame
  reg                    active_reg;
  reg  [LOG2_POINTS-1:0] pos_reg;
  reg                    first_reg;
  reg                    last_reg;
  reg                    odd_reg;
  reg                    fold_reg;
  reg                    profile_first_reg;
  reg  [            7:0] bin_reg;
  wire [LOG2_POINTS-1:0] pos;
  wire                   sample_valid;

  assign pos          = sync_reg[3] ? {LOG2_POINTS{1'b0}} : pos_reg + 1'b1;
  assign sample_valid = sync_reg[3] || (active_reg && pos != {LOG2_POINTS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      pos_reg    <= {LOG2_POINTS{1'b0}};
    end else begin
      pos_reg <= pos;
      if (sync_reg[3]) begin
        active_reg <= taken_inverse_reg;
      end else if (pos == LAST_SAMPLE) begin
        active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (sync_reg[3]) begin
      {first_reg, last_reg, odd_reg, fold_reg, profile_first_reg} <= taken_flags_reg[5:1];
      bin_reg <= taken_bin_reg;
    end
  end

  // even positions read the map word, odd positions complete the pair. The
  // frame's flags reach their registers one sample late, so position 0
  // takes them straight from the sync.
  wire sample_live = sample_valid && (sync_reg[3] ? taken_inverse_reg : active_reg);
  wire even = !pos[0];
  wire [WORD_WIDTH-1:0] word = bit_reverse(pos[LOG2_POINTS-1:1]);
  reg [31:0] hold_reg;

  reg p_valid_reg;
  reg [WORD_WIDTH-1:0] p_word_reg;
  reg [63:0] p_pair_reg;
  reg [63:0] p_old_reg;
  reg p_last_reg;
  reg p_fold_reg;
  reg p_group_end_reg;
  reg p_profile_first_reg;
  reg [7:0] p_bin_reg;

  reg s_valid_reg;
  reg [WORD_WIDTH-1:0] s_word_reg;
  reg [63:0] s_sum_reg;
  reg s_last_reg;
  reg s_fold_reg;
  reg s_group_end_reg;
  reg s_profile_first_reg;
  reg [7:0] s_bin_reg;

  wire [63:0] map_rdata;
  wire map_read;
  wire map_write;
  wire [WORD_WIDTH-1:0] map_addr;

  always @(posedge clk) begin
    if (sample_live && even) begin
      hold_reg <= power_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      p_valid_reg <= 1'b0;
      s_valid_reg <= 1'b0;
    end else begin
      p_valid_reg <= sample_live && !even;
      s_valid_reg <= p_valid_reg;
    end
  end

  // odd dwells are N/2 late, so their two delays trade places
  always @(posedge clk) begin
    if (sample_live && !even) begin
      p_word_reg          <= bit_reverse(pos[LOG2_POINTS-1:1]);
      p_pair_reg          <= odd_reg ? {hold_reg, power_reg} : {power_reg, hold_reg};
      p_old_reg           <= first_reg ? 64'd0 : map_rdata;
      p_last_reg          <= last_reg;
      p_fold_reg          <= fold_reg;
      p_group_end_reg     <= pos[1];
      p_profile_first_reg <= profile_first_reg;
      p_bin_reg           <= bin_reg;
    end
    s_word_reg          <= p_word_reg;
    s_sum_reg[31:0]     <= p_pair_reg[31:0] + p_old_reg[31:0];
    s_sum_reg[63:32]    <= p_pair_reg[63:32] + p_old_reg[63:32];
    s_last_reg          <= p_last_reg;
    s_fold_reg          <= p_fold_reg;
    s_group_end_reg     <= p_group_end_reg;
    s_profile_first_reg <= p_profile_first_reg;
    s_bin_reg           <= p_bin_reg;
  end

  assign map_read  = sample_live && even && !(sync_reg[3] ? taken_flags_reg[5] : first_reg);
  assign map_write = s_valid_reg && !s_last_reg;
  assign map_addr  = map_write ? s_word_reg : word;

  dm_ram_sp #(
      .WIDTH     (64),
      .DEPTH     (WORDS),
      .ADDR_WIDTH(WORD_WIDTH)
  ) u_map (
      .clk  (clk),
      .en   (map_read || map_write),
      .we   (map_write),
      .addr (map_addr),
      .wdata(s_sum_reg),
      .rdata(map_rdata)
  );

  // delay profile: largest value over Doppler per delay and its bin
  wire                  profile_read;
  reg                   profile_write;
  reg  [WORD_WIDTH-1:0] profile_addr;
  reg  [          79:0] profile_wdata;
  wire [          79:0] profile_rdata;

  reg                   r_valid_reg;
  reg                   r_group_end_reg;
  reg                   r_profile_first_reg;
  reg  [           7:0] r_bin_reg;
  reg  [WORD_WIDTH-1:0] r_word_reg;
  reg  [          63:0] r_sum_reg;
  reg  [          79:0] old_reg;
  reg                   w_valid_reg;
  reg  [WORD_WIDTH-1:0] w_word_reg;
  reg  [          79:0] w_data_reg;

  reg                   group_valid_reg;
  reg  [          31:0] pair_max_reg;
  reg                   pair_end_reg;
  reg  [          31:0] group_max_reg;
  reg                   final_valid_reg;
  reg  [          31:0] final_reg;
  reg                   fold_first_reg;
  reg  [          79:0] fold_old_reg;
  reg  [           7:0] fold_bin_reg;
  reg  [WORD_WIDTH-1:0] fold_word_reg;
  reg  [WORD_WIDTH-1:0] group_word_reg;
  reg                   pair_first_reg;
  reg  [           7:0] pair_bin_reg;
  reg                   fold_write_reg;
  reg  [WORD_WIDTH-1:0] fold_write_word_reg;
  reg  [          79:0] fold_data_reg;
  reg                   read_data_reg;

  wire [          31:0] pair_max;
  wire                  keep_low;
  wire                  keep_high;
  wire                  fold_keep;

  // the profile is read while the pair's sum is formed, and a folded group
  // reads it once, on its first pair
  assign profile_read = p_valid_reg && p_last_reg && (!p_fold_reg || !p_group_end_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg     <= 1'b0;
      w_valid_reg     <= 1'b0;
      group_valid_reg <= 1'b0;
      pair_end_reg    <= 1'b0;
      final_valid_reg <= 1'b0;
      fold_write_reg  <= 1'b0;
      read_data_reg   <= 1'b0;
    end else begin
      read_data_reg   <= profile_read;
      r_valid_reg     <= s_valid_reg && s_last_reg && !s_fold_reg;
      w_valid_reg     <= r_valid_reg;
      group_valid_reg <= s_valid_reg && s_last_reg && s_fold_reg;
      pair_end_reg    <= group_valid_reg && r_group_end_reg;
      final_valid_reg <= pair_end_reg;
      fold_write_reg  <= final_valid_reg;
    end
  end

  // pair mode: compare each entry with its stored cell
  always @(posedge clk) begin
    if (read_data_reg) begin
      old_reg <= profile_rdata;
    end
    r_group_end_reg     <= s_group_end_reg;
    r_profile_first_reg <= s_profile_first_reg;
    r_bin_reg           <= s_bin_reg;
    r_word_reg          <= s_word_reg;
    r_sum_reg           <= s_sum_reg;
    w_word_reg          <= r_word_reg;
    w_data_reg[39:0]    <= keep_low ? old_reg[39:0] : {r_sum_reg[31:0], r_bin_reg};
    w_data_reg[79:40]   <= keep_high ? old_reg[79:40] : {r_sum_reg[63:32], r_bin_reg};
  end

  assign keep_low  = !r_profile_first_reg && (r_sum_reg[31:0] <= old_reg[39:8]);
  assign keep_high = !r_profile_first_reg && (r_sum_reg[63:32] <= old_reg[79:48]);

  // fold mode: largest of the group's four values, then one compare
  assign pair_max  = (r_sum_reg[63:32] > r_sum_reg[31:0]) ? r_sum_reg[63:32] : r_sum_reg[31:0];

  always @(posedge clk) begin
    if (group_valid_reg) begin
      pair_max_reg <= pair_max;
      if (!r_group_end_reg) begin
        group_word_reg <= r_word_reg;
        pair_first_reg <= r_profile_first_reg;
        pair_bin_reg   <= r_bin_reg;
      end
    end
    if (group_valid_reg && !r_group_end_reg) begin
      group_max_reg <= pair_max;
    end
    // the next group's read lands in old_reg one cycle later
    if (pair_end_reg) begin
      final_reg      <= (pair_max_reg > group_max_reg) ? pair_max_reg : group_max_reg;
      fold_old_reg   <= old_reg;
      fold_word_reg  <= group_word_reg;
      fold_first_reg <= pair_first_reg;
      fold_bin_reg   <= pair_bin_reg;
    end
    if (final_valid_reg) begin
      fold_write_word_reg <= fold_word_reg;
      fold_data_reg       <= fold_keep ? fold_old_reg : {40'd0, final_reg, fold_bin_reg};
    end
  end

  assign fold_keep = !fold_first_reg && (final_reg <= fold_old_reg[39:8]);

  always @(*) begin
    profile_write = 1'b0;
    profile_addr  = p_word_reg;
    profile_wdata = w_data_reg;
    if (w_valid_reg) begin
      profile_write = 1'b1;
      profile_addr  = w_word_reg;
    end else if (fold_write_reg) begin
      profile_write = 1'b1;
      profile_addr  = fold_write_word_reg;
      profile_wdata = fold_data_reg;
    end else if (peak_read) begin
      profile_addr = peak_addr;
    end
  end

  dm_ram_sp #(
      .WIDTH     (80),
      .DEPTH     (WORDS),
      .ADDR_WIDTH(WORD_WIDTH)
  ) u_profile (
      .clk  (clk),
      .en   (profile_read || profile_write || peak_read),
      .we   (profile_write),
      .addr (profile_addr),
      .wdata(profile_wdata),
      .rdata(profile_rdata)
  );

  assign peak_rdata = profile_rdata;

  // frame end, after the last write has left the pipeline
  reg [DONE_DELAY-1:0] done_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= {DONE_DELAY{1'b0}};
    end else begin
      done_reg <= {done_reg[DONE_DELAY-2:0], sample_live && (pos == LAST_SAMPLE)};
    end
  end

  assign frame_done = done_reg[DONE_DELAY-1];

endmodule
