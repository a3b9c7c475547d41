module dm_trk_loop (
    input              clk,
    input              rst_n,
    input      [  6:0] step_reg,
    input              step_go,
    input      [  3:0] word_reg,
    input      [  4:0] ch_reg,
    input      [383:0] sums_reg,
    input      [  4:0] epoch_reg,
    input      [ 31:0] carr_in_reg,
    input      [  7:0] flags_reg,
    input      [319:0] cfg_reg,
    input              sec_chip_reg,
    input              sync_done_reg,
    input              sync_polarity_reg,
    input              initialized,
    input              break_pending,
    input              step_pending,
    input              step_sign,
    input      [  1:0] code_state_reg,
    input      [  1:0] carrier_mode_reg,
    input              phase_lock_reg,
    input      [  4:0] code_count_reg,
    input      [  4:0] phase_count_reg,
    input      [  4:0] fll_count_reg,
    input      [ 23:0] cn0_ratio_reg,
    input      [ 24:0] lock_metric_reg,
    input      [107:0] norm_n,
    input      [ 47:0] add_sum_reg,
    input      [ 15:0] nd_q_reg,
    input      [ 15:0] vec_angle_reg,
    output     [ 63:0] ram_rdata,
    output reg [ 47:0] code_int_reg,
    output reg [ 15:0] code_res_reg,
    output reg [ 47:0] vel_reg,
    output reg [ 15:0] carr_res_reg,
    output reg [ 47:0] acc_reg,
    output reg [191:0] coh_reg,
    output     [ 63:0] other_raw,
    output reg [ 15:0] phi_last_reg,
    output reg [ 15:0] e_last_reg,
    output reg [  4:0] coh_count_reg,
    output reg         init_full_reg,
    output reg         init_filter_reg,
    output reg         step_take_reg,
    output reg         step_dir_reg,
    output reg         wiped_reg,
    output reg         complete_reg,
    output reg         f_valid_reg,
    output reg         coast_reg,
    output reg         statistic_valid_reg,
    output reg [107:0] loop_norm_reg,
    output reg [ 71:0] cn0_norm_reg,
    output reg [ 15:0] phi_reg,
    output reg [ 15:0] f_reg,
    output reg [ 15:0] e_reg,
    output     [ 15:0] phi_integrated,
    output     [ 15:0] f_effective,
    output reg [ 47:0] carr48_reg,
    output reg [ 47:0] code48_reg,
    output reg [ 31:0] code_out_reg,
    output reg [ 31:0] carr_out_reg
);

  `include "dm_defs.vh"
  `include "dm_trk_defs.vh"

  // loop state
  reg [ 15:0] theta_prev_reg;
  reg [ 63:0] prev_prompt_reg;
  reg [  1:0] coh_length_reg;
  reg         prev_valid_reg;
  reg         prev_wiped_reg;
  reg         prev_prompt_valid_reg;
  reg         override_prev_reg;

  // run flags and datapath values
  reg         break_run_reg;
  reg [  1:0] mode_start_reg;
  reg [191:0] wiped_sums_reg;

  // state ram
  reg         ram_en;
  reg         ram_we;
  reg [  8:0] ram_addr;
  reg [ 63:0] ram_wdata;

  dm_ram_sp #(
      .WIDTH     (64),
      .DEPTH     (512),
      .ADDR_WIDTH(9)
  ) u_state (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // configuration fields
  wire [31:0] ctrl_word = cfg_reg[31:0];
  wire dll_second = ctrl_word[CTRL_DLL_ORDER];
  wire [1:0] coh_field = ctrl_word[CTRL_COH+:2];
  wire override = ctrl_word[CTRL_OVERRIDE];
  wire coast_enable = ctrl_word[CTRL_COAST];
  wire gps = flags_reg[`DM_DUMP_GPS];

  function [4:0] epoch_position;
    input [4:0] epoch;
    input [1:0] length_code;
    begin
      case (length_code)
        2'd0: epoch_position = 5'd0;
        2'd1: begin
          if (epoch >= 5'd20) epoch_position = epoch - 5'd20;
          else if (epoch >= 5'd15) epoch_position = epoch - 5'd15;
          else if (epoch >= 5'd10) epoch_position = epoch - 5'd10;
          else if (epoch >= 5'd5) epoch_position = epoch - 5'd5;
          else epoch_position = epoch;
        end
        default: epoch_position = epoch;
      endcase
    end
  endfunction

  function [4:0] coh_target;
    input [1:0] length_code;
    begin
      case (length_code)
        2'd0: coh_target = 5'd1;
        2'd1: coh_target = 5'd5;
        default: coh_target = 5'd25;
      endcase
    end
  endfunction

  // wipe and coherent inputs
  wire            wiped_now = sync_done_reg & ~gps;
  wire            wipe_negate = wiped_now & (sec_chip_reg ^ sync_polarity_reg);
  wire    [  1:0] length_now = wiped_now ? (coh_field == 2'd3 ? 2'd2 : coh_field) : 2'd0;
  wire    [  4:0] position_now = epoch_position(epoch_reg, length_now);
  wire    [  4:0] target_now = coh_target(length_now);
  wire    [191:0] loop_sums = {sums_reg[SUM_L+:64], sums_reg[SUM_P+:64], sums_reg[SUM_E+:64]};
  reg     [191:0] wiped_next;
  reg     [191:0] coh_sum_next;
  integer         lane;

  always @(*) begin
    for (lane = 0; lane < 6; lane = lane + 1) begin
      wiped_next[32*lane+:32] = wipe_negate ? -loop_sums[32*lane+:32] : loop_sums[32*lane+:32];
      if (length_now != 2'd0) begin
        wiped_next[32*lane+:32] = $signed(wiped_next[32*lane+:32]) >>> 5;
      end
      coh_sum_next[32*lane+:32] = coh_reg[32*lane+:32] + wiped_sums_reg[32*lane+:32];
    end
  end

  // a gps run without a valid previous prompt normalizes against zero
  assign other_raw = !gps ? sums_reg[SUM_DATA+:64] : prev_prompt_valid_reg ? prev_prompt_reg : 64'd0;

  // loop filter inputs
  wire pll_on = mode_start_reg != MODE_FLL;
  wire fll_on = mode_start_reg != MODE_PLL;
  wire [15:0] e_effective = coast_reg ? 16'd0 : e_reg;
  wire [15:0] phi_effective = (pll_on && !coast_reg) ? phi_reg : 16'd0;
  assign f_effective = (fll_on && !coast_reg) ? f_reg : 16'd0;

  wire [15:0] angle_step = vec_angle_reg - theta_prev_reg;
  wire f_usable = prev_valid_reg && prev_wiped_reg == wiped_reg;

  // state word of lock and loop flags
  wire [63:0] flag_word = {
    1'b0,
    phase_lock_reg,
    carrier_mode_reg,
    code_state_reg,
    override,
    prev_prompt_valid_reg,
    prev_wiped_reg,
    prev_valid_reg,
    coh_length_reg,
    coh_count_reg,
    fll_count_reg,
    phase_count_reg,
    code_count_reg,
    e_last_reg,
    phi_last_reg
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      ram_en <= 1'b0;
      ram_we <= 1'b0;
    end else begin
      ram_en <= 1'b0;
      ram_we <= 1'b0;
      if (step_go) begin
        case (step_reg)
          // state words arrive two cycles after their read
          S_READ: begin
            if (word_reg < STATE_WORDS) begin
              ram_en   <= 1'b1;
              ram_addr <= {ch_reg, word_reg};
            end
            case (word_reg)
              4'd2:    {code_res_reg, code_int_reg} <= ram_rdata;
              4'd3:    {carr_res_reg, vel_reg} <= ram_rdata;
              4'd4:    {theta_prev_reg, acc_reg} <= ram_rdata;
              4'd5:    coh_reg[63:0] <= ram_rdata;
              4'd6:    coh_reg[127:64] <= ram_rdata;
              4'd7:    coh_reg[191:128] <= ram_rdata;
              4'd8:    prev_prompt_reg <= ram_rdata;
              4'd10: begin
                override_prev_reg     <= ram_rdata[FLAG_OVERRIDE];
                prev_prompt_valid_reg <= ram_rdata[FLAG_PROMPT_VALID];
                prev_wiped_reg        <= ram_rdata[FLAG_PREV_WIPED];
                prev_valid_reg        <= ram_rdata[FLAG_PREV_VALID];
                coh_length_reg        <= ram_rdata[FLAG_COH_LENGTH+:2];
                coh_count_reg         <= ram_rdata[FLAG_COH_COUNT+:5];
                e_last_reg            <= ram_rdata[FLAG_E_LAST+:16];
                phi_last_reg          <= ram_rdata[FLAG_PHI_LAST+:16];
              end
              default: ;
            endcase
          end

          // initialization and break
          S_INIT: begin
            init_full_reg <= ~initialized | flags_reg[`DM_DUMP_START];
            init_filter_reg <= ~initialized | flags_reg[`DM_DUMP_START] |
                               (override_prev_reg & ~override);
            break_run_reg <= break_pending | flags_reg[`DM_DUMP_START] |
                             flags_reg[`DM_DUMP_JUMPED] | flags_reg[`DM_DUMP_SLEWED] | ~initialized;
            step_take_reg <= step_pending;
            step_dir_reg <= step_sign;
          end

          S_INIT_CODE: begin
            if (break_run_reg) begin
              coh_count_reg         <= 5'd0;
              prev_valid_reg        <= 1'b0;
              prev_prompt_valid_reg <= 1'b0;
            end
            if (init_filter_reg) begin
              vel_reg      <= {{16{carr_in_reg[31]}}, carr_in_reg} << 16;
              acc_reg      <= 48'd0;
              code_res_reg <= 16'd0;
              carr_res_reg <= 16'd0;
              phi_last_reg <= 16'd0;
              e_last_reg   <= 16'd0;
            end
          end

          S_INIT_CODE3: code_int_reg <= add_sum_reg;

          // carrier step
          S_STEP: begin
            mode_start_reg <= carrier_mode_reg;
            coast_reg      <= coast_enable & (code_state_reg == CODE_LOST);
          end

          S_STEP2: vel_reg <= add_sum_reg;

          // wipe and coherent sum
          S_WIPE: begin
            wiped_reg      <= wiped_now;
            wiped_sums_reg <= wiped_next;
          end

          S_COH: begin
            complete_reg   <= 1'b0;
            coh_length_reg <= length_now;
            if (length_now == 2'd0) begin
              coh_reg       <= wiped_sums_reg;
              coh_count_reg <= 5'd0;
              complete_reg  <= 1'b1;
            end else if (position_now == 5'd0) begin
              coh_reg       <= wiped_sums_reg;
              coh_count_reg <= 5'd1;
            end else if (coh_count_reg == position_now && coh_length_reg == length_now) begin
              coh_reg <= coh_sum_next;
              if (coh_count_reg + 5'd1 == target_now) begin
                coh_count_reg <= 5'd0;
                complete_reg  <= 1'b1;
              end else begin
                coh_count_reg <= coh_count_reg + 5'd1;
              end
            end else begin
              coh_count_reg <= 5'd0;
            end
          end

          // normalized groups
          S_NORM_A2: begin
            loop_norm_reg       <= norm_n;
            statistic_valid_reg <= ~gps | prev_prompt_valid_reg;
          end

          S_NORM_B2: begin
            cn0_norm_reg          <= norm_n[71:0];
            prev_prompt_reg       <= sums_reg[SUM_P+:64];
            prev_prompt_valid_reg <= 1'b1;
          end

          // discriminators
          S_PLL2: begin
            phi_reg <= vec_angle_reg;
            f_valid_reg <= f_usable;
            f_reg          <= !f_usable ? 16'd0 :
                              wiped_reg ? angle_step : {angle_step[14], angle_step[14:0]};
            theta_prev_reg <= vec_angle_reg;
            prev_valid_reg <= 1'b1;
            prev_wiped_reg <= wiped_reg;
          end

          S_DLL5: e_reg <= nd_q_reg;

          S_CN: begin
            if (!complete_reg) begin
              phi_reg     <= 16'd0;
              f_reg       <= 16'd0;
              e_reg       <= 16'd0;
              f_valid_reg <= 1'b0;
            end
          end

          // loop filters
          S_F_ACC: begin
            phi_last_reg <= phi_effective;
            e_last_reg   <= e_effective;
            if (mode_start_reg != MODE_PLL) begin
              acc_reg <= 48'd0;
            end
          end

          S_F_ACC3: acc_reg <= add_sum_reg;
          S_F_VEL:  vel_reg <= add_sum_reg;
          S_F_VEL4: vel_reg <= add_sum_reg;
          S_F_CODE: vel_reg <= add_sum_reg;

          // rate outputs
          S_O_CARR: begin
            if (complete_reg && dll_second) begin
              code_int_reg <= add_sum_reg;
            end
          end

          S_O_AID:   carr48_reg <= add_sum_reg;
          S_O_CODE2: code48_reg <= add_sum_reg;
          S_O_RES:   code48_reg <= add_sum_reg;

          S_O_RES2: begin
            carr_out_reg <= add_sum_reg[47:16];
            carr_res_reg <= add_sum_reg[15:0];
          end

          S_O_RES3: begin
            code_out_reg <= add_sum_reg[47:16];
            code_res_reg <= add_sum_reg[15:0];
          end

          // state write-back
          S_WRITE: begin
            ram_en   <= 1'b1;
            ram_we   <= 1'b1;
            ram_addr <= {ch_reg, word_reg};
            case (word_reg)
              4'd0: ram_wdata <= {code_res_reg, code_int_reg};
              4'd1: ram_wdata <= {carr_res_reg, vel_reg};
              4'd2: ram_wdata <= {theta_prev_reg, acc_reg};
              4'd3: ram_wdata <= coh_reg[63:0];
              4'd4: ram_wdata <= coh_reg[127:64];
              4'd5: ram_wdata <= coh_reg[191:128];
              4'd6: ram_wdata <= prev_prompt_reg;
              4'd7: ram_wdata <= {15'd0, lock_metric_reg, cn0_ratio_reg};
              default: ram_wdata <= flag_word;
            endcase
          end

          default: ;
        endcase
      end
    end
  end

  // The third-order integrator runs in PLL mode only, and S_F_ACC clears it in
  // the other modes. While the FLL still assists, the PLL is second order, so
  // ACC cannot wind up during pull-in or carry a stale ramp into FLL_PLL.
  assign phi_integrated = (mode_start_reg == MODE_PLL) ? phi_effective : 16'd0;

  // fields used by the other parts of the run
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{
    1'b0,
    cfg_reg[319:32],
    ctrl_word[31:6],
    ctrl_word[1],
    sums_reg[319:256],
    sums_reg[63:0],
    flags_reg[7],
    flags_reg[3:2],
    flags_reg[0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
