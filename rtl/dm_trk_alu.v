module dm_trk_alu (
    input                 clk,
    input                 rst_n,
    input         [  6:0] step_reg,
    input                 step_go,
    input         [319:0] cfg_reg,
    input         [383:0] sums_reg,
    input         [ 31:0] code_in_reg,
    input         [191:0] coh_reg,
    input         [ 63:0] other_raw,
    input         [107:0] loop_norm_reg,
    input         [ 71:0] cn0_norm_reg,
    input                 wiped_reg,
    input                 step_dir_reg,
    input         [ 15:0] phi_integrated,
    input         [ 15:0] f_effective,
    input         [ 15:0] phi_last_reg,
    input         [ 15:0] e_last_reg,
    input         [ 47:0] code_int_reg,
    input         [ 47:0] vel_reg,
    input         [ 47:0] acc_reg,
    input         [ 15:0] code_res_reg,
    input         [ 15:0] carr_res_reg,
    input         [ 47:0] carr48_reg,
    input         [ 47:0] code48_reg,
    input         [ 17:0] mag_pilot_reg,
    input         [ 12:0] log_x_reg,
    output signed [ 35:0] mul_p,
    output        [107:0] norm_n,
    output                norm_zero,
    output reg    [ 47:0] add_sum_reg,
    output reg    [ 15:0] nd_q_reg,
    output reg    [ 15:0] vec_angle_reg,
    output reg    [ 17:0] vec_mag_reg
);

  `include "dm_trk_defs.vh"

  localparam [47:0] STEP_125HZ = 48'd625499948;
  localparam [17:0] AID_RATIO = 18'd43577;
  localparam [17:0] DB_PER_LOG = 18'd12330;

  // unit operands
  reg                 mul_go;
  reg signed  [ 17:0] mul_a;
  reg signed  [ 17:0] mul_b;
  reg                 norm_go;
  reg         [  5:0] norm_mask;
  reg                 norm_top;
  reg         [203:0] norm_x;
  reg                 cordic_go;
  reg                 cordic_linear;
  reg signed  [ 17:0] cordic_x;
  reg signed  [ 17:0] cordic_y;
  wire        [ 15:0] cordic_angle;
  wire        [ 17:0] cordic_mag;
  wire signed [ 15:0] cordic_quot;

  // subroutine operands and results
  reg         [ 15:0] term_x_reg;
  reg         [ 20:0] term_k_reg;
  reg         [ 47:0] term_reg;
  reg         [ 47:0] add_a_reg;
  reg         [ 47:0] add_b_reg;
  reg                 add_cin_reg;
  reg         [ 24:0] add_lo_reg;
  reg         [ 32:0] nd_a_reg;
  reg         [ 32:0] nd_b_reg;
  reg         [ 33:0] nd_s_reg;
  reg         [ 33:0] nd_d_reg;
  reg         [ 17:0] vec_x_reg;
  reg         [ 17:0] vec_y_reg;
  reg         [ 47:0] aid_hi_reg;
  reg         [ 47:0] aid_lo_reg;
  reg         [ 47:0] aid_reg;

  dm_trk_mul u_mul (
      .clk     (clk),
      .in_valid(mul_go),
      .in_a    (mul_a),
      .in_b    (mul_b),
      .out_p   (mul_p)
  );

  dm_trk_norm u_norm (
      .clk     (clk),
      .in_valid(norm_go),
      .in_mask (norm_mask),
      .in_top  (norm_top),
      .in_x    (norm_x),
      .out_n   (norm_n),
      .out_zero(norm_zero)
  );

  dm_trk_cordic u_cordic (
      .clk      (clk),
      .in_valid (cordic_go),
      .in_linear(cordic_linear),
      .in_x     (cordic_x),
      .in_y     (cordic_y),
      .out_angle(cordic_angle),
      .out_mag  (cordic_mag),
      .out_quot (cordic_quot)
  );

  function [47:0] sext48_36;
    input [35:0] value;
    begin
      sext48_36 = {{12{value[35]}}, value};
    end
  endfunction

  // coefficient words
  wire [31:0] dll_k1_word = cfg_reg[63:32];
  wire [31:0] dll_k2_word = cfg_reg[95:64];
  wire [31:0] pll_k1_word = cfg_reg[127:96];
  wire [31:0] pll_k2_word = cfg_reg[159:128];
  wire [31:0] pll_k3_word = cfg_reg[191:160];
  wire [31:0] fll_k1_word = cfg_reg[223:192];
  wire dll_second = cfg_reg[CTRL_DLL_ORDER];
  wire pll_third = cfg_reg[CTRL_PLL_ORDER];

  // normalized operands
  wire signed [17:0] norm_e_i = loop_norm_reg[17:0];
  wire signed [17:0] norm_e_q = loop_norm_reg[35:18];
  wire signed [17:0] norm_p_i = loop_norm_reg[53:36];
  wire signed [17:0] norm_p_q = loop_norm_reg[71:54];
  wire signed [17:0] norm_l_i = loop_norm_reg[89:72];
  wire signed [17:0] norm_l_q = loop_norm_reg[107:90];
  wire signed [17:0] pilot_i = cn0_norm_reg[17:0];
  wire signed [17:0] pilot_q = cn0_norm_reg[35:18];
  wire signed [17:0] other_i = cn0_norm_reg[53:36];
  wire signed [17:0] other_q = cn0_norm_reg[71:54];

  // coefficient term
  wire [4:0] term_exp = term_k_reg[COEF_EXP+:5];
  wire [47:0] term_product = sext48_36(mul_p);
  wire signed [47:0] term_right = $signed(term_product) >>> (5'd16 - term_exp);
  wire [47:0] term_left = term_product << term_exp[3:0];
  wire [47:0] term_next = term_exp[4] ? term_left : term_right;

  integer lane;

  always @(posedge clk) begin
    if (!rst_n) begin
      mul_go    <= 1'b0;
      norm_go   <= 1'b0;
      cordic_go <= 1'b0;
    end else begin
      mul_go    <= 1'b0;
      norm_go   <= 1'b0;
      cordic_go <= 1'b0;
      if (step_go) begin
        case (step_reg)
          // initial code integrator
          S_INIT_CODE2: begin
            add_a_reg   <= {code_in_reg, 16'd0};
            add_b_reg   <= ~aid_reg;
            add_cin_reg <= 1'b1;
          end

          // carrier step
          S_STEP: begin
            add_a_reg   <= vel_reg;
            add_b_reg   <= step_dir_reg ? ~STEP_125HZ : STEP_125HZ;
            add_cin_reg <= step_dir_reg;
          end

          // block normalization
          S_NORM_A: begin
            norm_go   <= 1'b1;
            norm_mask <= 6'b111111;
            norm_top  <= 1'b0;
            for (lane = 0; lane < 6; lane = lane + 1) begin
              norm_x[34*lane+:34] <= {{2{coh_reg[32*lane+31]}}, coh_reg[32*lane+:32]};
            end
          end

          S_NORM_A2: begin
            norm_go <= 1'b1;
            norm_mask <= 6'b001111;
            norm_top <= 1'b0;
            norm_x <= {
              68'd0,
              {2{other_raw[63]}},
              other_raw[63:32],
              {2{other_raw[31]}},
              other_raw[31:0],
              {2{sums_reg[SUM_P+63]}},
              sums_reg[SUM_P+32+:32],
              {2{sums_reg[SUM_P+31]}},
              sums_reg[SUM_P+:32]
            };
          end

          // pll and fll angle
          S_PLL: begin
            if (!wiped_reg && norm_p_i[17]) begin
              vec_x_reg <= -norm_p_i;
              vec_y_reg <= -norm_p_q;
            end else begin
              vec_x_reg <= norm_p_i;
              vec_y_reg <= norm_p_q;
            end
          end

          // early and late power
          S_DLL: begin
            mul_go <= 1'b1;
            mul_a  <= norm_e_i;
            mul_b  <= norm_e_i;
          end

          S_DLL1: begin
            nd_a_reg <= mul_p[32:0];
            mul_go   <= 1'b1;
            mul_a    <= norm_e_q;
            mul_b    <= norm_e_q;
          end

          S_DLL2: begin
            nd_a_reg <= nd_a_reg + mul_p[32:0];
            mul_go   <= 1'b1;
            mul_a    <= norm_l_i;
            mul_b    <= norm_l_i;
          end

          S_DLL3: begin
            nd_b_reg <= mul_p[32:0];
            mul_go   <= 1'b1;
            mul_a    <= norm_l_q;
            mul_b    <= norm_l_q;
          end

          S_DLL4: nd_b_reg <= nd_b_reg + mul_p[32:0];

          // prompt envelopes
          S_CN: begin
            vec_x_reg <= pilot_i;
            vec_y_reg <= pilot_q;
          end

          S_CN1: begin
            vec_x_reg <= other_i;
            vec_y_reg <= other_q;
          end

          S_CN2: begin
            nd_a_reg <= {15'd0, mag_pilot_reg};
            nd_b_reg <= {15'd0, vec_mag_reg};
          end

          S_CN3: begin
            mul_go <= 1'b1;
            mul_a  <= {{2{nd_q_reg[15]}}, nd_q_reg};
            mul_b  <= {{2{nd_q_reg[15]}}, nd_q_reg};
          end

          // prompt i and q power
          S_LK: begin
            mul_go <= 1'b1;
            mul_a  <= pilot_i;
            mul_b  <= pilot_i;
          end

          S_LK1: begin
            nd_a_reg <= mul_p[32:0];
            mul_go   <= 1'b1;
            mul_a    <= pilot_q;
            mul_b    <= pilot_q;
          end

          S_LK2: nd_b_reg <= mul_p[32:0];

          S_LOG3: begin
            mul_go <= 1'b1;
            mul_a  <= {5'd0, log_x_reg};
            mul_b  <= DB_PER_LOG;
          end

          // loop filter terms and sums
          S_F_ACC: begin
            if (pll_third) begin
              term_x_reg <= phi_integrated;
              term_k_reg <= pll_k3_word[20:0];
            end
          end

          S_F_ACC2: begin
            add_a_reg   <= acc_reg;
            add_b_reg   <= term_reg;
            add_cin_reg <= 1'b0;
          end

          S_F_ACC3: begin
            add_a_reg   <= vel_reg;
            add_b_reg   <= add_sum_reg;
            add_cin_reg <= 1'b0;
          end

          S_F_VEL2: begin
            term_x_reg <= phi_last_reg;
            term_k_reg <= pll_k2_word[20:0];
          end

          S_F_VEL3: begin
            add_a_reg   <= vel_reg;
            add_b_reg   <= term_reg;
            add_cin_reg <= 1'b0;
            term_x_reg  <= f_effective;
            term_k_reg  <= fll_k1_word[20:0];
          end

          S_F_VEL5: begin
            add_a_reg   <= vel_reg;
            add_b_reg   <= term_reg;
            add_cin_reg <= 1'b0;
          end

          S_F_CODE: begin
            if (dll_second) begin
              term_x_reg <= e_last_reg;
              term_k_reg <= dll_k2_word[20:0];
            end
          end

          S_F_CODE2: begin
            add_a_reg   <= code_int_reg;
            add_b_reg   <= term_reg;
            add_cin_reg <= 1'b0;
          end

          // rate output terms and sums
          S_O_CARR: begin
            term_x_reg <= phi_last_reg;
            term_k_reg <= pll_k1_word[20:0];
          end

          S_O_CARR2: begin
            add_a_reg   <= vel_reg;
            add_b_reg   <= term_reg;
            add_cin_reg <= 1'b0;
          end

          S_O_CODE: begin
            add_a_reg   <= code_int_reg;
            add_b_reg   <= aid_reg;
            add_cin_reg <= 1'b0;
            term_x_reg  <= e_last_reg;
            term_k_reg  <= dll_k1_word[20:0];
          end

          S_O_CODE3: begin
            add_a_reg   <= code48_reg;
            add_b_reg   <= term_reg;
            add_cin_reg <= 1'b0;
          end

          S_O_RES: begin
            add_a_reg   <= carr48_reg;
            add_b_reg   <= {32'd0, carr_res_reg};
            add_cin_reg <= 1'b0;
          end

          S_O_RES2: begin
            add_a_reg   <= code48_reg;
            add_b_reg   <= {32'd0, code_res_reg};
            add_cin_reg <= 1'b0;
          end

          // coefficient term
          U_TERM: begin
            mul_go <= 1'b1;
            mul_a  <= {{2{term_x_reg[15]}}, term_x_reg};
            mul_b  <= {2'b00, term_k_reg[15:0]};
          end

          U_TERM2: term_reg <= term_next;

          // 48-bit add in two halves
          U_ADD: begin
            add_lo_reg <= {1'b0, add_a_reg[23:0]} + {1'b0, add_b_reg[23:0]} + {24'd0, add_cin_reg};
          end

          U_ADD2: begin
            add_sum_reg <= {
              add_a_reg[47:24] + add_b_reg[47:24] + {23'd0, add_lo_reg[24]}, add_lo_reg[23:0]
            };
          end

          // normalized difference
          U_ND: begin
            nd_s_reg <= {1'b0, nd_a_reg} + {1'b0, nd_b_reg};
            nd_d_reg <= {1'b0, nd_a_reg} - {1'b0, nd_b_reg};
          end

          U_ND2: begin
            norm_go   <= 1'b1;
            norm_mask <= 6'b000001;
            norm_top  <= 1'b1;
            norm_x    <= {136'd0, nd_d_reg, nd_s_reg};
          end

          U_ND3: begin
            if (norm_zero) begin
              nd_q_reg <= 16'd0;
            end else begin
              cordic_go     <= 1'b1;
              cordic_linear <= 1'b1;
              cordic_x      <= norm_n[17:0];
              cordic_y      <= norm_n[35:18];
            end
          end

          U_ND4: nd_q_reg <= cordic_quot;

          // vectoring
          U_VEC: begin
            cordic_go     <= 1'b1;
            cordic_linear <= 1'b0;
            cordic_x      <= vec_x_reg;
            cordic_y      <= vec_y_reg;
          end

          U_VEC2: begin
            vec_angle_reg <= cordic_angle;
            vec_mag_reg   <= cordic_mag;
          end

          // carrier aiding
          U_AID: begin
            mul_go <= 1'b1;
            mul_a  <= {{2{vel_reg[47]}}, vel_reg[47:32]};
            mul_b  <= AID_RATIO;
          end

          U_AID2: begin
            aid_hi_reg <= sext48_36(mul_p) << 6;
            mul_go     <= 1'b1;
            mul_a      <= {2'b00, vel_reg[31:16]};
            mul_b      <= AID_RATIO;
          end

          U_AID3: aid_lo_reg <= {22'd0, mul_p[35:10]};
          U_AID4: add_lo_reg <= {1'b0, aid_hi_reg[23:0]} + {1'b0, aid_lo_reg[23:0]};

          U_AID5: begin
            aid_reg <= {
              aid_hi_reg[47:24] + aid_lo_reg[47:24] + {23'd0, add_lo_reg[24]}, add_lo_reg[23:0]
            };
          end

          default: ;
        endcase
      end
    end
  end

  // reserved bits of the coefficient words and the words read elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_cfg = &{
    1'b0,
    cfg_reg[319:224],
    cfg_reg[31:2],
    dll_k1_word[31:21],
    dll_k2_word[31:21],
    pll_k1_word[31:21],
    pll_k2_word[31:21],
    pll_k3_word[31:21],
    fll_k1_word[31:21],
    sums_reg[383:192],
    sums_reg[127:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
