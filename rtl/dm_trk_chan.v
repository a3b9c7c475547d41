module dm_trk_chan #(
    parameter ENGINES = 4
) (
    input                       clk,
    input                       rst_n,
    input      [           6:0] step_reg,
    input                       step_go,
    input      [           4:0] ch_reg,
    input      [         383:0] sums_reg,
    input      [          63:0] first_reg,
    input      [          17:0] length_reg,
    input      [          43:0] phase_reg,
    input      [           4:0] epoch_reg,
    input      [          15:0] second_reg,
    input      [           7:0] jumps_reg,
    input      [           7:0] slews_reg,
    input      [          31:0] code_in_reg,
    input      [          31:0] carr_in_reg,
    input      [           7:0] flags_reg,
    input      [         319:0] cfg_reg,
    input      [   ENGINES-1:0] overrun_valid,
    input      [ 5*ENGINES-1:0] overrun_channel,
    input                       bj_valid,
    input      [           4:0] bj_channel,
    input      [           1:0] bj_dir,
    input                       sync_step_valid,
    input      [           4:0] sync_step_channel,
    input                       sync_step_dir,
    input      [ 8*ENGINES-1:0] restart_hit,
    input      [ 8*ENGINES-1:0] stale,
    input                       step_take_reg,
    input                       coast_reg,
    input                       init_full_reg,
    input                       wiped_reg,
    input                       f_valid_reg,
    input                       complete_reg,
    input      [           4:0] coh_count_reg,
    input      [          15:0] phi_reg,
    input      [          15:0] f_reg,
    input      [          15:0] e_reg,
    input      [          31:0] code_out_reg,
    input      [          31:0] carr_out_reg,
    input      [          15:0] m_reg,
    input      [          23:0] cn0_ratio_reg,
    input      [          24:0] lock_metric_reg,
    input      [           9:0] cn0_reg,
    input      [           4:0] code_count_reg,
    input      [           4:0] phase_count_reg,
    input      [           4:0] fll_count_reg,
    input      [           1:0] code_state_reg,
    input      [           1:0] carrier_mode_reg,
    input                       phase_lock_reg,
    input                       rec_busy,
    output                      initialized,
    output                      break_pending,
    output                      step_pending,
    output                      step_sign,
    output reg [   ENGINES-1:0] upd_valid,
    output reg [ 5*ENGINES-1:0] upd_channel,
    output reg [32*ENGINES-1:0] upd_code_rate,
    output reg [32*ENGINES-1:0] upd_carr_rate,
    output reg [ 2*ENGINES-1:0] upd_jump,
    output reg [64*ENGINES-1:0] upd_not_before,
    output                      rec_load,
    output     [        1023:0] rec_words,
    output     [           4:0] lock_channel,
    output     [         319:0] lock_words,
    output     [     32*16-1:0] trk_status
);

  `include "dm_defs.vh"
  `include "dm_trk_defs.vh"

  localparam NCH = 8 * ENGINES;
  localparam CHW = (ENGINES == 1) ? 3 : 5;
  localparam [18:0] UPDATE_LEAD = `DM_UPDATE_LEAD;

  // per-channel flags
  reg  [   NCH-1:0] initialized_reg;
  reg  [   NCH-1:0] break_reg;
  reg  [   NCH-1:0] jump_pending_reg;
  reg  [ 2*NCH-1:0] jump_dir_reg;
  reg  [   NCH-1:0] step_pending_reg;
  reg  [   NCH-1:0] step_sign_reg;
  reg  [16*NCH-1:0] status_reg;

  // update index and end index
  reg  [      18:0] lead_reg;
  reg  [      63:0] not_before_reg;
  reg               nb_carry_reg;
  reg  [      63:0] end_index_reg;
  reg               end_carry_reg;

  wire [   CHW-1:0] ch_index = ch_reg[CHW-1:0];
  wire [      31:0] ctrl_word = cfg_reg[31:0];
  wire [      31:0] ovr_code_word = cfg_reg[287:256];
  wire [      31:0] ovr_carr_word = cfg_reg[319:288];
  wire              override = ctrl_word[CTRL_OVERRIDE];
  wire              gps = flags_reg[`DM_DUMP_GPS];

  assign initialized   = initialized_reg[ch_index];
  assign break_pending = break_reg[ch_index];
  assign step_pending  = step_pending_reg[ch_index];
  assign step_sign     = step_sign_reg[ch_index];

  // engine of the channel
  wire [1:0] engine_now = (ENGINES == 1) ? 2'd0 : ch_reg[4:3];
  wire [1:0] jump_now = jump_pending_reg[ch_index] ? jump_dir_reg[2*ch_index+:2] : `DM_JUMP_NONE;
  wire [15:0] status_now = {
    1'b1, override, carrier_mode_reg, phase_lock_reg, code_state_reg == CODE_LOCKED, cn0_reg
  };

  // run completion
  wire record_done = step_go && step_reg == S_RECORD && !rec_busy;
  wire partial_done = step_go && step_reg == S_PARTIAL && !rec_busy;
  wire init_step = step_go && step_reg == S_INIT;

  // index sums
  always @(posedge clk) begin
    if (step_go) begin
      case (step_reg)
        S_INIT: lead_reg <= {1'b0, length_reg} + UPDATE_LEAD;

        S_NB: begin
          {nb_carry_reg, not_before_reg[31:0]} <= {1'b0, first_reg[31:0]} + {14'd0, lead_reg};
          {end_carry_reg, end_index_reg[31:0]} <= {1'b0, first_reg[31:0]} + {15'd0, length_reg};
        end

        S_NB2: begin
          not_before_reg[63:32] <= first_reg[63:32] + {31'd0, nb_carry_reg};
          end_index_reg[63:32]  <= first_reg[63:32] + {31'd0, end_carry_reg};
        end

        default: ;
      endcase
    end
  end

  // A restart that comes while the run is in service withholds its update.
  // The run still writes its state and record, which the START reinitializes.
  reg  run_stale_reg;
  wire run_restart = restart_hit[ch_index];
  wire withheld = run_stale_reg | run_restart;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_stale_reg <= 1'b0;
    end else if (step_reg == S_IDLE) begin
      run_stale_reg <= 1'b0;
    end else if (run_restart) begin
      run_stale_reg <= 1'b1;
    end
  end

  // The record is loaded in the last cycle of the run, while the step still
  // tells a partial dump apart and the sent jump is still pending.
  assign rec_load = record_done | partial_done;

  // per-channel flags
  integer channel;
  integer engine;
  always @(posedge clk) begin
    if (!rst_n) begin
      initialized_reg  <= {NCH{1'b0}};
      break_reg        <= {NCH{1'b0}};
      jump_pending_reg <= {NCH{1'b0}};
      jump_dir_reg     <= {2 * NCH{1'b0}};
      step_pending_reg <= {NCH{1'b0}};
      step_sign_reg    <= {NCH{1'b0}};
      status_reg       <= {16 * NCH{1'b0}};
    end else begin
      if (record_done) begin
        initialized_reg[ch_index]   <= 1'b1;
        break_reg[ch_index]         <= 1'b0;
        jump_pending_reg[ch_index]  <= 1'b0;
        status_reg[16*ch_index+:16] <= status_now;
      end
      if (partial_done) begin
        break_reg[ch_index] <= 1'b1;
        if (flags_reg[`DM_DUMP_START]) begin
          initialized_reg[ch_index]   <= 1'b0;
          status_reg[16*ch_index+:16] <= 16'd0;
        end
      end
      if (init_step) begin
        step_pending_reg[ch_index] <= 1'b0;
      end
      for (engine = 0; engine < ENGINES; engine = engine + 1) begin
        if (overrun_valid[engine]) begin
          break_reg[overrun_channel[5*engine+:CHW]] <= 1'b1;
        end
      end
      for (channel = 0; channel < NCH; channel = channel + 1) begin
        if (restart_hit[channel]) begin
          jump_pending_reg[channel] <= 1'b0;
          step_pending_reg[channel] <= 1'b0;
        end else if (!stale[channel]) begin
          if (bj_valid && bj_channel == channel[4:0]) begin
            jump_pending_reg[channel]  <= 1'b1;
            jump_dir_reg[2*channel+:2] <= bj_dir;
          end
          if (sync_step_valid && sync_step_channel == channel[4:0]) begin
            step_pending_reg[channel] <= 1'b1;
            step_sign_reg[channel]    <= sync_step_dir;
          end
        end
      end
    end
  end

  // updates
  always @(posedge clk) begin
    if (!rst_n) begin
      upd_valid <= {ENGINES{1'b0}};
    end else begin
      for (engine = 0; engine < ENGINES; engine = engine + 1) begin
        upd_valid[engine] <= record_done && !withheld && engine_now == engine[1:0];
      end
    end
  end

  always @(posedge clk) begin
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      if (record_done && engine_now == engine[1:0]) begin
        upd_channel[5*engine+:5]      <= ch_reg;
        upd_code_rate[32*engine+:32]  <= override ? ovr_code_word : code_out_reg;
        upd_carr_rate[32*engine+:32]  <= override ? ovr_carr_word : carr_out_reg;
        upd_jump[2*engine+:2]         <= jump_now;
        upd_not_before[64*engine+:64] <= not_before_reg;
      end
    end
  end

  // record words
  wire partial_run = step_reg == S_PARTIAL;
  wire override_flag = ~partial_run & override;
  wire [63:0] word_header = {
    32'd0, 1'b0, gps, 6'd0, 3'd0, ch_reg, override_flag, flags_reg[5:0], 1'b0, 4'd0, `DM_REC_DUMP
  };
  wire [63:0] word_span = {second_reg, 3'd0, epoch_reg, slews_reg, jumps_reg, 6'd0, length_reg};
  wire [63:0] word_rates = {carr_in_reg, code_in_reg};
  wire [63:0] word_phase = {20'd0, phase_reg};
  wire [63:0] word_discriminators = {m_reg, f_reg, phi_reg, e_reg};
  wire [63:0] word_commanded = {carr_out_reg, code_out_reg};
  wire [63:0] word_averages = {7'd0, lock_metric_reg, 8'd0, cn0_ratio_reg};
  wire [63:0] word_run = {
    9'd0,
    withheld,
    override,
    jump_now,
    step_take_reg,
    coast_reg,
    init_full_reg,
    wiped_reg,
    f_valid_reg,
    complete_reg,
    coh_count_reg,
    3'd0,
    fll_count_reg,
    3'd0,
    phase_count_reg,
    3'd0,
    code_count_reg,
    status_now
  };
  wire [319:0] run_words = {
    not_before_reg, word_run, word_averages, word_commanded, word_discriminators
  };

  assign rec_words = {
    partial_run ? 320'd0 : run_words,
    sums_reg,
    word_phase,
    word_rates,
    word_span,
    first_reg,
    word_header
  };

  // lock event words
  assign lock_channel = ch_reg;
  assign lock_words = {first_reg, word_commanded, word_averages, word_run, end_index_reg};

  // status
  generate
    if (NCH < 32) begin : g_status_pad
      assign trk_status = {{16 * (32 - NCH) {1'b0}}, status_reg};
    end else begin : g_status_full
      assign trk_status = status_reg;
    end
  endgenerate

  // fields used by the other parts of the run
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, cfg_reg[255:32], ctrl_word[31:5], ctrl_word[3:0], flags_reg[7]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
