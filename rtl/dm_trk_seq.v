module dm_trk_seq (
    input                clk,
    input                rst_n,
    input                disp_valid,
    input      [    4:0] disp_channel,
    input      [  618:0] disp_entry,
    input                disp_stale,
    output               core_ready,
    input      [10239:0] ch_loop_cfg,
    input      [   99:0] sec_codes,
    input      [   63:0] ch_sec_sel,
    input      [   31:0] sync_done,
    input      [   31:0] sync_polarity,
    input      [   31:0] bj_verified,
    input                init_filter,
    input                step_take,
    input                complete,
    input                norm_zero,
    input                events_pending,
    input                lock_room,
    input                rec_busy,
    output reg [    6:0] step_reg,
    output               step_go,
    output reg [    3:0] word_reg,
    output reg [    4:0] ch_reg,
    output reg [  383:0] sums_reg,
    output reg [   63:0] first_reg,
    output reg [   17:0] length_reg,
    output reg [   43:0] phase_reg,
    output reg [    4:0] epoch_reg,
    output reg [   15:0] second_reg,
    output reg [    7:0] jumps_reg,
    output reg [    7:0] slews_reg,
    output reg [   31:0] code_in_reg,
    output reg [   31:0] carr_in_reg,
    output reg [    7:0] flags_reg,
    output reg [  319:0] cfg_reg,
    output reg           sec_chip_reg,
    output reg           sync_done_reg,
    output reg           sync_polarity_reg,
    output reg           verified_reg
);

  `include "dm_defs.vh"
  `include "dm_trk_defs.vh"

  reg [6:0] return_reg;
  reg [4:0] wait_reg;

  wire dll_second = cfg_reg[CTRL_DLL_ORDER];
  wire pll_third = cfg_reg[CTRL_PLL_ORDER];

  function sec_chip;
    input [24:0] code;
    input [4:0] epoch;
    begin
      sec_chip = (epoch <= 5'd24) ? code[epoch] : 1'b0;
    end
  endfunction

  // secondary code of the dispatched channel
  wire [ 1:0] sec_select = ch_sec_sel[2*disp_channel+:2];
  wire [24:0] sec_code = sec_codes[`DM_E1_SECONDARY*sec_select+:`DM_E1_SECONDARY];

  assign core_ready = step_reg == S_IDLE;
  assign step_go    = wait_reg == 5'd0;

  // dump under service
  always @(posedge clk) begin
    if (rst_n && step_go && step_reg == S_IDLE && disp_valid) begin
      ch_reg            <= disp_channel;
      sums_reg          <= disp_entry[383:0];
      first_reg         <= disp_entry[E_FIRST+:64];
      length_reg        <= disp_entry[E_LENGTH+:18];
      phase_reg         <= disp_entry[E_PHASE+:44];
      epoch_reg         <= disp_entry[E_EPOCH+:5];
      second_reg        <= disp_entry[E_SECOND+:16];
      jumps_reg         <= disp_entry[E_JUMPS+:8];
      slews_reg         <= disp_entry[E_SLEWS+:8];
      code_in_reg       <= disp_entry[E_CODE_RATE+:32];
      carr_in_reg       <= disp_entry[E_CARR_RATE+:32];
      flags_reg         <= disp_entry[E_FLAGS+:8];
      cfg_reg           <= ch_loop_cfg[CFG_W*disp_channel+:CFG_W];
      sec_chip_reg      <= sec_chip(sec_code, disp_entry[E_EPOCH+:5]);
      sync_done_reg     <= sync_done[disp_channel];
      sync_polarity_reg <= sync_polarity[disp_channel];
      verified_reg      <= bj_verified[disp_channel];
    end
  end

  // steps
  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg   <= S_IDLE;
      return_reg <= S_IDLE;
      wait_reg   <= 5'd0;
      word_reg   <= 4'd0;
    end else if (!step_go) begin
      wait_reg <= wait_reg - 5'd1;
    end else begin
      case (step_reg)
        S_IDLE: begin
          if (disp_valid) begin
            word_reg <= 4'd0;
            step_reg <= (disp_entry[E_FLAGS+`DM_DUMP_PARTIAL] | disp_stale) ? S_PARTIAL : S_READ;
          end
        end

        // state words
        S_READ: begin
          word_reg <= word_reg + 4'd1;
          if (word_reg == STATE_WORDS + 1) begin
            step_reg <= S_INIT;
          end
        end

        // initialization and carrier step
        S_INIT: step_reg <= S_INIT_CODE;

        S_INIT_CODE: begin
          if (init_filter) begin
            return_reg <= S_INIT_CODE2;
            step_reg   <= U_AID;
          end else begin
            step_reg <= S_STEP;
          end
        end

        S_INIT_CODE2: begin
          return_reg <= S_INIT_CODE3;
          step_reg   <= U_ADD;
        end

        S_INIT_CODE3: step_reg <= S_STEP;

        S_STEP: begin
          if (step_take) begin
            return_reg <= S_STEP2;
            step_reg   <= U_ADD;
          end else begin
            step_reg <= S_WIPE;
          end
        end

        S_STEP2: step_reg <= S_WIPE;

        // wipe, coherent sum and normalization
        S_WIPE: step_reg <= S_COH;
        S_COH:  step_reg <= S_NORM_A;

        S_NORM_A: begin
          wait_reg <= LAT_NORM + 5'd1;
          step_reg <= S_NORM_A2;
        end

        S_NORM_A2: begin
          wait_reg <= LAT_NORM + 5'd1;
          step_reg <= S_NORM_B2;
        end

        S_NORM_B2: step_reg <= complete ? S_PLL : S_CN;

        // discriminators
        S_PLL: begin
          return_reg <= S_PLL2;
          step_reg   <= U_VEC;
        end

        S_PLL2: step_reg <= S_DLL;

        S_DLL: begin
          wait_reg <= LAT_MUL;
          step_reg <= S_DLL1;
        end

        S_DLL1: begin
          wait_reg <= LAT_MUL;
          step_reg <= S_DLL2;
        end

        S_DLL2: begin
          wait_reg <= LAT_MUL;
          step_reg <= S_DLL3;
        end

        S_DLL3: begin
          wait_reg <= LAT_MUL;
          step_reg <= S_DLL4;
        end

        S_DLL4: begin
          return_reg <= S_DLL5;
          step_reg   <= U_ND;
        end

        S_DLL5: step_reg <= S_CN;

        // c/n0 and phase-lock statistics
        S_CN: begin
          return_reg <= S_CN1;
          step_reg   <= U_VEC;
        end

        S_CN1: begin
          return_reg <= S_CN2;
          step_reg   <= U_VEC;
        end

        S_CN2: begin
          return_reg <= S_CN3;
          step_reg   <= U_ND;
        end

        S_CN3: begin
          wait_reg <= LAT_MUL;
          step_reg <= S_CN4;
        end

        S_CN4: step_reg <= S_CN5;
        S_CN5: step_reg <= S_CN6;
        S_CN6: step_reg <= S_LK;

        S_LK: begin
          wait_reg <= LAT_MUL;
          step_reg <= S_LK1;
        end

        S_LK1: begin
          wait_reg <= LAT_MUL;
          step_reg <= S_LK2;
        end

        S_LK2: begin
          return_reg <= S_LK3;
          step_reg   <= U_ND;
        end

        S_LK3: step_reg <= S_LK4;
        S_LK4: step_reg <= S_LOG;

        // c/n0 in db-hz
        S_LOG:   step_reg <= S_LOG1;
        S_LOG1:  step_reg <= S_LOG2;
        S_LOG2:  step_reg <= S_LOG2B;
        S_LOG2B: step_reg <= S_LOG3;

        S_LOG3: begin
          wait_reg <= LAT_MUL;
          step_reg <= S_LOG4;
        end

        S_LOG4: step_reg <= S_LOG5;
        S_LOG5: step_reg <= S_LOCK;

        // lock detectors and carrier mode
        S_LOCK:  step_reg <= S_LOCK2;
        S_LOCK2: step_reg <= S_LOCK3;
        S_LOCK3: step_reg <= complete ? S_F_ACC : S_O_CARR;

        // loop filters
        S_F_ACC: begin
          if (pll_third) begin
            return_reg <= S_F_ACC2;
            step_reg   <= U_TERM;
          end else begin
            step_reg <= S_F_VEL2;
          end
        end

        S_F_ACC2: begin
          return_reg <= S_F_ACC3;
          step_reg   <= U_ADD;
        end

        S_F_ACC3: begin
          return_reg <= S_F_VEL;
          step_reg   <= U_ADD;
        end

        S_F_VEL: step_reg <= S_F_VEL2;

        S_F_VEL2: begin
          return_reg <= S_F_VEL3;
          step_reg   <= U_TERM;
        end

        S_F_VEL3: begin
          return_reg <= S_F_VEL4;
          step_reg   <= U_ADD;
        end

        S_F_VEL4: begin
          return_reg <= S_F_VEL5;
          step_reg   <= U_TERM;
        end

        S_F_VEL5: begin
          return_reg <= S_F_CODE;
          step_reg   <= U_ADD;
        end

        S_F_CODE: begin
          if (dll_second) begin
            return_reg <= S_F_CODE2;
            step_reg   <= U_TERM;
          end else begin
            step_reg <= S_O_CARR;
          end
        end

        S_F_CODE2: begin
          return_reg <= S_O_CARR;
          step_reg   <= U_ADD;
        end

        // rate outputs
        S_O_CARR: begin
          return_reg <= S_O_CARR2;
          step_reg   <= U_TERM;
        end

        S_O_CARR2: begin
          return_reg <= S_O_AID;
          step_reg   <= U_ADD;
        end

        S_O_AID: begin
          return_reg <= S_O_CODE;
          step_reg   <= U_AID;
        end

        S_O_CODE: begin
          return_reg <= S_O_CODE2;
          step_reg   <= U_ADD;
        end

        S_O_CODE2: begin
          return_reg <= S_O_CODE3;
          step_reg   <= U_TERM;
        end

        S_O_CODE3: begin
          return_reg <= S_O_RES;
          step_reg   <= U_ADD;
        end

        S_O_RES: begin
          return_reg <= S_O_RES2;
          step_reg   <= U_ADD;
        end

        S_O_RES2: begin
          return_reg <= S_O_RES3;
          step_reg   <= U_ADD;
        end

        S_O_RES3: step_reg <= S_NB;

        // not_before, write-back, events and record
        S_NB: step_reg <= S_NB2;

        S_NB2: begin
          word_reg <= 4'd0;
          step_reg <= S_WRITE;
        end

        S_WRITE: begin
          word_reg <= word_reg + 4'd1;
          if (word_reg == STATE_WORDS - 1) begin
            step_reg <= S_EVENT;
          end
        end

        S_EVENT: begin
          if (!events_pending) begin
            step_reg <= S_RECORD;
          end else if (lock_room) begin
            step_reg <= S_EVENT2;
          end
        end

        S_EVENT2: begin
          if (!events_pending) begin
            step_reg <= S_RECORD;
          end
        end

        S_RECORD, S_PARTIAL: begin
          if (!rec_busy) begin
            step_reg <= S_IDLE;
          end
        end

        // shared units
        U_TERM: begin
          wait_reg <= LAT_MUL;
          step_reg <= U_TERM2;
        end

        U_TERM2: step_reg <= return_reg;
        U_ADD: step_reg <= U_ADD2;
        U_ADD2: step_reg <= return_reg;
        U_ND: step_reg <= U_ND2;

        U_ND2: begin
          wait_reg <= LAT_NORM + 5'd1;
          step_reg <= U_ND3;
        end

        U_ND3: begin
          if (norm_zero) begin
            step_reg <= return_reg;
          end else begin
            wait_reg <= LAT_CORDIC + 5'd1;
            step_reg <= U_ND4;
          end
        end

        U_ND4: step_reg <= return_reg;

        U_VEC: begin
          wait_reg <= LAT_CORDIC + 5'd1;
          step_reg <= U_VEC2;
        end

        U_VEC2: step_reg <= return_reg;

        U_AID: begin
          wait_reg <= LAT_MUL;
          step_reg <= U_AID2;
        end

        U_AID2: begin
          wait_reg <= LAT_MUL;
          step_reg <= U_AID3;
        end

        U_AID3: step_reg <= U_AID4;
        U_AID4: step_reg <= U_AID5;
        U_AID5: step_reg <= return_reg;

        default: step_reg <= S_IDLE;
      endcase
    end
  end

endmodule
