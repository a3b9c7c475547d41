module dm_nco_intake #(
    parameter ENGINE = 0
) (
    input clk,
    input rst_n,

    input        sample_valid,
    input [63:0] sample_index,

    input        cmd_valid,
    input [ 4:0] cmd_channel,
    input [ 2:0] cmd_op,
    input [63:0] cmd_index,
    input [63:0] cmd_start_index,
    input [64:0] cmd_code_phase,
    input [31:0] cmd_carr_phase,
    input [31:0] cmd_code_rate,
    input [31:0] cmd_carr_rate,
    input [63:0] cmd_slew,
    input [63:0] cmd_mode,

    input        upd_valid,
    input [ 4:0] upd_channel,
    input [31:0] upd_code_rate,
    input [31:0] upd_carr_rate,
    input [ 1:0] upd_jump,
    input [63:0] upd_not_before,

    input [127:0] mode_slots,
    input [  7:0] long_state,

    input [ 2:0] turn_channel,
    input [63:0] turn_index,
    input [63:0] turn_first,

    output reg [2:0] cmp_effect,
    output reg [2:0] cmp_first,
    output reg [2:0] cmp_stop,
    output reg [2:0] cmp_mode,
    output reg [2:0] cmp_slew,
    output reg [2:0] cmp_upd,
    output reg [2:0] cmp_late,
    output reg       fresh_start,
    output reg       fresh_stop,
    output reg       fresh_mode,
    output reg       fresh_slew,

    input  [ 2:0] decide_channel,
    output        pend_run,
    output        pend_wait,
    output        pend_start,
    output        pend_stop,
    output        pend_stop_old,
    output        pend_mode,
    output        pend_mode_old,
    output        pend_mode_slot,
    output        pend_slew,
    output        pend_slew_old,
    output        pend_slew_norm,
    output        pend_upd,
    output        upd_same,
    output [ 1:0] jump_pending,
    output [ 1:0] jump_update,
    output [51:0] mode_pending,
    output [51:0] start_mode,
    output [64:0] start_phase,
    output [31:0] start_carr,
    output [31:0] start_code_rate,
    output [31:0] start_carr_rate,
    output [31:0] upd_code_rate_pending,
    output [31:0] upd_carr_rate_pending,
    output [31:0] slew_frac,
    output [11:0] slew_chip,
    output [ 4:0] slew_epoch,
    output [15:0] slew_second,
    output        slew_period,

    input        decide_valid,
    input        decide_run,
    input        decide_wait,
    input [ 1:0] decide_jump,
    input        decide_start_go,
    input        decide_late,
    input        clear_start,
    input        clear_stop,
    input        clear_mode,
    input        clear_slew,
    input        clear_upd,
    input [15:0] decide_slots,

    input        step_valid,
    input [ 2:0] step_channel,
    input [15:0] step_slots,

    input  [ 2:0] target_channel,
    output        target_valid,
    output [11:0] target_base,
    output [15:0] target_slots,
    output        target_long,

    input        late_valid,
    input [ 2:0] late_channel,
    input [63:0] late_index,

    input [79:0] slot_tags,

    output [31:0] ch_state,
    output [63:0] ch_late_count,
    output        start_late_valid,
    output [ 4:0] start_late_channel,
    output        run_valid,
    output [ 4:0] run_channel,
    output [ 3:0] run_tag,
    output [31:0] run_tags,
    output        ev_valid,
    output [ 4:0] ev_channel,
    output [ 7:0] ev_code,
    output [63:0] ev_index
);

  `include "dm_defs.vh"

  localparam CHANNELS = 8;
  localparam MODE_W = 52;
  localparam [1:0] ENGINE_ID = ENGINE;

  function [11:0] code_length;
    input long_code;
    begin
      code_length = long_code ? `DM_GPS_CHIPS : `DM_E1_CHIPS;
    end
  endfunction

  function gps_slot;
    input [7:0] slot_number;
    begin
      gps_slot = slot_number >= `DM_E1_SLOTS;
    end
  endfunction

  // threshold compare split in halves: {high greater, high equal, low greater or equal}
  function [2:0] split_compare;
    input [63:0] value;
    input [63:0] threshold;
    begin
      split_compare = {
        value[63:32] > threshold[63:32],
        value[63:32] == threshold[63:32],
        value[31:0] >= threshold[31:0]
      };
    end
  endfunction

  // control state
  reg [CHANNELS-1:0] run_reg;
  reg [CHANNELS-1:0] wait_reg;
  reg [CHANNELS-1:0] start_pend_reg;
  reg [CHANNELS-1:0] stop_pend_reg;
  reg [CHANNELS-1:0] stop_old_reg;
  reg [CHANNELS-1:0] mode_pend_reg;
  reg [CHANNELS-1:0] mode_old_reg;
  reg [CHANNELS-1:0] mode_slot_reg;
  reg [CHANNELS-1:0] slew_pend_reg;
  reg [CHANNELS-1:0] slew_old_reg;
  reg [CHANNELS-1:0] slew_norm_reg;
  reg [CHANNELS-1:0] upd_pend_reg;
  reg [1:0] jump_pend_reg[0:CHANNELS-1];
  reg [1:0] slew_gen_reg[0:CHANNELS-1];
  reg [1:0] upd_gen_reg[0:CHANNELS-1];
  reg [7:0] late_count_reg[0:CHANNELS-1];

  // pending operands
  reg [63:0] start_index_reg[0:CHANNELS-1];
  reg [63:0] start_thresh_reg[0:CHANNELS-1];
  reg [64:0] start_phase_reg[0:CHANNELS-1];
  reg [31:0] start_carr_reg[0:CHANNELS-1];
  reg [31:0] start_code_rate_reg[0:CHANNELS-1];
  reg [31:0] start_carr_rate_reg[0:CHANNELS-1];
  reg [MODE_W-1:0] start_mode_reg[0:CHANNELS-1];
  reg [63:0] stop_thresh_reg[0:CHANNELS-1];
  reg [MODE_W-1:0] mode_value_reg[0:CHANNELS-1];
  reg [63:0] mode_thresh_reg[0:CHANNELS-1];
  reg [31:0] slew_frac_reg[0:CHANNELS-1];
  reg [31:0] slew_whole_reg[0:CHANNELS-1];
  reg [63:0] slew_thresh_reg[0:CHANNELS-1];
  reg [11:0] slew_chip_reg[0:CHANNELS-1];
  reg [4:0] slew_epoch_reg[0:CHANNELS-1];
  reg [15:0] slew_second_reg[0:CHANNELS-1];
  reg [CHANNELS-1:0] slew_period_reg;
  reg [31:0] upd_code_rate_reg[0:CHANNELS-1];
  reg [31:0] upd_carr_rate_reg[0:CHANNELS-1];
  reg [1:0] upd_jump_reg[0:CHANNELS-1];
  reg [63:0] upd_not_before_reg[0:CHANNELS-1];

  wire [127:0] start_slots;

  genvar g;
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_start_slots
      assign start_slots[g*16+:16] = start_mode_reg[g][19:4];
    end
  endgenerate

  // command leads of the held sample
  reg commit_reg;
  reg [32:0] near_low_reg;
  reg [32:0] far_low_reg;
  reg [31:0] lead_high_reg;
  reg [63:0] near_reg;
  reg [63:0] far_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_reg <= 1'b0;
    end else begin
      commit_reg <= sample_valid;
    end
  end

  always @(posedge clk) begin
    if (sample_valid) begin
      near_low_reg  <= {1'b0, sample_index[31:0]} + `DM_CMD_LEAD;
      far_low_reg   <= {1'b0, sample_index[31:0]} + `DM_SLEW_LEAD;
      lead_high_reg <= sample_index[63:32];
    end
  end

  // The leads hold c + CMD_LEAD and c + SLEW_LEAD from t0(c) + 2 to the commit cycle
  // t0(c) + 9, which is the whole arrival window of a command of sample c.
  always @(posedge clk) begin
    if (commit_reg) begin
      near_reg <= {near_low_reg[32] ? lead_high_reg + 32'd1 : lead_high_reg, near_low_reg[31:0]};
      far_reg  <= {far_low_reg[32] ? lead_high_reg + 32'd1 : lead_high_reg, far_low_reg[31:0]};
    end
  end

  // command arrival and staging
  wire refused;
  wire run_refused;
  wire tag_live;
  wire accept_valid;
  wire accept_start;
  wire [2:0] arrive_channel;
  wire [CHANNELS-1:0] batch_start;
  wire [CHANNELS-1:0] batch_stop;
  wire [CHANNELS-1:0] batch_stop_old;
  wire [CHANNELS-1:0] batch_mode;
  wire [CHANNELS-1:0] batch_mode_old;
  wire [CHANNELS-1:0] batch_slew;
  wire [CHANNELS-1:0] batch_slew_old;
  wire [63:0] batch_start_index[0:CHANNELS-1];
  wire [64:0] batch_phase[0:CHANNELS-1];
  wire [31:0] batch_carr[0:CHANNELS-1];
  wire [31:0] batch_code_rate[0:CHANNELS-1];
  wire [31:0] batch_carr_rate[0:CHANNELS-1];
  wire [MODE_W-1:0] batch_start_mode[0:CHANNELS-1];
  wire [MODE_W-1:0] batch_mode_value[0:CHANNELS-1];
  wire [63:0] batch_slew_value[0:CHANNELS-1];
  wire [511:0] batch_start_index_flat;
  wire [519:0] batch_phase_flat;
  wire [255:0] batch_carr_flat;
  wire [255:0] batch_code_rate_flat;
  wire [255:0] batch_carr_rate_flat;
  wire [415:0] batch_start_mode_flat;
  wire [415:0] batch_mode_value_flat;
  wire [511:0] batch_slew_value_flat;

  dm_nco_stage #(
      .ENGINE(ENGINE)
  ) u_stage (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .commit                (commit_reg),
      .far                   (far_reg),
      .cmd_valid             (cmd_valid),
      .cmd_channel           (cmd_channel),
      .cmd_op                (cmd_op),
      .cmd_start_index       (cmd_start_index),
      .cmd_code_phase        (cmd_code_phase),
      .cmd_carr_phase        (cmd_carr_phase),
      .cmd_code_rate         (cmd_code_rate),
      .cmd_carr_rate         (cmd_carr_rate),
      .cmd_slew              (cmd_slew),
      .cmd_mode              (cmd_mode),
      .tag_live              (tag_live),
      .refused               (refused),
      .run_refused           (run_refused),
      .accept_valid          (accept_valid),
      .accept_start          (accept_start),
      .arrive_channel        (arrive_channel),
      .batch_start           (batch_start),
      .batch_stop            (batch_stop),
      .batch_stop_old        (batch_stop_old),
      .batch_mode            (batch_mode),
      .batch_mode_old        (batch_mode_old),
      .batch_slew            (batch_slew),
      .batch_slew_old        (batch_slew_old),
      .batch_start_index_flat(batch_start_index_flat),
      .batch_phase_flat      (batch_phase_flat),
      .batch_carr_flat       (batch_carr_flat),
      .batch_code_rate_flat  (batch_code_rate_flat),
      .batch_carr_rate_flat  (batch_carr_rate_flat),
      .batch_start_mode_flat (batch_start_mode_flat),
      .batch_mode_value_flat (batch_mode_value_flat),
      .batch_slew_value_flat (batch_slew_value_flat)
  );

  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_batch
      assign batch_start_index[g] = batch_start_index_flat[g*64+:64];
      assign batch_phase[g] = batch_phase_flat[g*65+:65];
      assign batch_carr[g] = batch_carr_flat[g*32+:32];
      assign batch_code_rate[g] = batch_code_rate_flat[g*32+:32];
      assign batch_carr_rate[g] = batch_carr_rate_flat[g*32+:32];
      assign batch_start_mode[g] = batch_start_mode_flat[g*MODE_W+:MODE_W];
      assign batch_mode_value[g] = batch_mode_value_flat[g*MODE_W+:MODE_W];
      assign batch_slew_value[g] = batch_slew_value_flat[g*64+:64];
    end
  endgenerate

  // loop updates
  reg u_valid_reg;
  reg [2:0] u_channel_reg;
  reg [31:0] u_code_rate_reg;
  reg [31:0] u_carr_rate_reg;
  reg [1:0] u_jump_reg;
  reg [63:0] u_not_before_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      u_valid_reg <= 1'b0;
    end else begin
      u_valid_reg <= upd_valid && (upd_channel[4:3] == ENGINE_ID);
    end
  end

  always @(posedge clk) begin
    u_channel_reg <= upd_channel[2:0];
    u_code_rate_reg <= upd_code_rate;
    u_carr_rate_reg <= upd_carr_rate;
    u_jump_reg <= upd_jump;
    u_not_before_reg <= upd_not_before;
  end

  always @(posedge clk) begin
    if (u_valid_reg) begin
      upd_code_rate_reg[u_channel_reg] <= u_code_rate_reg;
      upd_carr_rate_reg[u_channel_reg] <= u_carr_rate_reg;
      upd_jump_reg[u_channel_reg] <= u_jump_reg;
      upd_not_before_reg[u_channel_reg] <= u_not_before_reg;
    end
  end

  // slew normalization
  wire slew_done;
  wire [2:0] slew_done_channel;
  wire [1:0] slew_done_tag;
  wire [11:0] slew_done_chip;
  wire [4:0] slew_done_epoch;
  wire [15:0] slew_done_second;
  wire [255:0] slew_whole_flat;
  wire [15:0] slew_tag_flat;
  wire [CHANNELS-1:0] slew_long;
  wire [CHANNELS-1:0] slew_request = slew_pend_reg & ~slew_norm_reg;

  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_slew_flat
      assign slew_whole_flat[g*32+:32] = slew_whole_reg[g];
      assign slew_tag_flat[g*2+:2] = slew_gen_reg[g];

      // a slew that arrived after a START belongs to the run that START begins
      assign slew_long[g] = ((start_pend_reg[g] || wait_reg[g]) && !slew_old_reg[g]) ? gps_slot(
          start_slots[g*16+:8]
      ) : long_state[g];
    end
  endgenerate

  dm_nco_slew u_slew (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (slew_request),
      .whole_chips   (slew_whole_flat),
      .long_code     (slew_long),
      .tag_in        (slew_tag_flat),
      .result_valid  (slew_done),
      .result_channel(slew_done_channel),
      .result_tag    (slew_done_tag),
      .result_chip   (slew_done_chip),
      .result_epoch  (slew_done_epoch),
      .result_second (slew_done_second)
  );

  wire slew_done_hit = slew_done && slew_pend_reg[slew_done_channel] &&
      (slew_done_tag == slew_gen_reg[slew_done_channel]);

  always @(posedge clk) begin
    if (slew_done_hit) begin
      slew_chip_reg[slew_done_channel] <= slew_done_chip;
      slew_epoch_reg[slew_done_channel] <= slew_done_epoch;
      slew_second_reg[slew_done_channel] <= slew_done_second;
      slew_period_reg[slew_done_channel] <= (slew_done_chip == 12'd0) &&
          (slew_frac_reg[slew_done_channel] == 32'd0);
    end
  end

  // N0: split compares
  wire [CHANNELS-1:0] slew_push;
  reg [1:0] n1_upd_gen_reg;

  // A command committed in channel 0's N0 cycle was not in its compares, and it cannot be
  // due yet, so N1 treats that kind as not reached.
  always @(posedge clk) begin
    n1_upd_gen_reg <= upd_gen_reg[turn_channel];
    cmp_effect <= split_compare(turn_index, start_thresh_reg[turn_channel]);
    cmp_first <= split_compare(turn_index, start_index_reg[turn_channel]);
    cmp_stop <= split_compare(turn_index, stop_thresh_reg[turn_channel]);
    cmp_mode <= split_compare(turn_index, mode_thresh_reg[turn_channel]);
    cmp_slew <= split_compare(turn_index, slew_thresh_reg[turn_channel]);
    cmp_upd <= split_compare(turn_index, upd_not_before_reg[turn_channel]);
    cmp_late <= split_compare(turn_first, upd_not_before_reg[turn_channel]);
    fresh_start <= commit_reg && batch_start[turn_channel];
    fresh_stop <= commit_reg && batch_stop[turn_channel];
    fresh_mode <= commit_reg && batch_mode[turn_channel];
    fresh_slew <= commit_reg && (batch_slew[turn_channel] || slew_push[turn_channel]);
  end

  // N1 reads
  wire [2:0] c1 = decide_channel;

  assign pend_run = run_reg[c1];
  assign pend_wait = wait_reg[c1];
  assign pend_start = start_pend_reg[c1];
  assign pend_stop = stop_pend_reg[c1];
  assign pend_stop_old = stop_old_reg[c1];
  assign pend_mode = mode_pend_reg[c1];
  assign pend_mode_old = mode_old_reg[c1];
  assign pend_mode_slot = mode_slot_reg[c1];
  assign pend_slew = slew_pend_reg[c1];
  assign pend_slew_old = slew_old_reg[c1];
  assign pend_slew_norm = slew_norm_reg[c1];
  assign pend_upd = upd_pend_reg[c1];
  assign upd_same = upd_gen_reg[c1] == n1_upd_gen_reg;
  assign jump_pending = jump_pend_reg[c1];
  assign jump_update = upd_jump_reg[c1];
  assign mode_pending = mode_value_reg[c1];
  assign start_mode = start_mode_reg[c1];
  assign start_phase = start_phase_reg[c1];
  assign start_carr = start_carr_reg[c1];
  assign start_code_rate = start_code_rate_reg[c1];
  assign start_carr_rate = start_carr_rate_reg[c1];
  assign upd_code_rate_pending = upd_code_rate_reg[c1];
  assign upd_carr_rate_pending = upd_carr_rate_reg[c1];
  assign slew_frac = slew_frac_reg[c1];
  assign slew_chip = slew_chip_reg[c1];
  assign slew_epoch = slew_epoch_reg[c1];
  assign slew_second = slew_second_reg[c1];
  assign slew_period = slew_period_reg[c1];

  // per-channel control and commit
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_control
      wire pipe = decide_valid && (c1 == g[2:0]);
      wire stepping = step_valid && (step_channel == g[2:0]);
      wire update = u_valid_reg && (u_channel_reg == g[2:0]);
      wire normalized = slew_done_hit && (slew_done_channel == g[2:0]);
      wire commit = commit_reg;

      // state after this cycle's decision, which the commit follows
      wire start_after = start_pend_reg[g] && !(pipe && clear_start);
      wire wait_after = pipe ? decide_wait : wait_reg[g];
      wire mode_after = mode_pend_reg[g] && !(pipe && clear_mode);
      wire slew_after = slew_pend_reg[g] && !(pipe && clear_slew);
      wire [15:0] force_slots = pipe ? decide_slots : stepping ? step_slots : mode_slots[g*16+:16];

      // slot change against the mode the channel will have before the MODE applies
      wire mode_after_start = batch_start[g] && !batch_mode_old[g];
      wire [15:0] reference = mode_after_start ? batch_start_mode[g][19:4] :
          (start_after || wait_after) ? start_slots[g*16+:16] : force_slots;
      wire slot_change = batch_mode_value[g][19:4] != reference;

      // the swap set prefetched for a replaced slot change is fetched again
      assign slew_push[g] = batch_mode[g] && mode_after && mode_slot_reg[g] && slew_after;

      always @(posedge clk) begin
        if (!rst_n) begin
          run_reg[g] <= 1'b0;
          wait_reg[g] <= 1'b0;
          start_pend_reg[g] <= 1'b0;
          stop_pend_reg[g] <= 1'b0;
          stop_old_reg[g] <= 1'b0;
          mode_pend_reg[g] <= 1'b0;
          mode_old_reg[g] <= 1'b0;
          mode_slot_reg[g] <= 1'b0;
          slew_pend_reg[g] <= 1'b0;
          slew_old_reg[g] <= 1'b0;
          slew_norm_reg[g] <= 1'b0;
          upd_pend_reg[g] <= 1'b0;
          jump_pend_reg[g] <= `DM_JUMP_NONE;
          slew_gen_reg[g] <= 2'd0;
          upd_gen_reg[g] <= 2'd0;
          late_count_reg[g] <= 8'd0;
        end else begin
          if (pipe) begin
            run_reg[g] <= decide_run;
            wait_reg[g] <= decide_wait;
            jump_pend_reg[g] <= decide_jump;
            if (clear_start) start_pend_reg[g] <= 1'b0;
            if (clear_stop) stop_pend_reg[g] <= 1'b0;
            if (clear_mode) mode_pend_reg[g] <= 1'b0;
            if (clear_slew) slew_pend_reg[g] <= 1'b0;
            if (clear_upd) upd_pend_reg[g] <= 1'b0;
            if (decide_start_go) late_count_reg[g] <= 8'd0;
            else if (decide_late) late_count_reg[g] <= late_count_reg[g] + 8'd1;
          end

          if (normalized) begin
            slew_norm_reg[g] <= 1'b1;
          end

          if (update) begin
            upd_pend_reg[g] <= 1'b1;
            upd_gen_reg[g]  <= upd_gen_reg[g] + 2'd1;
          end

          if (commit && batch_start[g]) begin
            start_pend_reg[g] <= 1'b1;
            wait_reg[g] <= 1'b0;
            stop_old_reg[g] <= 1'b1;
            mode_old_reg[g] <= 1'b1;
            slew_old_reg[g] <= 1'b1;
          end
          if (commit && batch_stop[g]) begin
            stop_pend_reg[g] <= 1'b1;
            stop_old_reg[g]  <= batch_stop_old[g];
          end
          if (commit && batch_mode[g]) begin
            mode_pend_reg[g] <= 1'b1;
            mode_old_reg[g]  <= batch_mode_old[g];
            mode_slot_reg[g] <= slot_change;
          end
          if (commit && batch_slew[g]) begin
            slew_pend_reg[g] <= 1'b1;
            slew_old_reg[g]  <= batch_slew_old[g];
            slew_norm_reg[g] <= 1'b0;
            slew_gen_reg[g]  <= slew_gen_reg[g] + 2'd1;
          end
        end
      end

      // committed operands
      always @(posedge clk) begin
        if (commit && batch_start[g]) begin
          start_index_reg[g] <= batch_start_index[g];
          start_thresh_reg[g] <= near_reg;
          start_phase_reg[g] <= batch_phase[g];
          start_carr_reg[g] <= batch_carr[g];
          start_code_rate_reg[g] <= batch_code_rate[g];
          start_carr_rate_reg[g] <= batch_carr_rate[g];
          start_mode_reg[g] <= batch_start_mode[g];
        end
        if (commit && batch_stop[g]) begin
          stop_thresh_reg[g] <= near_reg;
        end
        if (commit && batch_mode[g]) begin
          mode_value_reg[g]  <= batch_mode_value[g];
          mode_thresh_reg[g] <= slot_change ? far_reg : near_reg;
        end
        if (commit && batch_slew[g]) begin
          slew_frac_reg[g]  <= batch_slew_value[g][31:0];
          slew_whole_reg[g] <= batch_slew_value[g][63:32];
        end
        if (commit && (batch_slew[g] || slew_push[g])) begin
          slew_thresh_reg[g] <= far_reg;
        end
      end
    end
  endgenerate

  // swap-set target of the channel in N6
  wire [2:0] c6 = target_channel;
  wire slew_usable6 = slew_pend_reg[c6] && (!start_pend_reg[c6] || slew_old_reg[c6]);
  wire slot_usable6 = mode_pend_reg[c6] && mode_slot_reg[c6] &&
      (!start_pend_reg[c6] || mode_old_reg[c6]);
  wire [15:0] start_slots6 = start_slots[c6*16+:16];
  wire start_long6 = gps_slot(start_slots6[7:0]);
  wire [11:0] start_chip6 = start_phase_reg[c6][43:32];
  wire [11:0] move_chip6 = slew_usable6 ? slew_chip_reg[c6] : 12'd0;
  wire [11:0] start_base6 = (start_chip6 == 12'd0) ? code_length(
      start_long6
  ) - 12'd1 : start_chip6 - 12'd1;
  wire [11:0] move_base6 = (move_chip6 == 12'd0) ? code_length(
      long_state[c6]
  ) - 12'd1 : move_chip6 - 12'd1;
  wire [15:0] move_slots6 = slot_usable6 ? mode_value_reg[c6][19:4] : mode_slots[c6*16+:16];
  wire move_target6 = run_reg[c6] && (slew_usable6 ? slew_norm_reg[c6] : slot_usable6);

  assign target_valid = wait_reg[c6] || move_target6;
  assign target_base  = wait_reg[c6] ? start_base6 : move_base6;
  assign target_slots = wait_reg[c6] ? start_slots6 : move_slots6;
  assign target_long  = wait_reg[c6] ? start_long6 : long_state[c6];

  // refused starts and event queue
  dm_nco_events #(
      .ENGINE(ENGINE)
  ) u_events (
      .clk               (clk),
      .rst_n             (rst_n),
      .refused           (refused),
      .run_refused       (run_refused),
      .arrive_channel    (arrive_channel),
      .cmd_index         (cmd_index),
      .late_valid        (late_valid),
      .late_channel      (late_channel),
      .late_index        (late_index),
      .start_late_valid  (start_late_valid),
      .start_late_channel(start_late_channel),
      .ev_valid          (ev_valid),
      .ev_channel        (ev_channel),
      .ev_code           (ev_code),
      .ev_index          (ev_index)
  );

  // run tags
  dm_nco_run #(
      .ENGINE(ENGINE)
  ) u_run (
      .clk            (clk),
      .rst_n          (rst_n),
      .accept_valid   (accept_valid),
      .accept_start   (accept_start),
      .accept_channel (arrive_channel),
      .commit         (commit_reg),
      .batch_start    (batch_start),
      .decide_valid   (decide_valid),
      .decide_channel (decide_channel),
      .decide_start_go(decide_start_go),
      .run_state      (run_reg),
      .start_state    (start_pend_reg | wait_reg),
      .slot_tags      (slot_tags),
      .tag_live       (tag_live),
      .run_valid      (run_valid),
      .run_channel    (run_channel),
      .run_tag        (run_tag),
      .run_tags       (run_tags)
  );

  // status
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_status
      assign ch_state[g*4+:4] = {
        mode_pend_reg[g], slew_pend_reg[g], start_pend_reg[g] || wait_reg[g], run_reg[g]
      };
      assign ch_late_count[g*8+:8] = late_count_reg[g];
    end
  endgenerate

endmodule
