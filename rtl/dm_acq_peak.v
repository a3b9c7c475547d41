module dm_acq_peak #(
    parameter POINTS = 16384
) (
    input                       clk,
    input                       rst_n,
    input                       start,
    input                       fold,
    output                      profile_read,
    output [$clog2(POINTS)-2:0] profile_addr,
    input  [              79:0] profile_rdata,
    output                      done,
    output [              31:0] peak_value,
    output [              15:0] peak_delay,
    output [               7:0] peak_bin,
    output [              31:0] second_value,
    output [              15:0] second_delay,
    output [               7:0] second_bin,
    output [              31:0] mean_power
);

  localparam LOG2_POINTS = $clog2(POINTS);
  localparam WORD_WIDTH = LOG2_POINTS - 1;
  localparam FOLD_BITS = 12;
  localparam [WORD_WIDTH-1:0] LAST_WORD = {WORD_WIDTH{1'b1}};
  localparam integer FOLD_LAST = (POINTS > 4096) ? 4095 : POINTS / 2 - 1;
  localparam [WORD_WIDTH-1:0] LAST_FOLD_WORD = FOLD_LAST[WORD_WIDTH-1:0];
  localparam [LOG2_POINTS-1:0] HALF = 1 << (LOG2_POINTS - 1);
  localparam [LOG2_POINTS-1:0] GUARD = 4;
  localparam SUM_WIDTH = 32 + LOG2_POINTS;

  // two scans: the first finds the peak and the sum, the second the largest
  // cell outside one chip of the peak
  reg                   scanning_reg;
  reg                   second_pass_reg;
  reg                   fold_reg;
  reg  [WORD_WIDTH-1:0] addr_reg;
  reg  [           3:0] drain_reg;
  reg                   done_reg;
  wire                  last_addr;

  assign last_addr = (addr_reg == (fold_reg ? LAST_FOLD_WORD : LAST_WORD));

  always @(posedge clk) begin
    if (!rst_n) begin
      scanning_reg    <= 1'b0;
      second_pass_reg <= 1'b0;
      drain_reg       <= 4'd0;
      done_reg        <= 1'b0;
      addr_reg        <= {WORD_WIDTH{1'b0}};
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        scanning_reg    <= 1'b1;
        second_pass_reg <= 1'b0;
        addr_reg        <= {WORD_WIDTH{1'b0}};
        fold_reg        <= fold;
      end else if (scanning_reg) begin
        addr_reg <= addr_reg + 1'b1;
        if (last_addr) begin
          scanning_reg <= 1'b0;
          drain_reg    <= 4'd1;
        end
      end else if (drain_reg != 4'd0) begin
        drain_reg <= drain_reg + 1'b1;
        if (drain_reg == 4'd6) begin
          drain_reg <= 4'd0;
          if (second_pass_reg) begin
            done_reg <= 1'b1;
          end else begin
            second_pass_reg <= 1'b1;
            scanning_reg    <= 1'b1;
            addr_reg        <= {WORD_WIDTH{1'b0}};
          end
        end
      end
    end
  end

  // cells of the word read
  reg                    data_valid_reg;
  reg                    word_valid_reg;
  reg  [ WORD_WIDTH-1:0] data_addr_reg;
  reg  [ WORD_WIDTH-1:0] word_addr_reg;
  reg  [           79:0] word_reg;
  wire [LOG2_POINTS-1:0] delay_low;
  wire [LOG2_POINTS-1:0] delay_high;
  wire [LOG2_POINTS-1:0] offset_low;
  wire [LOG2_POINTS-1:0] offset_high;
  wire [LOG2_POINTS-1:0] span_mask;
  wire [LOG2_POINTS-1:0] guard_top;
  wire                   near_low;
  wire                   near_high;
  wire                   use_low;
  wire                   use_high;
  wire                   high_wins;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_valid_reg <= 1'b0;
      word_valid_reg <= 1'b0;
    end else begin
      data_valid_reg <= scanning_reg;
      word_valid_reg <= data_valid_reg;
    end
  end

  always @(posedge clk) begin
    data_addr_reg <= addr_reg;
    word_addr_reg <= data_addr_reg;
    word_reg      <= profile_rdata;
  end

  // circular distance to the peak, over N delays or 4,096 when folded
  reg [           31:0] best_value_reg;
  reg [LOG2_POINTS-1:0] best_delay_reg;
  reg [            7:0] best_bin_reg;
  reg                   best_any_reg;
  reg [           31:0] peak_value_reg;
  reg [LOG2_POINTS-1:0] peak_delay_reg;
  reg [            7:0] peak_bin_reg;

  assign span_mask   = fold_reg ? {{(LOG2_POINTS - FOLD_BITS) {1'b0}}, {FOLD_BITS{1'b1}}} :
      {LOG2_POINTS{1'b1}};
  assign delay_low = {1'b0, word_addr_reg};
  assign delay_high = {1'b0, word_addr_reg} | HALF;
  assign offset_low = (delay_low - peak_delay_reg) & span_mask;
  assign offset_high = (delay_high - peak_delay_reg) & span_mask;
  assign guard_top = span_mask - GUARD + 1'b1;
  assign near_low = (offset_low <= GUARD) || (offset_low >= guard_top);
  assign near_high = (offset_high <= GUARD) || (offset_high >= guard_top);
  assign use_low = !(second_pass_reg && near_low);
  assign use_high = !fold_reg && !(second_pass_reg && near_high);
  assign high_wins = use_high && (!use_low || (word_reg[79:48] > word_reg[39:8]));

  // pair winner, lower delay on a tie
  reg                   cand_valid_reg;
  reg [           31:0] cand_value_reg;
  reg [LOG2_POINTS-1:0] cand_delay_reg;
  reg [            7:0] cand_bin_reg;
  reg [           32:0] pair_sum_reg;
  reg                   sum_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_reg <= 1'b0;
      sum_valid_reg  <= 1'b0;
    end else begin
      cand_valid_reg <= word_valid_reg && (use_low || use_high);
      sum_valid_reg  <= word_valid_reg && !second_pass_reg;
    end
  end

  always @(posedge clk) begin
    cand_value_reg <= high_wins ? word_reg[79:48] : word_reg[39:8];
    cand_delay_reg <= high_wins ? delay_high : delay_low;
    cand_bin_reg   <= high_wins ? word_reg[47:40] : word_reg[7:0];
    pair_sum_reg   <= {1'b0, word_reg[39:8]} + (fold_reg ? 33'd0 : {1'b0, word_reg[79:48]});
  end

  // running maximum
  wire replace = !best_any_reg || (cand_value_reg > best_value_reg) ||
      ((cand_value_reg == best_value_reg) && (cand_delay_reg < best_delay_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      best_any_reg <= 1'b0;
    end else if (start || (drain_reg == 4'd6 && !second_pass_reg)) begin
      best_any_reg <= 1'b0;
    end else if (cand_valid_reg && replace) begin
      best_any_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (start || (drain_reg == 4'd6 && !second_pass_reg)) begin
      best_value_reg <= 32'd0;
      best_delay_reg <= {LOG2_POINTS{1'b0}};
      best_bin_reg   <= 8'd0;
    end else if (cand_valid_reg && replace) begin
      best_value_reg <= cand_value_reg;
      best_delay_reg <= cand_delay_reg;
      best_bin_reg   <= cand_bin_reg;
    end
    if (drain_reg == 4'd6 && !second_pass_reg) begin
      peak_value_reg <= best_value_reg;
      peak_delay_reg <= best_delay_reg;
      peak_bin_reg   <= best_bin_reg;
    end
  end

  // sum of all cells, the carry into the upper part a cycle later
  reg  [          31:0] sum_low_reg;
  reg  [           1:0] carry_reg;
  reg  [SUM_WIDTH-33:0] sum_high_reg;
  wire [          33:0] sum_low_next;

  assign sum_low_next = {2'd0, sum_low_reg} + {1'b0, pair_sum_reg};

  always @(posedge clk) begin
    if (start) begin
      sum_low_reg  <= 32'd0;
      carry_reg    <= 2'd0;
      sum_high_reg <= {(SUM_WIDTH - 32) {1'b0}};
    end else begin
      if (sum_valid_reg) begin
        sum_low_reg <= sum_low_next[31:0];
        carry_reg   <= sum_low_next[33:32];
      end else begin
        carry_reg <= 2'd0;
      end
      sum_high_reg <= sum_high_reg + {{(SUM_WIDTH - 34) {1'b0}}, carry_reg};
    end
  end

  wire [SUM_WIDTH-1:0] sum_total = {sum_high_reg, sum_low_reg};
  wire [SUM_WIDTH-1:0] mean_wide = fold_reg ? (sum_total >> FOLD_BITS) : (sum_total >> LOG2_POINTS);
  wire unused_mean = ^mean_wide[SUM_WIDTH-1:32];

  assign profile_read = scanning_reg;
  assign profile_addr = addr_reg;
  assign done         = done_reg;
  assign peak_value   = peak_value_reg;
  assign peak_delay   = {{(16 - LOG2_POINTS) {1'b0}}, peak_delay_reg};
  assign peak_bin     = peak_bin_reg;
  assign second_value = best_value_reg;
  assign second_delay = {{(16 - LOG2_POINTS) {1'b0}}, best_delay_reg};
  assign second_bin   = best_bin_reg;
  assign mean_power   = mean_wide[31:0];

endmodule
