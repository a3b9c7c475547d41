module dm_nco_slew (
    input              clk,
    input              rst_n,
    input      [  7:0] request,
    input      [255:0] whole_chips,
    input      [  7:0] long_code,
    input      [ 15:0] tag_in,
    output reg         result_valid,
    output reg [  2:0] result_channel,
    output reg [  1:0] result_tag,
    output reg [ 11:0] result_chip,
    output reg [  4:0] result_epoch,
    output reg [ 15:0] result_second
);

  `include "dm_defs.vh"

  localparam CHANNELS = 8;
  localparam DIVIDEND_W = 34;
  localparam QUOTIENT_W = 24;
  localparam STEPS_CHIP = DIVIDEND_W / 2;
  localparam STEPS_EPOCH = QUOTIENT_W / 2;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_CHIP = 2'd1;
  localparam [1:0] STATE_EPOCH = 2'd2;
  localparam [1:0] STATE_DONE = 2'd3;

  // 2^17 S L, a multiple of the whole phase range that makes a negative slew positive
  localparam [DIVIDEND_W-1:0] BIAS_E1 = 34'h31f380000;
  localparam [DIVIDEND_W-1:0] BIAS_GPS = 34'h09fd80000;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [4:0] count_reg;
  reg [4:0] count_next;
  reg [2:0] channel_reg;
  reg [2:0] channel_next;
  reg [1:0] tag_reg;
  reg [1:0] tag_next;
  reg long_reg;
  reg long_next;
  reg [DIVIDEND_W-1:0] dividend_reg;
  reg [DIVIDEND_W-1:0] dividend_next;
  reg [DIVIDEND_W-1:0] quotient_reg;
  reg [DIVIDEND_W-1:0] quotient_next;
  reg [11:0] remainder_reg;
  reg [11:0] remainder_next;
  reg [11:0] divisor_reg;
  reg [11:0] divisor_next;

  reg found;
  reg [2:0] pick;
  integer ch;


  wire [31:0] picked_whole = whole_chips[pick*32+:32];
  wire picked_long = long_code[pick];

  // the divisor is registered with each divide, so the subtractions start from registers
  wire [11:0] picked_length = picked_long ? `DM_GPS_CHIPS : `DM_E1_CHIPS;
  wire [11:0] period = long_reg ? `DM_GPS_SECONDARY : `DM_E1_SECONDARY;
  wire [DIVIDEND_W-1:0] picked_extended = {{(DIVIDEND_W - 32) {picked_whole[31]}}, picked_whole};
  wire [DIVIDEND_W-1:0] picked_bias = picked_long ? BIAS_GPS : BIAS_E1;

  // Two restoring steps per cycle. The remainder stays below the divisor, so a
  // trial is below twice the divisor and the sign of its 13-bit difference is
  // the compare.
  wire [12:0] trial_high = {remainder_reg, dividend_reg[DIVIDEND_W-1]};
  wire [12:0] high_difference = trial_high - {1'b0, divisor_reg};
  wire high_fits = !high_difference[12];
  wire [11:0] remainder_high = high_fits ? high_difference[11:0] : trial_high[11:0];
  wire [12:0] trial_low = {remainder_high, dividend_reg[DIVIDEND_W-2]};
  wire [12:0] low_difference = trial_low - {1'b0, divisor_reg};
  wire low_fits = !low_difference[12];
  wire [11:0] remainder_low = low_fits ? low_difference[11:0] : trial_low[11:0];

  always @(*) begin
    found = 1'b0;
    pick  = 3'd0;
    for (ch = CHANNELS - 1; ch >= 0; ch = ch - 1) begin
      if (request[ch]) begin
        found = 1'b1;
        pick  = ch[2:0];
      end
    end
  end

  always @(*) begin
    state_next = state_reg;
    count_next = count_reg;
    channel_next = channel_reg;
    tag_next = tag_reg;
    long_next = long_reg;
    dividend_next = dividend_reg;
    quotient_next = quotient_reg;
    remainder_next = remainder_reg;
    divisor_next = divisor_reg;

    case (state_reg)
      STATE_IDLE: begin
        if (found) begin
          state_next = STATE_CHIP;
          count_next = STEPS_CHIP[4:0];
          channel_next = pick;
          tag_next = tag_in[pick*2+:2];
          long_next = picked_long;
          dividend_next = picked_whole[31] ? picked_extended + picked_bias : picked_extended;
          quotient_next = {DIVIDEND_W{1'b0}};
          remainder_next = 12'd0;
          divisor_next = picked_length;
        end
      end

      STATE_CHIP, STATE_EPOCH: begin
        dividend_next = {dividend_reg[DIVIDEND_W-3:0], 2'b00};
        quotient_next = {quotient_reg[DIVIDEND_W-3:0], high_fits, low_fits};
        remainder_next = remainder_low;
        count_next = count_reg - 5'd1;
        if (count_reg == 5'd1) begin
          if (state_reg == STATE_CHIP) begin
            state_next = STATE_EPOCH;
            count_next = STEPS_EPOCH[4:0];
            dividend_next = {quotient_next[QUOTIENT_W-1:0], {(DIVIDEND_W - QUOTIENT_W) {1'b0}}};
            quotient_next = {DIVIDEND_W{1'b0}};
            remainder_next = 12'd0;
            divisor_next = period;
          end else begin
            state_next = STATE_DONE;
          end
        end
      end

      default: begin
        state_next = STATE_IDLE;
      end
    endcase
  end

  // chip remainder, kept through the epoch divide
  reg [11:0] chip_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      result_valid <= 1'b0;
    end else begin
      state_reg <= state_next;
      result_valid <= (state_reg == STATE_EPOCH) && (count_reg == 5'd1);
    end
  end

  always @(posedge clk) begin
    count_reg <= count_next;
    channel_reg <= channel_next;
    tag_reg <= tag_next;
    long_reg <= long_next;
    dividend_reg <= dividend_next;
    quotient_reg <= quotient_next;
    remainder_reg <= remainder_next;
    divisor_reg <= divisor_next;
    if ((state_reg == STATE_CHIP) && (count_reg == 5'd1)) begin
      chip_reg <= remainder_low;
    end
    result_channel <= channel_reg;
    result_tag <= tag_reg;
    result_chip <= chip_reg;
    result_epoch <= remainder_low[4:0];
    result_second <= quotient_next[15:0];
  end

endmodule
