module dm_nco_intake #(
    parameter ENGINE = 0
) (
    input clk,
    input rst_n,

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

    output reg       pend_run,
    output reg       pend_wait,
    output reg       pend_start,
    output reg       pend_stop,
    output reg       pend_stop_old,
    output reg       pend_mode,
    output reg       pend_mode_old,
    output reg       pend_mode_slot,
    output reg       pend_slew,
    output reg       pend_slew_old,
    output reg       pend_slew_norm,
    output reg       pend_upd,
    output reg [2:0] cmp_effect,
    output reg [2:0] cmp_first,
    output reg [2:0] cmp_stop,
    output reg [2:0] cmp_mode,
    output reg [2:0] cmp_slew,
    output reg [2:0] cmp_upd,
    output reg [2:0] cmp_late,

    input  [ 2:0] decide_channel,
    output        start_same,
    output        stop_same,
    output        mode_same,
    output        slew_same,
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

    input       decide_valid,
    input       decide_run,
    input       decide_wait,
    input [1:0] decide_jump,
    input       decide_start_go,
    input       decide_late,
    input       clear_start,
    input       clear_stop,
    input       clear_mode,
    input       clear_slew,
    input       clear_upd,

    input  [ 2:0] target_channel,
    output        target_valid,
    output [11:0] target_base,
    output [15:0] target_slots,
    output        target_long,

    input        late_valid,
    input [ 2:0] late_channel,
    input [63:0] late_index,

    output     [31:0] ch_state,
    output     [63:0] ch_late_count,
    output reg        start_late_valid,
    output reg [ 4:0] start_late_channel,
    output reg        ev_valid,
    output reg [ 4:0] ev_channel,
    output reg [ 7:0] ev_code,
    output reg [63:0] ev_index
);

  `include "dm_defs.vh"

  localparam CHANNELS = 8;
  localparam MODE_W = 52;
  localparam [15:0] HALF_CHIP = `DM_HALF_CHIP_SPACING;
  localparam [1:0] ENGINE_ID = ENGINE;
  localparam EVENT_DEPTH = 8;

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

  function reached;
    input [2:0] halves;
    begin
      reached = halves[2] || (halves[1] && halves[0]);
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
  reg [1:0] start_gen_reg[0:CHANNELS-1];
  reg [1:0] stop_gen_reg[0:CHANNELS-1];
  reg [1:0] mode_gen_reg[0:CHANNELS-1];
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

  // bits 63:52 of the mode word are reserved
  wire [11:0] mode_reserved_unused = cmd_mode[63:52];

  // command stage 1
  wire command_here = cmd_valid && (cmd_channel[4:3] == ENGINE_ID);

  reg in_valid_reg;
  reg [2:0] in_channel_reg;
  reg [2:0] in_op_reg;
  reg [63:0] in_index_reg;
  reg [63:0] in_start_index_reg;
  reg [64:0] in_phase_reg;
  reg [31:0] in_carr_reg;
  reg [31:0] in_code_rate_reg;
  reg [31:0] in_carr_rate_reg;
  reg [63:0] in_slew_reg;
  reg [MODE_W-1:0] in_mode_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= command_here;
    end
  end

  always @(posedge clk) begin
    in_channel_reg <= cmd_channel[2:0];
    in_op_reg <= cmd_op;
    in_index_reg <= cmd_index;
    in_start_index_reg <= cmd_start_index;
    in_phase_reg <= cmd_code_phase;
    in_carr_reg <= cmd_carr_phase;
    in_code_rate_reg <= cmd_code_rate;
    in_carr_rate_reg <= cmd_carr_rate;
    in_slew_reg <= cmd_slew;
    in_mode_reg <= cmd_mode[MODE_W-1:0];
  end

  // leads, carry-select over the halves
  wire [32:0] near_low = {1'b0, in_index_reg[31:0]} + `DM_CMD_LEAD;
  wire [32:0] far_low = {1'b0, in_index_reg[31:0]} + `DM_SLEW_LEAD;
  wire [31:0] index_high_next = in_index_reg[63:32] + 32'd1;
  wire [63:0] near_thresh = {near_low[32] ? index_high_next : in_index_reg[63:32], near_low[31:0]};
  wire [63:0] far_thresh = {far_low[32] ? index_high_next : in_index_reg[63:32], far_low[31:0]};
  wire [15:0] early_clamped = (in_mode_reg[`DM_MODE_E_SPACING] > HALF_CHIP) ? HALF_CHIP :
      in_mode_reg[`DM_MODE_E_SPACING];
  wire [15:0] very_clamped = (in_mode_reg[`DM_MODE_VE_SPACING] > HALF_CHIP) ? HALF_CHIP :
      in_mode_reg[`DM_MODE_VE_SPACING];

  // command stage 2
  reg i2_valid_reg;
  reg [2:0] i2_channel_reg;
  reg [2:0] i2_op_reg;
  reg [63:0] i2_index_reg;
  reg [63:0] i2_start_index_reg;
  reg [64:0] i2_phase_reg;
  reg [31:0] i2_carr_reg;
  reg [31:0] i2_code_rate_reg;
  reg [31:0] i2_carr_rate_reg;
  reg [63:0] i2_slew_reg;
  reg [MODE_W-1:0] i2_mode_reg;
  reg [63:0] i2_near_reg;
  reg [63:0] i2_far_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      i2_valid_reg <= 1'b0;
    end else begin
      i2_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    i2_channel_reg <= in_channel_reg;
    i2_op_reg <= in_op_reg;
    i2_index_reg <= in_index_reg;
    i2_start_index_reg <= in_start_index_reg;
    i2_phase_reg <= in_phase_reg;
    i2_carr_reg <= in_carr_reg;
    i2_code_rate_reg <= in_code_rate_reg;
    i2_carr_rate_reg <= in_carr_rate_reg;
    i2_slew_reg <= in_slew_reg;
    i2_mode_reg <= {very_clamped, early_clamped, in_mode_reg[19:0]};
    i2_near_reg <= near_thresh;
    i2_far_reg <= far_thresh;
  end

  wire start_late = !reached(split_compare(i2_start_index_reg, i2_far_reg));
  wire i2_start = i2_valid_reg && (i2_op_reg == `DM_CMD_START);
  wire i2_start_ok = i2_start && !start_late;
  wire i2_stop = i2_valid_reg && (i2_op_reg == `DM_CMD_STOP);
  wire i2_slew = i2_valid_reg && (i2_op_reg == `DM_CMD_SLEW);
  wire i2_mode = i2_valid_reg && (i2_op_reg == `DM_CMD_MODE);
  wire i2_starting = start_pend_reg[i2_channel_reg] || wait_reg[i2_channel_reg];
  wire [15:0] i2_reference = i2_starting ? start_slots[i2_channel_reg*16+:16] :
      mode_slots[i2_channel_reg*16+:16];
  wire i2_slot_change = i2_mode_reg[19:4] != i2_reference;

  always @(posedge clk) begin
    if (i2_start_ok) begin
      start_index_reg[i2_channel_reg] <= i2_start_index_reg;
      start_thresh_reg[i2_channel_reg] <= i2_near_reg;
      start_phase_reg[i2_channel_reg] <= i2_phase_reg;
      start_carr_reg[i2_channel_reg] <= i2_carr_reg;
      start_code_rate_reg[i2_channel_reg] <= i2_code_rate_reg;
      start_carr_rate_reg[i2_channel_reg] <= i2_carr_rate_reg;
      start_mode_reg[i2_channel_reg] <= i2_mode_reg;
    end
    if (i2_stop) begin
      stop_thresh_reg[i2_channel_reg] <= i2_near_reg;
    end
    if (i2_mode) begin
      mode_value_reg[i2_channel_reg]  <= i2_mode_reg;
      mode_thresh_reg[i2_channel_reg] <= i2_slot_change ? i2_far_reg : i2_near_reg;
    end
    if (i2_slew) begin
      slew_frac_reg[i2_channel_reg]   <= i2_slew_reg[31:0];
      slew_whole_reg[i2_channel_reg]  <= i2_slew_reg[63:32];
      slew_thresh_reg[i2_channel_reg] <= i2_far_reg;
    end
  end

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

  // N0: read and split compares
  reg [1:0] n1_start_gen_reg;
  reg [1:0] n1_stop_gen_reg;
  reg [1:0] n1_mode_gen_reg;
  reg [1:0] n1_slew_gen_reg;
  reg [1:0] n1_upd_gen_reg;

  always @(posedge clk) begin
    pend_run <= run_reg[turn_channel];
    pend_wait <= wait_reg[turn_channel];
    pend_start <= start_pend_reg[turn_channel];
    pend_stop <= stop_pend_reg[turn_channel];
    pend_stop_old <= stop_old_reg[turn_channel];
    pend_mode <= mode_pend_reg[turn_channel];
    pend_mode_old <= mode_old_reg[turn_channel];
    pend_mode_slot <= mode_slot_reg[turn_channel];
    pend_slew <= slew_pend_reg[turn_channel];
    pend_slew_old <= slew_old_reg[turn_channel];
    pend_slew_norm <= slew_norm_reg[turn_channel];
    pend_upd <= upd_pend_reg[turn_channel];
    n1_start_gen_reg <= start_gen_reg[turn_channel];
    n1_stop_gen_reg <= stop_gen_reg[turn_channel];
    n1_mode_gen_reg <= mode_gen_reg[turn_channel];
    n1_slew_gen_reg <= slew_gen_reg[turn_channel];
    n1_upd_gen_reg <= upd_gen_reg[turn_channel];
    cmp_effect <= split_compare(turn_index, start_thresh_reg[turn_channel]);
    cmp_first <= split_compare(turn_index, start_index_reg[turn_channel]);
    cmp_stop <= split_compare(turn_index, stop_thresh_reg[turn_channel]);
    cmp_mode <= split_compare(turn_index, mode_thresh_reg[turn_channel]);
    cmp_slew <= split_compare(turn_index, slew_thresh_reg[turn_channel]);
    cmp_upd <= split_compare(turn_index, upd_not_before_reg[turn_channel]);
    cmp_late <= split_compare(turn_first, upd_not_before_reg[turn_channel]);
  end

  // N1 reads, a newer command since N0 shows as a changed generation
  wire [2:0] c1 = decide_channel;

  assign start_same = start_gen_reg[c1] == n1_start_gen_reg;
  assign stop_same = stop_gen_reg[c1] == n1_stop_gen_reg;
  assign mode_same = mode_gen_reg[c1] == n1_mode_gen_reg;
  assign slew_same = slew_gen_reg[c1] == n1_slew_gen_reg;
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

  // per-channel control
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_control
      wire pipe = decide_valid && (c1 == g[2:0]);
      wire intake = i2_valid_reg && (i2_channel_reg == g[2:0]);
      wire update = u_valid_reg && (u_channel_reg == g[2:0]);
      wire normalized = slew_done_hit && (slew_done_channel == g[2:0]);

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
          start_gen_reg[g] <= 2'd0;
          stop_gen_reg[g] <= 2'd0;
          mode_gen_reg[g] <= 2'd0;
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

          if (intake && i2_start_ok) begin
            start_pend_reg[g] <= 1'b1;
            wait_reg[g] <= 1'b0;
            start_gen_reg[g] <= start_gen_reg[g] + 2'd1;
            stop_old_reg[g] <= 1'b1;
            mode_old_reg[g] <= 1'b1;
            slew_old_reg[g] <= 1'b1;
          end
          if (intake && i2_stop) begin
            stop_pend_reg[g] <= 1'b1;
            stop_old_reg[g]  <= 1'b0;
            stop_gen_reg[g]  <= stop_gen_reg[g] + 2'd1;
          end
          if (intake && i2_mode) begin
            mode_pend_reg[g] <= 1'b1;
            mode_old_reg[g]  <= 1'b0;
            mode_slot_reg[g] <= i2_slot_change;
            mode_gen_reg[g]  <= mode_gen_reg[g] + 2'd1;
          end
          if (intake && i2_slew) begin
            slew_pend_reg[g] <= 1'b1;
            slew_old_reg[g]  <= 1'b0;
            slew_norm_reg[g] <= 1'b0;
            slew_gen_reg[g]  <= slew_gen_reg[g] + 2'd1;
          end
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

  // refused starts
  always @(posedge clk) begin
    if (!rst_n) begin
      start_late_valid <= 1'b0;
    end else begin
      start_late_valid <= i2_start && start_late;
    end
  end

  always @(posedge clk) begin
    start_late_channel <= {ENGINE_ID, i2_channel_reg};
  end

  // event queue
  reg [74:0] event_reg[0:EVENT_DEPTH-1];
  reg [2:0] event_write_reg;
  reg [2:0] event_read_reg;
  reg [3:0] event_count_reg;

  wire event_start = i2_start && start_late;
  wire [3:0] event_room = EVENT_DEPTH[3:0] - event_count_reg;
  wire push_start = event_start && (event_room != 4'd0);
  wire push_update = late_valid && (event_room > {3'd0, push_start});
  wire pop_event = event_count_reg != 4'd0;
  wire [74:0] start_event = {i2_channel_reg, `DM_EVT_START_LATE, i2_index_reg};
  wire [74:0] update_event = {late_channel, `DM_EVT_UPDATE_LATE, late_index};

  always @(posedge clk) begin
    if (!rst_n) begin
      event_write_reg <= 3'd0;
      event_read_reg <= 3'd0;
      event_count_reg <= 4'd0;
      ev_valid <= 1'b0;
    end else begin
      event_write_reg <= event_write_reg + {2'd0, push_start} + {2'd0, push_update};
      event_read_reg <= event_read_reg + {2'd0, pop_event};
      event_count_reg <= event_count_reg + {3'd0, push_start} + {3'd0, push_update} -
          {3'd0, pop_event};
      ev_valid <= pop_event;
    end
  end

  always @(posedge clk) begin
    if (push_start) begin
      event_reg[event_write_reg] <= start_event;
    end
    if (push_update) begin
      event_reg[event_write_reg+{2'd0, push_start}] <= update_event;
    end
    ev_channel <= {ENGINE_ID, event_reg[event_read_reg][74:72]};
    ev_code <= event_reg[event_read_reg][71:64];
    ev_index <= event_reg[event_read_reg][63:0];
  end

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
