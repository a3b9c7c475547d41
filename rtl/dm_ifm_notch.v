`include "dm_defs.vh"
`include "dm_ifm_defs.vh"

module dm_ifm_notch (
    input                                       clk,
    input                                       rst_n,
    input                                       clear,
    input             [                    2:0] slot,
    input                                       step,
    input                                       in_valid,
    input  signed     [      `DM_IFM_SEC_W-1:0] in_i,
    input  signed     [      `DM_IFM_SEC_W-1:0] in_q,
    input                                       in_blank,
    // reserved bits of IFM_NOTCH_A are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input             [`DM_IFM_NOTCH_CFG_W-1:0] cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input                                       restart,
    output reg                                  out_valid,
    output reg signed [      `DM_IFM_SEC_W-1:0] out_i,
    output reg signed [      `DM_IFM_SEC_W-1:0] out_q,
    output reg                                  out_blank,
    output reg                                  detect,
    output reg        [     `DM_IFM_FREQ_W-1:0] freq,
    output reg        [    `DM_IFM_RATIO_W-1:0] ratio
);

  localparam SAMPLE_W = `DM_IFM_SEC_W;
  localparam PROD_W = 2 * SAMPLE_W;
  localparam HALF_W = SAMPLE_W / 2;
  localparam PARTIAL_W = SAMPLE_W + HALF_W;
  localparam SUM_W = PROD_W + 1;
  localparam WIDE_W = SAMPLE_W + 2;
  localparam COEF_FRAC = 15;
  localparam POWER_W = 32;
  localparam DIFF_W = POWER_W + 1;
  localparam LOG_W = 13;
  localparam RHO_W = LOG_W + 1;
  localparam THETA_W = 32;
  localparam DELTA_W = 25;
  localparam GRAD_SHIFT = 30;
  localparam SCALED_W = SUM_W + GRAD_SHIFT;
  localparam COUNT_W = 18;
  localparam WARM_W = 18;
  localparam WARM_EXTRA = 2;
  localparam HOLD_W = 8;
  localparam LAST_STAGE = 15;

  localparam VEC_W = 20;
  localparam ANGLE_W = 24;
  localparam VEC_FRAC_DROP = 3;
  localparam signed [VEC_W-1:0] CORDIC_X0 = 20'sd159188;
  localparam signed [SAMPLE_W-1:0] COEF_MAX = 16'sd32767;
  localparam signed [SAMPLE_W-1:0] COEF_INIT = 16'sd32767;

  // settings fields
  localparam POLE_LSB = 0;
  localparam [3:0] POLE_MAX = 4'd14;
  localparam AVG_LSB = 4;
  localparam STEP_ACQ_LSB = 8;
  localparam POLE_ACQ_LSB = 13;
  localparam STEP_TRK_LSB = 16;
  localparam HOLD_LSB = 24;
  localparam SET_LSB = 32;
  localparam CLEAR_LSB = 48;
  localparam FRONT_CFG_W = 4 + 3;
  localparam LATE_CFG_W = 4 + 5 + 5 + HOLD_W + 16 + 16;

  reg         [              LAST_STAGE:1] stage_reg;
  reg         [            LAST_STAGE-1:8] live_reg;
  reg         [              LAST_STAGE:8] kept_reg;

  // input sample and settings
  reg signed  [              SAMPLE_W-1:0] x_i_reg;
  reg signed  [              SAMPLE_W-1:0] x_q_reg;
  reg                                      blank_reg;
  reg                                      blank_late_reg;
  reg         [FRONT_CFG_W+LATE_CFG_W-1:0] cfg_reg;
  reg         [            LATE_CFG_W-1:0] cfg_late_reg;

  // output filter (a) and acquisition filter (b)
  reg signed  [              SAMPLE_W-1:0] operand_a0_reg;
  reg signed  [              SAMPLE_W-1:0] operand_b0_reg;
  reg signed  [              SAMPLE_W-1:0] operand_a1_reg;
  reg signed  [              SAMPLE_W-1:0] operand_b1_reg;
  reg signed  [             PARTIAL_W-1:0] partial_high0_reg;
  reg signed  [             PARTIAL_W-1:0] partial_low0_reg;
  reg signed  [             PARTIAL_W-1:0] partial_high1_reg;
  reg signed  [             PARTIAL_W-1:0] partial_low1_reg;
  reg signed  [                PROD_W-1:0] product0_reg;
  reg signed  [                PROD_W-1:0] product1_reg;
  reg                                      subtract_reg;
  reg signed  [                   SUM_W:0] biased_reg;
  reg signed  [              SAMPLE_W-1:0] coef_i_reg;
  reg signed  [              SAMPLE_W-1:0] coef_q_reg;
  reg signed  [              SAMPLE_W-1:0] pred_a_i_reg;
  reg signed  [              SAMPLE_W-1:0] pred_b_i_reg;
  reg signed  [              SAMPLE_W-1:0] pred_b_q_reg;
  reg signed  [              SAMPLE_W-1:0] y_a_i_reg;
  reg signed  [              SAMPLE_W-1:0] y_a_q_reg;
  reg signed  [              SAMPLE_W-1:0] y_b_i_reg;
  reg signed  [              SAMPLE_W-1:0] y_b_q_reg;
  reg signed  [              SAMPLE_W-1:0] y_late_i_reg;
  reg signed  [              SAMPLE_W-1:0] y_late_q_reg;
  reg signed  [              SAMPLE_W-1:0] eff_a_i_reg;
  reg signed  [              SAMPLE_W-1:0] eff_a_q_reg;
  reg signed  [              SAMPLE_W-1:0] eff_b_i_reg;
  reg signed  [              SAMPLE_W-1:0] eff_b_q_reg;
  reg signed  [              SAMPLE_W-1:0] w_a_i_reg;
  reg signed  [              SAMPLE_W-1:0] w_a_q_reg;
  reg signed  [              SAMPLE_W-1:0] w_b_i_reg;
  reg signed  [              SAMPLE_W-1:0] w_b_q_reg;

  // power, ratio and detection
  reg         [               POWER_W-1:0] power_x_reg;
  reg         [               POWER_W-1:0] power_y_reg;
  reg signed  [                DIFF_W-1:0] pin_diff_reg;
  reg signed  [                DIFF_W-1:0] pout_diff_reg;
  reg signed  [                DIFF_W-1:0] pin_step_reg;
  reg signed  [                DIFF_W-1:0] pout_step_reg;
  reg         [               POWER_W-1:0] pin_reg;
  reg         [               POWER_W-1:0] pout_reg;
  reg         [                 LOG_W-1:0] log_in_reg;
  reg         [                 LOG_W-1:0] log_out_reg;
  reg signed  [                 RHO_W-1:0] rho_reg;
  reg                                      detect_reg;
  reg         [               COUNT_W-1:0] count_reg;
  reg         [                WARM_W-1:0] warm_reg;
  reg         [                WARM_W-1:0] warm_end_reg;
  reg                                      settled_reg;

  // adaptation
  reg signed  [                 SUM_W-1:0] grad_reg;
  reg signed  [              SCALED_W-1:0] shifted_reg;
  reg signed  [               DELTA_W-1:0] delta_reg;
  reg         [               THETA_W-1:0] theta_reg;

  // coefficient cordic
  reg signed  [                 VEC_W-1:0] seed_x_reg;
  reg signed  [                 VEC_W-1:0] seed_y_reg;
  reg signed  [               ANGLE_W-1:0] seed_z_reg;
  reg signed  [                 VEC_W-1:0] seed_prev_x_reg;
  reg signed  [                 VEC_W-1:0] seed_prev_y_reg;
  reg signed  [               ANGLE_W-1:0] seed_prev_z_reg;
  reg signed  [                 VEC_W-1:0] seed_pick_x_reg;
  reg signed  [                 VEC_W-1:0] seed_pick_y_reg;
  reg signed  [               ANGLE_W-1:0] seed_pick_z_reg;
  reg signed  [                 VEC_W-1:0] vec_x_reg;
  reg signed  [                 VEC_W-1:0] vec_y_reg;
  reg signed  [               ANGLE_W-1:0] vec_z_reg;
  reg         [                       2:0] pair_reg;
  reg                                      seeding_reg;
  reg signed  [               ANGLE_W-1:0] first_atan_reg;
  reg signed  [               ANGLE_W-1:0] second_atan_reg;

  wire                                     start = in_valid && (slot == 3'd0);
  wire                                     flush = !rst_n || clear;

  wire        [                       3:0] pole;
  wire        [                       2:0] pole_acq;
  wire        [            LATE_CFG_W-1:0] cfg_late;
  wire        [                       3:0] avg_late;
  wire        [                       4:0] step_acq;
  wire        [                       4:0] step_trk;
  wire        [                HOLD_W-1:0] hold;
  wire signed [                 RHO_W+1:0] set_level;
  wire signed [                 RHO_W+1:0] clear_level;

  assign {pole, pole_acq, cfg_late} = cfg_reg;
  assign {avg_late, step_acq, step_trk, hold, set_level, clear_level} = cfg_late_reg;

  function signed [SAMPLE_W-1:0] saturate;
    input signed [SUM_W:0] value;
    begin
      if (value > $signed({{(SUM_W - SAMPLE_W + 2) {1'b0}}, {(SAMPLE_W - 1) {1'b1}}})) begin
        saturate = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
      end else if (value < $signed(
              {{(SUM_W - SAMPLE_W + 2) {1'b1}}, {(SAMPLE_W - 1) {1'b0}}}
          )) begin
        saturate = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
      end else begin
        saturate = value[SAMPLE_W-1:0];
      end
    end
  endfunction

  function [LOG_W-1:0] log2_power;
    input [POWER_W-1:0] power;
    reg [4:0] lead;
    reg [7:0] mantissa;
    // only the eight bits below the leading one are kept
    /* verilator lint_off UNUSEDSIGNAL */
    reg [POWER_W+7:0] padded;
    /* verilator lint_on UNUSEDSIGNAL */
    integer bit_index;
    begin
      lead = 5'd0;
      for (bit_index = 0; bit_index < POWER_W; bit_index = bit_index + 1) begin
        if (power[bit_index]) begin
          lead = bit_index[4:0];
        end
      end
      padded = {power, 8'd0} >> lead;
      mantissa = padded[7:0];
      log2_power = {lead, mantissa};
    end
  endfunction

  function signed [ANGLE_W-1:0] atan_step;
    input [3:0] index;
    begin
      case (index)
        4'd0: atan_step = 24'sd2097152;
        4'd1: atan_step = 24'sd1238021;
        4'd2: atan_step = 24'sd654136;
        4'd3: atan_step = 24'sd332050;
        4'd4: atan_step = 24'sd166669;
        4'd5: atan_step = 24'sd83416;
        4'd6: atan_step = 24'sd41718;
        4'd7: atan_step = 24'sd20860;
        4'd8: atan_step = 24'sd10430;
        4'd9: atan_step = 24'sd5215;
        4'd10: atan_step = 24'sd2608;
        4'd11: atan_step = 24'sd1304;
        4'd12: atan_step = 24'sd652;
        4'd13: atan_step = 24'sd326;
        4'd14: atan_step = 24'sd163;
        default: atan_step = 24'sd81;
      endcase
    end
  endfunction

  function signed [SAMPLE_W-1:0] coef_from_vector;
    input signed [VEC_W-1:0] value;
    reg signed [VEC_W:0] rounded;
    begin
      rounded = ($signed({value[VEC_W-1], value}) + 21'sd4) >>> VEC_FRAC_DROP;
      if (rounded > $signed({{(VEC_W - SAMPLE_W + 1) {1'b0}}, COEF_MAX})) begin
        coef_from_vector = COEF_MAX;
      end else if (rounded < -$signed({{(VEC_W - SAMPLE_W + 1) {1'b0}}, COEF_MAX})) begin
        coef_from_vector = -COEF_MAX;
      end else begin
        coef_from_vector = rounded[SAMPLE_W-1:0];
      end
    end
  endfunction

  // cordic seed of an angle
  function [2*VEC_W+ANGLE_W-1:0] seed_of;
    input signed [ANGLE_W-1:0] turn;
    begin
      // the quarter turn is taken off by rewriting the top two bits of the
      // angle, which keeps an adder out of the angle update
      case (turn[ANGLE_W-1:ANGLE_W-2])
        2'd1: seed_of = {{VEC_W{1'b0}}, CORDIC_X0, 2'b00, turn[ANGLE_W-3:0]};
        2'd2: seed_of = {{VEC_W{1'b0}}, -CORDIC_X0, 2'b11, turn[ANGLE_W-3:0]};
        default: seed_of = {CORDIC_X0, {VEC_W{1'b0}}, turn};
      endcase
    end
  endfunction

  // stage pipeline
  always @(posedge clk) begin
    if (flush) begin
      stage_reg <= {LAST_STAGE{1'b0}};
      live_reg  <= {(LAST_STAGE - 8) {1'b0}};
      kept_reg  <= {(LAST_STAGE - 7) {1'b0}};
    end else begin
      stage_reg <= {stage_reg[LAST_STAGE-1:1], start};
      live_reg  <= {live_reg[LAST_STAGE-2:8], stage_reg[7] && !blank_reg && !restart};
      kept_reg  <= {kept_reg[LAST_STAGE-1:8], stage_reg[7] && !restart};
    end
  end

  // input capture
  always @(posedge clk) begin
    if (start) begin
      x_i_reg <= in_i;
      x_q_reg <= in_q;
      blank_reg <= in_blank;
      cfg_reg <= {
        (cfg[POLE_LSB+:4] > POLE_MAX) ? POLE_MAX : cfg[POLE_LSB+:4],
        cfg[POLE_ACQ_LSB+:3],
        cfg[AVG_LSB+:4],
        cfg[STEP_ACQ_LSB+:5],
        cfg[STEP_TRK_LSB+:5],
        cfg[HOLD_LSB+:HOLD_W],
        cfg[SET_LSB+:16],
        cfg[CLEAR_LSB+:16]
      };
    end
    if (stage_reg[8]) begin
      blank_late_reg <= blank_reg;
      y_late_i_reg   <= y_a_i_reg;
      y_late_q_reg   <= y_a_q_reg;
      cfg_late_reg   <= cfg_late;
    end
  end

  // predictions and outputs of both filters
  function signed [WIDE_W-1:0] widen;
    input signed [SAMPLE_W-1:0] value;
    begin
      widen = {{(WIDE_W - SAMPLE_W) {value[SAMPLE_W-1]}}, value};
    end
  endfunction

  function signed [SAMPLE_W-1:0] saturate_wide;
    input signed [WIDE_W-1:0] value;
    begin
      saturate_wide = saturate({{(SUM_W + 1 - WIDE_W) {value[WIDE_W-1]}}, value});
    end
  endfunction

  // product sum with the rounding constant, carry-save
  function signed [SUM_W:0] add_biased;
    input signed [SUM_W:0] first;
    input signed [SUM_W:0] second;
    input signed [SUM_W:0] constant;
    reg [  SUM_W:0] partial;
    reg [SUM_W-1:0] carry;
    begin
      partial = first ^ second ^ constant;
      carry = (first[SUM_W-1:0] & second[SUM_W-1:0]) | (first[SUM_W-1:0] & constant[SUM_W-1:0])
          | (second[SUM_W-1:0] & constant[SUM_W-1:0]);
      add_biased = partial + {carry, 1'b0};
    end
  endfunction

  localparam signed [SUM_W:0] ROUND_BIAS = $signed(
      {{(SUM_W - COEF_FRAC + 1) {1'b0}}, 1'b1, {(COEF_FRAC - 1) {1'b0}}}
  );
  localparam signed [SUM_W:0] DIFF_BIAS = ROUND_BIAS + 1;

  wire signed [SUM_W:0] product0_wide = {{2{product0_reg[PROD_W-1]}}, product0_reg};
  wire signed [SUM_W:0] product1_wide = {{2{product1_reg[PROD_W-1]}}, product1_reg};
  wire signed [SUM_W:0] diff_biased = add_biased(product0_wide, ~product1_wide, DIFF_BIAS);
  wire signed [SUM_W:0] sum_biased = add_biased(product0_wide, product1_wide, ROUND_BIAS);

  always @(posedge clk) begin
    subtract_reg <= stage_reg[2] || stage_reg[4];
    biased_reg   <= subtract_reg ? diff_biased : sum_biased;
  end

  wire signed [SAMPLE_W-1:0] pred = saturate(biased_reg >>> COEF_FRAC);
  wire signed [SAMPLE_W-1:0] y_i_next = blank_reg ? {SAMPLE_W{1'b0}} : saturate_wide(
      widen(x_i_reg) - widen(pred)
  );
  wire signed [SAMPLE_W-1:0] y_q_next = blank_reg ? {SAMPLE_W{1'b0}} : saturate_wide(
      widen(x_q_reg) - widen(pred)
  );

  always @(posedge clk) begin
    if (stage_reg[4]) begin
      pred_b_i_reg <= pred;
      y_b_i_reg <= y_i_next;
      eff_b_i_reg <= blank_reg ? pred : x_i_reg;
    end
    if (stage_reg[5]) begin
      pred_b_q_reg <= pred;
      y_b_q_reg <= y_q_next;
      eff_b_q_reg <= blank_reg ? pred : x_q_reg;
    end
    if (stage_reg[6]) begin
      pred_a_i_reg <= pred;
      y_a_i_reg <= y_i_next;
      eff_a_i_reg <= blank_reg ? pred : x_i_reg;
    end
    if (stage_reg[7]) begin
      y_a_q_reg   <= y_q_next;
      eff_a_q_reg <= blank_reg ? pred : x_q_reg;
    end
  end

  // shared multipliers, operands loaded the cycle before
  // the detect level from before this sample's update picks the gradient, and
  // the output filter's q components are taken in the cycle that writes them
  wire signed [SAMPLE_W-1:0] coef_i_next;
  wire signed [SAMPLE_W-1:0] coef_q_next;
  wire signed [SAMPLE_W-1:0] grad_y_i = detect_reg ? y_a_i_reg : y_b_i_reg;
  wire signed [SAMPLE_W-1:0] grad_y_q = detect_reg ? y_q_next : y_b_q_reg;
  wire signed [SAMPLE_W-1:0] grad_p_i = detect_reg ? pred_a_i_reg : pred_b_i_reg;
  wire signed [SAMPLE_W-1:0] grad_p_q = detect_reg ? pred : pred_b_q_reg;

  always @(posedge clk) begin
    case (1'b1)
      stage_reg[1]: begin
        operand_a0_reg <= coef_i_reg;
        operand_b0_reg <= w_b_q_reg;
        operand_a1_reg <= coef_q_reg;
        operand_b1_reg <= w_b_i_reg;
      end
      stage_reg[2]: begin
        operand_a0_reg <= coef_i_reg;
        operand_b0_reg <= w_a_i_reg;
        operand_a1_reg <= coef_q_reg;
        operand_b1_reg <= w_a_q_reg;
      end
      stage_reg[3]: begin
        operand_a0_reg <= coef_i_reg;
        operand_b0_reg <= w_a_q_reg;
        operand_a1_reg <= coef_q_reg;
        operand_b1_reg <= w_a_i_reg;
      end
      stage_reg[4]: begin
        operand_a0_reg <= x_i_reg;
        operand_b0_reg <= x_i_reg;
        operand_a1_reg <= x_q_reg;
        operand_b1_reg <= x_q_reg;
      end
      stage_reg[5]: begin
        operand_a0_reg <= y_b_i_reg;
        operand_b0_reg <= y_b_i_reg;
        operand_a1_reg <= y_q_next;
        operand_b1_reg <= y_q_next;
      end
      stage_reg[6]: begin
        operand_a0_reg <= {SAMPLE_W{1'b0}};
        operand_b0_reg <= {SAMPLE_W{1'b0}};
        operand_a1_reg <= {SAMPLE_W{1'b0}};
        operand_b1_reg <= {SAMPLE_W{1'b0}};
      end
      stage_reg[7]: begin
        operand_a0_reg <= grad_y_q;
        operand_b0_reg <= grad_p_i;
        operand_a1_reg <= grad_y_i;
        operand_b1_reg <= grad_p_q;
      end
      default: begin
        operand_a0_reg <= coef_i_next;
        operand_b0_reg <= w_b_i_reg;
        operand_a1_reg <= coef_q_next;
        operand_b1_reg <= w_b_q_reg;
      end
    endcase
  end

  // two-cycle multiply, by the high and low bytes of the second operand
  wire signed [  HALF_W:0] operand_low0 = $signed({1'b0, operand_b0_reg[HALF_W-1:0]});
  wire signed [  HALF_W:0] operand_low1 = $signed({1'b0, operand_b1_reg[HALF_W-1:0]});
  wire signed [HALF_W-1:0] operand_high0 = operand_b0_reg[SAMPLE_W-1:HALF_W];
  wire signed [HALF_W-1:0] operand_high1 = operand_b1_reg[SAMPLE_W-1:HALF_W];

  always @(posedge clk) begin
    partial_high0_reg <= operand_a0_reg * operand_high0;
    partial_low0_reg <= operand_a0_reg * operand_low0;
    partial_high1_reg <= operand_a1_reg * operand_high1;
    partial_low1_reg <= operand_a1_reg * operand_low1;
    product0_reg <= {partial_high0_reg, {HALF_W{1'b0}}} + {{HALF_W{partial_low0_reg[PARTIAL_W-1]}}, partial_low0_reg};
    product1_reg <= {partial_high1_reg, {HALF_W{1'b0}}} + {{HALF_W{partial_low1_reg[PARTIAL_W-1]}}, partial_low1_reg};
  end

  // recursion states
  wire signed [SAMPLE_W-1:0] y_a_i_shifted = y_a_i_reg >>> pole;
  wire signed [SAMPLE_W-1:0] y_a_q_shifted = y_a_q_reg >>> pole;
  wire signed [SAMPLE_W-1:0] y_b_i_shifted = y_b_i_reg >>> pole_acq;
  wire signed [SAMPLE_W-1:0] y_b_q_shifted = y_b_q_reg >>> pole_acq;

  always @(posedge clk) begin
    if (flush || restart) begin
      w_a_i_reg <= {SAMPLE_W{1'b0}};
      w_a_q_reg <= {SAMPLE_W{1'b0}};
      w_b_i_reg <= {SAMPLE_W{1'b0}};
      w_b_q_reg <= {SAMPLE_W{1'b0}};
    end else begin
      if (stage_reg[5]) begin
        w_b_i_reg <= saturate_wide(widen(eff_b_i_reg) - widen(y_b_i_reg) + widen(y_b_i_shifted));
      end
      if (stage_reg[6]) begin
        w_b_q_reg <= saturate_wide(widen(eff_b_q_reg) - widen(y_b_q_reg) + widen(y_b_q_shifted));
      end
      if (stage_reg[7]) begin
        w_a_i_reg <= saturate_wide(widen(eff_a_i_reg) - widen(y_a_i_reg) + widen(y_a_i_shifted));
      end
      // a restart at the step of stage 7 keeps this write out
      if (kept_reg[8]) begin
        w_a_q_reg <= saturate_wide(widen(eff_a_q_reg) - widen(y_a_q_reg) + widen(y_a_q_shifted));
      end
    end
  end

  // power averages and gradient
  wire [POWER_W-1:0] square_sum = product0_reg + product1_reg;
  wire signed [PROD_W:0] grad_diff = {product0_reg[PROD_W-1], product0_reg} - {product1_reg[PROD_W-1], product1_reg};
  wire signed [DIFF_W-1:0] pin_diff = $signed({1'b0, power_x_reg}) - $signed({1'b0, pin_reg});
  wire signed [DIFF_W-1:0] pout_diff = $signed({1'b0, power_y_reg}) - $signed({1'b0, pout_reg});
  // an average never exceeds 2^31, so the top bit of the sum is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] pin_next = $signed({1'b0, pin_reg}) + pin_step_reg;
  wire signed [DIFF_W-1:0] pout_next = $signed({1'b0, pout_reg}) + pout_step_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (stage_reg[7]) begin
      power_x_reg <= square_sum;
    end
    if (stage_reg[8]) begin
      power_y_reg  <= square_sum;
      pin_diff_reg <= pin_diff;
    end
    if (stage_reg[9]) begin
      pin_step_reg  <= pin_diff_reg >>> avg_late;
      pout_diff_reg <= pout_diff;
    end
    if (stage_reg[10]) begin
      grad_reg <= grad_diff;
      pout_step_reg <= pout_diff_reg >>> avg_late;
    end
  end

  always @(posedge clk) begin
    if (flush || restart) begin
      pin_reg <= {POWER_W{1'b0}};
      pout_reg <= {POWER_W{1'b0}};
      log_in_reg <= {LOG_W{1'b0}};
      log_out_reg <= {LOG_W{1'b0}};
      rho_reg <= {RHO_W{1'b0}};
    end else begin
      if (live_reg[10]) begin
        pin_reg <= pin_next[POWER_W-1:0];
      end
      if (live_reg[11]) begin
        log_in_reg <= log2_power(pin_reg);
        pout_reg   <= pout_next[POWER_W-1:0];
      end
      if (live_reg[12]) begin
        log_out_reg <= log2_power(pout_reg);
      end
      if (live_reg[13]) begin
        rho_reg <= $signed({1'b0, log_in_reg}) - $signed({1'b0, log_out_reg});
      end
    end
  end

  // detection warm-up
  localparam [WARM_W-1:0] WARM_FULL = {1'b1, {(WARM_W - 1) {1'b0}}};
  wire [4:0] warm_shift = {1'b0, avg_late} + WARM_EXTRA[4:0];

  // the end of the warm-up is decoded in stage 12 and compared in stage 13, so
  // the shift, the compare and the detection each take a cycle of their own
  always @(posedge clk) begin
    if (flush || restart) begin
      warm_reg <= {WARM_W{1'b0}};
      warm_end_reg <= WARM_FULL;
      settled_reg <= 1'b0;
    end else begin
      if (stage_reg[12]) begin
        warm_end_reg <= WARM_FULL >> (WARM_W - 1 - warm_shift);
      end
      if (stage_reg[13]) begin
        settled_reg <= warm_reg >= warm_end_reg;
      end
      if (live_reg[14] && (warm_reg != WARM_FULL)) begin
        warm_reg <= warm_reg + 1'b1;
      end
    end
  end

  // detection
  wire signed [RHO_W+1:0] rho_wide = {{2{rho_reg[RHO_W-1]}}, rho_reg};
  wire [COUNT_W-1:0] hold_count = {hold, 10'd0};

  always @(posedge clk) begin
    if (flush || restart) begin
      detect_reg <= 1'b0;
      count_reg  <= {COUNT_W{1'b0}};
    end else if (live_reg[14]) begin
      if (!detect_reg) begin
        if (settled_reg && (rho_wide >= set_level)) begin
          detect_reg <= 1'b1;
          count_reg  <= {COUNT_W{1'b0}};
        end
      end else if (rho_wide < clear_level) begin
        // a hold lowered by an apply during a run ends the run at once
        if (count_reg >= hold_count) begin
          detect_reg <= 1'b0;
          count_reg  <= {COUNT_W{1'b0}};
        end else begin
          count_reg <= count_reg + 1'b1;
        end
      end else begin
        count_reg <= {COUNT_W{1'b0}};
      end
    end
  end

  // angle step and angle
  reg tracking_late_reg;
  wire [4:0] step_shift = tracking_late_reg ? step_trk : step_acq;
  wire [5:0] total_shift = {1'b0, log_in_reg[LOG_W-1:8]} + {1'b0, step_shift};
  wire signed [SCALED_W-1:0] grad_scaled = {grad_reg, {GRAD_SHIFT{1'b0}}};
  wire signed [SCALED_W-1:0] grad_shifted = grad_scaled >>> total_shift;
  localparam signed [SCALED_W-1:0] DELTA_HIGH = {
    {(SCALED_W - DELTA_W + 1) {1'b0}}, {(DELTA_W - 1) {1'b1}}
  };
  localparam signed [SCALED_W-1:0] DELTA_LOW = {
    {(SCALED_W - DELTA_W + 1) {1'b1}}, {(DELTA_W - 1) {1'b0}}
  };

  always @(posedge clk) begin
    if (stage_reg[8]) begin
      tracking_late_reg <= detect_reg;
    end
    if (stage_reg[13]) begin
      shifted_reg <= grad_shifted;
    end
    if (stage_reg[14]) begin
      if (!live_reg[14]) begin
        delta_reg <= {DELTA_W{1'b0}};
      end else if (shifted_reg > DELTA_HIGH) begin
        delta_reg <= DELTA_HIGH[DELTA_W-1:0];
      end else if (shifted_reg < DELTA_LOW) begin
        delta_reg <= DELTA_LOW[DELTA_W-1:0];
      end else begin
        delta_reg <= shifted_reg[DELTA_W-1:0];
      end
    end
  end

  wire [THETA_W-1:0] theta_next = theta_reg + {{(THETA_W - DELTA_W) {delta_reg[DELTA_W-1]}}, delta_reg};
  wire [2*VEC_W+ANGLE_W-1:0] seed_zero = seed_of({ANGLE_W{1'b0}});
  wire [2*VEC_W+ANGLE_W-1:0] seed_now = {seed_x_reg, seed_y_reg, seed_z_reg};
  wire [2*VEC_W+ANGLE_W-1:0] seed_prev = {seed_prev_x_reg, seed_prev_y_reg, seed_prev_z_reg};
  wire [2*VEC_W+ANGLE_W-1:0] seed_next = kept_reg[15] ? seed_of(
      theta_next[THETA_W-1:THETA_W-ANGLE_W]
  ) : seed_now;
  wire [2*VEC_W+ANGLE_W-1:0] seed_prev_next = kept_reg[15] ? seed_now : seed_prev;

  // a sample still in stages 1 to 15 has not added its step yet, so its
  // coefficient needs the current seed, and otherwise the seed from before the
  // last step is picked, a cycle ahead
  wire busy_next = (|stage_reg[LAST_STAGE-1:1]) || start;

  // the seeds follow theta at the edge that changes it
  always @(posedge clk) begin
    if (flush || restart) begin
      theta_reg <= {THETA_W{1'b0}};
      {seed_x_reg, seed_y_reg, seed_z_reg} <= seed_zero;
      {seed_prev_x_reg, seed_prev_y_reg, seed_prev_z_reg} <= seed_zero;
      {seed_pick_x_reg, seed_pick_y_reg, seed_pick_z_reg} <= seed_zero;
    end else begin
      if (kept_reg[15]) begin
        theta_reg <= theta_next;
      end
      {seed_x_reg, seed_y_reg, seed_z_reg} <= seed_next;
      {seed_prev_x_reg, seed_prev_y_reg, seed_prev_z_reg} <= seed_prev_next;
      {seed_pick_x_reg, seed_pick_y_reg, seed_pick_z_reg} <= busy_next ? seed_next : seed_prev_next;
    end
  end

  // coefficient cordic, two iterations a cycle
  // the cordic runs in every period from slot 0, and its pair count and seed
  // come from registers, so the slot input stays out of the iterations, and
  // only a sample's own run reaches its coefficient, in stage 8
  reg signed [VEC_W-1:0] iter_x;
  reg signed [VEC_W-1:0] iter_y;
  reg signed [ANGLE_W-1:0] iter_z;

  wire [2:0] pair_next = slot + 3'd1;

  always @(posedge clk) begin
    pair_reg <= pair_next;
    seeding_reg <= (pair_next == 3'd0);
    first_atan_reg <= atan_step({pair_next, 1'b0});
    second_atan_reg <= atan_step({pair_next, 1'b1});
  end

  always @(*) begin
    if (seeding_reg) begin
      iter_x = seed_pick_x_reg;
      iter_y = seed_pick_y_reg;
      iter_z = seed_pick_z_reg;
    end else begin
      iter_x = vec_x_reg;
      iter_y = vec_y_reg;
      iter_z = vec_z_reg;
    end
  end

  wire [3:0] first_index = {pair_reg, 1'b0};
  wire [3:0] second_index = {pair_reg, 1'b1};
  wire signed [VEC_W-1:0] half_x = iter_z[ANGLE_W-1] ? iter_x + (iter_y >>> first_index) : iter_x - (iter_y >>> first_index);
  wire signed [VEC_W-1:0] half_y = iter_z[ANGLE_W-1] ? iter_y - (iter_x >>> first_index) : iter_y + (iter_x >>> first_index);
  wire signed [ANGLE_W-1:0] half_z = iter_z[ANGLE_W-1] ? iter_z + first_atan_reg : iter_z - first_atan_reg;
  wire signed [VEC_W-1:0] full_x = half_z[ANGLE_W-1] ? half_x + (half_y >>> second_index) : half_x - (half_y >>> second_index);
  wire signed [VEC_W-1:0] full_y = half_z[ANGLE_W-1] ? half_y - (half_x >>> second_index) : half_y + (half_x >>> second_index);
  wire signed [ANGLE_W-1:0] full_z = half_z[ANGLE_W-1] ? half_z + second_atan_reg : half_z - second_atan_reg;

  always @(posedge clk) begin
    vec_x_reg <= full_x;
    vec_y_reg <= full_y;
    vec_z_reg <= full_z;
  end

  // the multipliers take the coefficient in the cycle that loads it
  wire signed [SAMPLE_W-1:0] coef_i_loaded = coef_from_vector(vec_x_reg);
  wire signed [SAMPLE_W-1:0] coef_q_loaded = coef_from_vector(vec_y_reg);

  assign coef_i_next = (flush || restart) ? COEF_INIT : kept_reg[8] ? coef_i_loaded : coef_i_reg;
  assign coef_q_next = (flush || restart) ? {SAMPLE_W{1'b0}} : kept_reg[8] ? coef_q_loaded : coef_q_reg;

  always @(posedge clk) begin
    coef_i_reg <= coef_i_next;
    coef_q_reg <= coef_q_next;
  end

  // outputs at the step two periods after the input
  always @(posedge clk) begin
    if (flush) begin
      out_valid <= 1'b0;
      out_i <= {SAMPLE_W{1'b0}};
      out_q <= {SAMPLE_W{1'b0}};
      out_blank <= 1'b0;
      detect <= 1'b0;
      freq <= {`DM_IFM_FREQ_W{1'b0}};
      ratio <= {`DM_IFM_RATIO_W{1'b0}};
    end else if (step) begin
      out_valid <= stage_reg[LAST_STAGE];
      if (stage_reg[LAST_STAGE]) begin
        out_i <= y_late_i_reg;
        out_q <= y_late_q_reg;
        out_blank <= blank_late_reg;
        detect <= detect_reg;
        freq <= kept_reg[LAST_STAGE] ? theta_next[THETA_W-1:THETA_W-`DM_IFM_FREQ_W] : theta_reg[THETA_W-1:THETA_W-`DM_IFM_FREQ_W];
        ratio <= {{(`DM_IFM_RATIO_W - RHO_W) {rho_reg[RHO_W-1]}}, rho_reg};
      end
    end
  end

endmodule
