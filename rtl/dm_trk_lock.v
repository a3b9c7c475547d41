module dm_trk_lock (
    input                 clk,
    input                 rst_n,
    input         [  6:0] step_reg,
    input                 step_go,
    input         [  3:0] word_reg,
    input         [  7:0] flags_reg,
    input         [319:0] cfg_reg,
    input         [ 63:0] ram_rdata,
    input                 init_full_reg,
    input                 statistic_valid_reg,
    input                 complete_reg,
    input                 f_valid_reg,
    input                 verified_reg,
    input         [ 15:0] f_reg,
    input  signed [ 35:0] mul_p,
    input         [ 15:0] nd_q_reg,
    input         [ 17:0] vec_mag_reg,
    output reg    [ 15:0] m_reg,
    output reg    [ 17:0] mag_pilot_reg,
    output reg    [ 23:0] cn0_ratio_reg,
    output reg    [ 24:0] lock_metric_reg,
    output reg    [ 12:0] log_x_reg,
    output reg    [  9:0] cn0_reg,
    output reg    [  4:0] code_count_reg,
    output reg    [  4:0] phase_count_reg,
    output reg    [  4:0] fll_count_reg,
    output reg    [  1:0] code_state_reg,
    output reg    [  1:0] carrier_mode_reg,
    output reg            phase_lock_reg,
    output                events_pending,
    output reg            lock_push,
    output reg    [  7:0] lock_code
);

  `include "dm_defs.vh"
  `include "dm_trk_defs.vh"

  localparam [12:0] LOG_FULL = 13'd5888;
  localparam [10:0] CN0_OFFSET_E1 = 11'd336;
  localparam [10:0] CN0_OFFSET_GPS = 11'd384;
  localparam [9:0] CN0_MAX = 10'd1023;

  reg [23:0] v_reg;
  reg [24:0] diff_reg;
  reg [4:0] log_q_reg;
  reg [7:0] log_g_reg;
  reg [12:0] log_l2_reg;
  reg [10:0] cn0_raw_reg;
  reg [3:0] events_reg;

  // configuration fields
  wire [31:0] ctrl_word = cfg_reg[31:0];
  wire [31:0] lock_word = cfg_reg[255:224];
  wire pll_only = ctrl_word[CTRL_PLL_ONLY];
  wire [2:0] avg_shift = ctrl_word[CTRL_AVG+:3];
  wire [7:0] fll_threshold = ctrl_word[CTRL_FLL_THR+:8];
  wire [4:0] fll_target = count_target(ctrl_word[CTRL_FLL_COUNT+:4]);
  wire [7:0] cn0_threshold = lock_word[LOCK_CN0+:8];
  wire [4:0] code_on_target = count_target(lock_word[LOCK_CODE_ON+:4]);
  wire [4:0] code_off_target = count_target(lock_word[LOCK_CODE_OFF+:4]);
  wire [7:0] phase_threshold = lock_word[LOCK_PHASE+:8];
  wire [4:0] phase_on_target = count_target(lock_word[LOCK_PHASE_ON+:4]);
  wire [4:0] phase_off_target = count_target(lock_word[LOCK_PHASE_OFF+:4]);
  wire gps = flags_reg[`DM_DUMP_GPS];

  function [4:0] count_target;
    input [3:0] field;
    begin
      count_target = (field == 4'd0) ? 5'd16 : {1'b0, field};
    end
  endfunction

  function [4:0] log_table;
    input [3:0] index;
    begin
      case (index)
        4'd0: log_table = 5'd3;
        4'd1: log_table = 5'd9;
        4'd2: log_table = 5'd14;
        4'd3: log_table = 5'd17;
        4'd4: log_table = 5'd20;
        4'd5: log_table = 5'd21;
        4'd6: log_table = 5'd22;
        4'd7: log_table = 5'd22;
        4'd8: log_table = 5'd21;
        4'd9: log_table = 5'd20;
        4'd10: log_table = 5'd18;
        4'd11: log_table = 5'd16;
        4'd12: log_table = 5'd13;
        4'd13: log_table = 5'd10;
        4'd14: log_table = 5'd6;
        default: log_table = 5'd2;
      endcase
    end
  endfunction

  // the helpers below keep a slice of a wider intermediate
  /* verilator lint_off UNUSEDSIGNAL */
  function [7:0] log_fraction;
    input [23:0] ratio;
    input [4:0] msb;
    reg [23:0] shifted;
    begin
      shifted      = ratio << (5'd23 - msb);
      log_fraction = shifted[22:15];
    end
  endfunction

  function [23:0] average_step;
    input [24:0] diff;
    input [2:0] shift;
    reg [24:0] scaled;
    begin
      scaled       = $signed(diff) >>> shift;
      average_step = scaled[23:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // log2 of the ratio average
  reg [4:0] log_q_next;
  integer bit_index;
  always @(*) begin
    log_q_next = 5'd0;
    for (bit_index = 0; bit_index < 24; bit_index = bit_index + 1) begin
      if (cn0_ratio_reg[bit_index]) begin
        log_q_next = bit_index[4:0];
      end
    end
  end
  wire [7:0] log_g_next = log_fraction(cn0_ratio_reg, log_q_reg);

  // averaging steps
  wire [23:0] ratio_delta = average_step(diff_reg, avg_shift);
  wire signed [24:0] metric_delta = $signed(diff_reg) >>> avg_shift;

  // detector decisions
  wire code_above = {1'b0, cn0_reg} >= {1'b0, cn0_threshold, 2'b00};
  wire phase_above = $signed(lock_metric_reg) >= $signed({2'b00, phase_threshold, 15'd0});

  // |f| <= T as two compares side by side, so that no negation precedes them
  wire [16:0] fll_limit = {5'd0, fll_threshold, 4'd0};
  wire signed [16:0] f_plus_limit = $signed({f_reg[15], f_reg}) + $signed(fll_limit);
  wire fll_quiet = f_reg[15] ? f_plus_limit >= 17'sd0 : f_reg <= fll_limit[15:0];

  // carrier-mode step, at most one per run
  reg [4:0] fll_count_next;
  reg [1:0] mode_next;
  always @(*) begin
    fll_count_next = fll_count_reg;
    mode_next      = carrier_mode_reg;
    if (carrier_mode_reg == MODE_FLL && complete_reg) begin
      if (!f_valid_reg || !fll_quiet) begin
        fll_count_next = 5'd0;
      end else if (fll_count_reg + 5'd1 >= fll_target) begin
        fll_count_next = 5'd0;
        mode_next      = MODE_FLL_PLL;
      end else begin
        fll_count_next = fll_count_reg + 5'd1;
      end
    end
    if (carrier_mode_reg == MODE_FLL_PLL && phase_lock_reg && pll_only) begin
      mode_next = MODE_PLL;
    end
    if (carrier_mode_reg == MODE_PLL && !phase_lock_reg) begin
      mode_next = MODE_FLL_PLL;
    end
  end

  assign events_pending = events_reg != 4'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_push  <= 1'b0;
      events_reg <= 4'd0;
    end else begin
      lock_push <= 1'b0;
      if (step_go) begin
        case (step_reg)
          // state words arrive two cycles after their read
          S_READ: begin
            case (word_reg)
              4'd9: {lock_metric_reg, cn0_ratio_reg} <= ram_rdata[48:0];
              4'd10: begin
                phase_lock_reg   <= ram_rdata[FLAG_PHASE_LOCK];
                carrier_mode_reg <= ram_rdata[FLAG_MODE+:2];
                code_state_reg   <= ram_rdata[FLAG_CODE_STATE+:2];
                fll_count_reg    <= ram_rdata[FLAG_FLL_COUNT+:5];
                phase_count_reg  <= ram_rdata[FLAG_PHASE_COUNT+:5];
                code_count_reg   <= ram_rdata[FLAG_CODE_COUNT+:5];
              end
              default: ;
            endcase
          end

          // initialization
          S_INIT_CODE: begin
            if (init_full_reg) begin
              code_state_reg   <= CODE_PULL_IN;
              phase_lock_reg   <= 1'b0;
              carrier_mode_reg <= MODE_FLL;
              code_count_reg   <= 5'd0;
              phase_count_reg  <= 5'd0;
              fll_count_reg    <= 5'd0;
            end
          end

          // c/n0 statistic
          S_CN1: mag_pilot_reg <= vec_mag_reg;
          S_CN4: v_reg <= mul_p[30:7];
          S_CN5: diff_reg <= {1'b0, v_reg} - {1'b0, cn0_ratio_reg};

          S_CN6: begin
            if (init_full_reg) begin
              cn0_ratio_reg <= statistic_valid_reg ? v_reg : 24'h800000;
            end else if (statistic_valid_reg) begin
              cn0_ratio_reg <= cn0_ratio_reg + ratio_delta;
            end
          end

          // phase-lock statistic
          S_LK3: begin
            m_reg    <= nd_q_reg;
            diff_reg <= {{1{nd_q_reg[15]}}, nd_q_reg, 8'd0} - lock_metric_reg;
          end

          S_LK4: begin
            if (init_full_reg) begin
              lock_metric_reg <= {m_reg[15], m_reg, 8'd0};
            end else begin
              lock_metric_reg <= lock_metric_reg + metric_delta;
            end
          end

          // c/n0 in db-hz
          S_LOG:  log_q_reg <= log_q_next;
          S_LOG1: log_g_reg <= log_g_next;

          S_LOG2: begin
            log_l2_reg <= {log_q_reg, 8'd0} + {5'd0, log_g_reg} + {8'd0, log_table(log_g_reg[7:4])};
          end

          S_LOG2B: log_x_reg <= (log_l2_reg > LOG_FULL) ? 13'd0 : LOG_FULL - log_l2_reg;
          S_LOG4:  cn0_raw_reg <= mul_p[26:16] + (gps ? CN0_OFFSET_GPS : CN0_OFFSET_E1);

          S_LOG5: begin
            if (cn0_ratio_reg == 24'd0 || cn0_raw_reg > {1'b0, CN0_MAX}) begin
              cn0_reg <= CN0_MAX;
            end else begin
              cn0_reg <= cn0_raw_reg[9:0];
            end
          end

          // code lock
          S_LOCK: begin
            events_reg <= 4'd0;
            if (code_state_reg == CODE_LOCKED) begin
              if (code_above) begin
                code_count_reg <= 5'd0;
              end else if (code_count_reg + 5'd1 >= code_off_target) begin
                code_count_reg           <= 5'd0;
                code_state_reg           <= CODE_LOST;
                events_reg[EV_CODE_LOST] <= 1'b1;
                carrier_mode_reg         <= MODE_FLL;
                fll_count_reg            <= 5'd0;
                phase_count_reg          <= 5'd0;
                if (phase_lock_reg) begin
                  phase_lock_reg            <= 1'b0;
                  events_reg[EV_PHASE_LOST] <= 1'b1;
                end
              end else begin
                code_count_reg <= code_count_reg + 5'd1;
              end
            end else begin
              if (!code_above) begin
                code_count_reg <= 5'd0;
              end else if (code_count_reg + 5'd1 >= code_on_target) begin
                if (verified_reg) begin
                  code_count_reg             <= 5'd0;
                  code_state_reg             <= CODE_LOCKED;
                  events_reg[EV_CODE_GAINED] <= 1'b1;
                end
              end else begin
                code_count_reg <= code_count_reg + 5'd1;
              end
            end
          end

          // phase lock, with the pll closed
          S_LOCK2: begin
            if (code_state_reg == CODE_LOCKED && carrier_mode_reg != MODE_FLL) begin
              if (phase_lock_reg) begin
                if (phase_above) begin
                  phase_count_reg <= 5'd0;
                end else if (phase_count_reg + 5'd1 >= phase_off_target) begin
                  phase_count_reg           <= 5'd0;
                  phase_lock_reg            <= 1'b0;
                  events_reg[EV_PHASE_LOST] <= 1'b1;
                end else begin
                  phase_count_reg <= phase_count_reg + 5'd1;
                end
              end else begin
                if (!phase_above) begin
                  phase_count_reg <= 5'd0;
                end else if (phase_count_reg + 5'd1 >= phase_on_target) begin
                  phase_count_reg             <= 5'd0;
                  phase_lock_reg              <= 1'b1;
                  events_reg[EV_PHASE_GAINED] <= 1'b1;
                end else begin
                  phase_count_reg <= phase_count_reg + 5'd1;
                end
              end
            end
          end

          // carrier mode
          S_LOCK3: begin
            if (!events_reg[EV_CODE_LOST]) begin
              fll_count_reg    <= fll_count_next;
              carrier_mode_reg <= mode_next;
            end
          end

          // lock events, one per cycle
          S_EVENT2: begin
            if (events_reg != 4'd0) begin
              lock_push <= 1'b1;
              if (events_reg[EV_PHASE_LOST]) begin
                lock_code                 <= `DM_EVT_PHASE_UNLOCK;
                events_reg[EV_PHASE_LOST] <= 1'b0;
              end else if (events_reg[EV_CODE_LOST]) begin
                lock_code                <= `DM_EVT_CODE_UNLOCK;
                events_reg[EV_CODE_LOST] <= 1'b0;
              end else if (events_reg[EV_CODE_GAINED]) begin
                lock_code                  <= `DM_EVT_CODE_LOCK;
                events_reg[EV_CODE_GAINED] <= 1'b0;
              end else begin
                lock_code                   <= `DM_EVT_PHASE_LOCK;
                events_reg[EV_PHASE_GAINED] <= 1'b0;
              end
            end
          end

          default: ;
        endcase
      end
    end
  end

  // fields used by the other parts of the run
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{
    1'b0,
    cfg_reg[319:256],
    cfg_reg[223:32],
    ctrl_word[31:28],
    ctrl_word[15:11],
    ctrl_word[7],
    ctrl_word[5:0],
    ram_rdata[63:49],
    mul_p[35:31],
    mul_p[6:0],
    flags_reg[7],
    flags_reg[5:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
