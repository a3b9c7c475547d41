module dm_bj #(
    parameter ENGINES = 4
) (
    input          clk,
    input          rst_n,
    input          feed_valid,
    input  [  4:0] feed_channel,
    input  [  7:0] feed_flags,
    input  [383:0] feed_sums,
    input  [ 63:0] feed_first_index,
    input  [ 17:0] feed_length,
    input  [  4:0] feed_epoch,
    input  [ 15:0] feed_second,
    input  [  7:0] feed_jumps,
    input  [  7:0] feed_slews,
    input  [511:0] ch_bj_cfg,
    input  [ 31:0] ch_bj_enable,
    input  [ 63:0] ch_pilot_replica,
    input  [511:0] trk_status,
    output         bj_valid,
    output [  4:0] bj_channel,
    output [  1:0] bj_dir,
    output [ 31:0] bj_verified,
    output [511:0] bj_status,
    output         bj_irq_jump,
    output         bj_irq_fail,
    output         m_evt_valid,
    input          m_evt_ready,
    output [ 63:0] m_evt_data,
    output         m_evt_last
);

  `include "dm_defs.vh"

  localparam NCH = 8 * ENGINES;
  localparam VALUE_W = 32;
  localparam SCALED_W = 16;
  localparam SQUARE_W = 31;
  localparam POWER_W = 32;
  localparam SHIFT_W = 5;
  localparam VALUES = 6;
  localparam SCALE_MSB = 14;
  localparam CFG_W = 16;

  // pilot value order in the capture register
  localparam VE_I = 0;
  localparam VE_Q = 1;
  localparam P_I = 2;
  localparam P_Q = 3;
  localparam VL_I = 4;
  localparam VL_Q = 5;

  // feed_sums words
  localparam SUM_VE = 0;
  localparam SUM_P = 4;
  localparam SUM_VL = 8;

  // CH_BJ fields
  localparam CFG_CN0_MIN_LSB = 12;

  // trk_status fields
  localparam CN0_W = 10;
  localparam CN0_FLOOR_BASE = 320;

  // stage valids, one bit per cycle after the beat
  reg  [                6:1] stage_reg;

  // capture
  reg  [                4:0] channel_reg;
  reg  [                7:0] flags_reg;
  reg  [                7:0] jumps_reg;
  reg  [                7:0] slews_reg;
  reg  [               63:0] first_reg;
  reg  [               17:0] length_reg;
  reg  [ VALUES*VALUE_W-1:0] value_reg;
  reg  [          CFG_W-1:0] cfg_reg;
  reg                        enable_reg;
  reg  [                1:0] replica_reg;
  reg  [               15:0] trk_word_reg;

  // scaling and powers
  reg  [        SHIFT_W-1:0] shift_reg;
  reg                        cn0_ok_reg;
  reg  [               31:0] end_low_reg;
  reg                        end_carry_reg;
  reg  [               31:0] end_high_reg;
  reg  [VALUES*SCALED_W-1:0] scaled_reg;
  reg  [VALUES*SQUARE_W-1:0] square_reg;
  reg  [        POWER_W-1:0] early_power_reg;
  reg  [        POWER_W-1:0] prompt_power_reg;
  reg  [        POWER_W-1:0] late_power_reg;

  // compares
  reg                        early_over_prompt_reg;
  reg                        early_over_late_reg;
  reg                        late_over_prompt_reg;
  reg                        late_over_early_reg;
  reg                        prompt_over_early_reg;
  reg                        prompt_over_late_reg;

  wire                       feed_present = {1'b0, feed_channel} < NCH[5:0];
  wire                       capture = feed_valid & feed_present;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= 6'd0;
    end else begin
      stage_reg <= {stage_reg[5:1], capture};
    end
  end

  // The fields of a beat stay in the capture registers until its decision,
  // because the next beat comes at least 16 cycles later.
  always @(posedge clk) begin
    if (capture) begin
      channel_reg <= feed_channel;
      flags_reg <= feed_flags;
      jumps_reg <= feed_jumps;
      slews_reg <= feed_slews;
      first_reg <= feed_first_index;
      length_reg <= feed_length;
      value_reg <= {
        feed_sums[VALUE_W*(SUM_VL+1)+:VALUE_W],
        feed_sums[VALUE_W*SUM_VL+:VALUE_W],
        feed_sums[VALUE_W*(SUM_P+1)+:VALUE_W],
        feed_sums[VALUE_W*SUM_P+:VALUE_W],
        feed_sums[VALUE_W*(SUM_VE+1)+:VALUE_W],
        feed_sums[VALUE_W*SUM_VE+:VALUE_W]
      };
      cfg_reg <= ch_bj_cfg[CFG_W*feed_channel+:CFG_W];
      enable_reg <= ch_bj_enable[feed_channel];
      replica_reg <= ch_pilot_replica[2*feed_channel+:2];
      trk_word_reg <= trk_status[16*feed_channel+:16];
    end
  end

  // common shift
  reg     [VALUE_W-2:0] magnitude_or;
  reg     [SHIFT_W-1:0] msb_index;
  reg     [VALUE_W-1:0] value;
  integer               k;
  always @(*) begin
    magnitude_or = {(VALUE_W - 1) {1'b0}};
    for (k = 0; k < VALUES; k = k + 1) begin
      value        = value_reg[VALUE_W*k+:VALUE_W];
      magnitude_or = magnitude_or | (value[VALUE_W-2:0] ^ {(VALUE_W - 1) {value[VALUE_W-1]}});
    end
    msb_index = {SHIFT_W{1'b0}};
    for (k = 0; k < VALUE_W - 1; k = k + 1) begin
      if (magnitude_or[k]) begin
        msb_index = k[SHIFT_W-1:0];
      end
    end
  end

  wire [CN0_W:0] cn0_floor = CN0_FLOOR_BASE[CN0_W:0] + {2'b00, cfg_reg[CFG_CN0_MIN_LSB+:4], 5'd0};

  always @(posedge clk) begin
    if (stage_reg[1]) begin
      shift_reg <= (msb_index > SCALE_MSB) ? msb_index - SCALE_MSB[SHIFT_W-1:0] : {SHIFT_W{1'b0}};
      cn0_ok_reg <= {1'b0, trk_word_reg[CN0_W-1:0]} >= cn0_floor;
      {end_carry_reg, end_low_reg} <= {1'b0, first_reg[31:0]} + {15'd0, length_reg};
    end
  end

  // scale and square
  reg [VALUES*SCALED_W-1:0] scaled_next;
  reg [VALUES*SQUARE_W-1:0] square_next;

  genvar g;
  generate
    for (g = 0; g < VALUES; g = g + 1) begin : g_value
      wire        [   VALUE_W-1:0] shifted = $signed(value_reg[VALUE_W*g+:VALUE_W]) >>> shift_reg;
      wire signed [  SCALED_W-1:0] operand = scaled_reg[SCALED_W*g+:SCALED_W];
      wire signed [2*SCALED_W-1:0] product = operand * operand;

      always @(*) begin
        scaled_next[SCALED_W*g+:SCALED_W] = shifted[SCALED_W-1:0];
        square_next[SQUARE_W*g+:SQUARE_W] = product[SQUARE_W-1:0];
      end

      // the scaled value fits in 16 bits and its square is never negative
      wire unused_bits = &{1'b0, shifted[VALUE_W-1:SCALED_W], product[2*SCALED_W-1]};
    end
  endgenerate

  always @(posedge clk) begin
    if (stage_reg[2]) begin
      scaled_reg   <= scaled_next;
      end_high_reg <= first_reg[63:32] + {31'd0, end_carry_reg};
    end
    if (stage_reg[3]) begin
      square_reg <= square_next;
    end
  end

  // powers
  always @(posedge clk) begin
    if (stage_reg[4]) begin
      early_power_reg  <= {1'b0, square_reg[SQUARE_W*VE_I+:SQUARE_W]} +
                          {1'b0, square_reg[SQUARE_W*VE_Q+:SQUARE_W]};
      prompt_power_reg <= {1'b0, square_reg[SQUARE_W*P_I+:SQUARE_W]} +
                          {1'b0, square_reg[SQUARE_W*P_Q+:SQUARE_W]};
      late_power_reg   <= {1'b0, square_reg[SQUARE_W*VL_I+:SQUARE_W]} +
                          {1'b0, square_reg[SQUARE_W*VL_Q+:SQUARE_W]};
    end
  end

  // compares
  always @(posedge clk) begin
    if (stage_reg[5]) begin
      early_over_prompt_reg <= early_power_reg > prompt_power_reg;
      early_over_late_reg   <= early_power_reg > late_power_reg;
      late_over_prompt_reg  <= late_power_reg > prompt_power_reg;
      late_over_early_reg   <= late_power_reg > early_power_reg;
      prompt_over_early_reg <= prompt_power_reg > early_power_reg;
      prompt_over_late_reg  <= prompt_power_reg > late_power_reg;
    end
  end

  // decisions and channel state
  wire        evt_push;
  wire [ 7:0] evt_code;
  wire [ 1:0] evt_dir;
  wire [ 5:0] evt_early;
  wire [ 5:0] evt_late;
  wire [15:0] evt_status;
  wire [ 4:0] evt_run;
  wire [12:0] evt_window;

  dm_bj_chan #(
      .ENGINES(ENGINES)
  ) u_chan (
      .clk              (clk),
      .rst_n            (rst_n),
      .read_valid       (stage_reg[5]),
      .decide_valid     (stage_reg[6]),
      .channel          (channel_reg),
      .flags            (flags_reg),
      .jumps            (jumps_reg),
      .cfg              (cfg_reg[11:0]),
      .enable           (enable_reg),
      .replica          (replica_reg),
      .cn0_ok           (cn0_ok_reg),
      .early_over_prompt(early_over_prompt_reg),
      .early_over_late  (early_over_late_reg),
      .late_over_prompt (late_over_prompt_reg),
      .late_over_early  (late_over_early_reg),
      .prompt_over_early(prompt_over_early_reg),
      .prompt_over_late (prompt_over_late_reg),
      .ch_bj_enable     (ch_bj_enable),
      .bj_valid         (bj_valid),
      .bj_channel       (bj_channel),
      .bj_dir           (bj_dir),
      .bj_verified      (bj_verified),
      .bj_status        (bj_status),
      .bj_irq_jump      (bj_irq_jump),
      .bj_irq_fail      (bj_irq_fail),
      .evt_push         (evt_push),
      .evt_code         (evt_code),
      .evt_dir          (evt_dir),
      .evt_early        (evt_early),
      .evt_late         (evt_late),
      .evt_status       (evt_status),
      .evt_run          (evt_run),
      .evt_window       (evt_window)
  );

  // event records
  dm_bj_evt u_evt (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (evt_push),
      .push_code   (evt_code),
      .push_channel(channel_reg),
      .push_index  ({end_high_reg, end_low_reg}),
      .push_dir    (evt_dir),
      .push_jumps  (jumps_reg),
      .push_slews  (slews_reg),
      .push_early  (evt_early),
      .push_late   (evt_late),
      .push_status (evt_status),
      .push_powers ({late_power_reg, prompt_power_reg, early_power_reg}),
      .push_shift  (shift_reg),
      .push_trk    (trk_word_reg),
      .push_cfg    (cfg_reg),
      .push_replica(replica_reg),
      .push_run    (evt_run),
      .push_window (evt_window),
      .push_length (length_reg),
      .m_evt_valid (m_evt_valid),
      .m_evt_ready (m_evt_ready),
      .m_evt_data  (m_evt_data),
      .m_evt_last  (m_evt_last)
  );

  // code and secondary counts are for dm_sync
  wire unused_feed = &{
      1'b0, feed_epoch, feed_second, feed_sums[383:320], feed_sums[255:192], feed_sums[127:64]
  };

endmodule
