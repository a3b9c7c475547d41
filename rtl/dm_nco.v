module dm_nco #(
    parameter ENGINE = 0
) (
    input clk,
    input rst_n,

    input        sample_valid,
    input [ 5:0] sample_i,
    input [ 5:0] sample_q,
    input [63:0] sample_index,
    input [ 2:0] slot,
    input        latch_now,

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

    output        m_code_valid,
    input         m_code_ready,
    output [13:0] m_code_addr,
    input         m_code_rvalid,
    input  [31:0] m_code_rdata,

    output     [31:0] ch_state,
    output     [63:0] ch_late_count,
    output reg        mode_applied_valid,
    output reg [ 4:0] mode_applied_channel,
    output reg        start_late_valid,
    output reg [ 4:0] start_late_channel,

    output reg        ev_valid,
    output reg [ 4:0] ev_channel,
    output reg [ 7:0] ev_code,
    output reg [63:0] ev_index,

    output reg         latch_valid,
    output reg [  4:0] latch_channel,
    output reg [ 63:0] latch_sample_index,
    output reg [255:0] latch_data,

    output reg         nco_valid,
    output reg [  2:0] nco_channel,
    output reg         nco_integrate,
    output reg         nco_restart,
    output reg         nco_dump,
    output reg [  5:0] nco_i,
    output reg [  5:0] nco_q,
    output reg [  5:0] nco_carr_index,
    output     [ 11:0] nco_levels,
    output reg [234:0] nco_header
);

  `include "dm_defs.vh"

  localparam CHANNELS = 8;
  localparam [17:0] LENGTH_MAX = 18'h3ffff;
  localparam MODE_W = 52;
  localparam [15:0] HALF_CHIP = `DM_HALF_CHIP_SPACING;
  localparam [1:0] ENGINE_ID = ENGINE;
  localparam EVENT_DEPTH = 8;
  localparam FLAG_PARTIAL = `DM_DUMP_PARTIAL;
  localparam FLAG_START = `DM_DUMP_START;
  localparam FLAG_MODE_APPLIED = `DM_DUMP_MODE_APPLIED;
  localparam FLAG_LATE_UPDATE = `DM_DUMP_LATE_UPDATE;
  localparam FLAG_JUMPED = `DM_DUMP_JUMPED;
  localparam FLAG_SLEWED = `DM_DUMP_SLEWED;
  localparam FLAG_GPS = `DM_DUMP_GPS;

  function [11:0] code_length;
    input long_code;
    begin
      code_length = long_code ? `DM_GPS_CHIPS : `DM_E1_CHIPS;
    end
  endfunction

  function [4:0] secondary_length;
    input long_code;
    begin
      secondary_length = long_code ? `DM_GPS_SECONDARY : `DM_E1_SECONDARY;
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

  // sample hold
  reg [5:0] hold_i_reg;
  reg [5:0] hold_q_reg;
  reg [63:0] hold_index_reg;
  reg hold_latch_reg;
  reg [5:0] prev_i_reg;
  reg [5:0] prev_q_reg;
  reg [63:0] prev_index_reg;
  reg prev_latch_reg;
  reg started_reg;
  reg [2:0] turn_reg;

  always @(posedge clk) begin
    if (sample_valid) begin
      hold_i_reg <= sample_i;
      hold_q_reg <= sample_q;
      hold_index_reg <= sample_index;
      hold_latch_reg <= latch_now;
      prev_i_reg <= hold_i_reg;
      prev_q_reg <= hold_q_reg;
      prev_index_reg <= hold_index_reg;
      prev_latch_reg <= hold_latch_reg;
    end
  end

  // channel s starts its turn one cycle after slot s, when the hold registers have the sample
  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b0;
    end else if (sample_valid) begin
      started_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    turn_reg <= slot;
  end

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

  reg [17:0] length_reg[0:CHANNELS-1];

  // nco state, held in dm_nco_phase
  wire [415:0] mode_state;
  wire [7:0] long_state;
  wire [63:0] jumps_state;
  wire [63:0] slews_state;
  wire [7:0] cross_state;
  wire [2:0] c4;
  wire [31:0] n4_frac;
  wire [35:0] n4_taps;
  wire n5_integrate;
  wire [2:0] c5;
  wire [11:0] n5_chip;
  wire n5_half;
  wire n5_long;
  wire n5_swap;
  wire n6_valid;
  wire [2:0] c6;
  wire n7_valid;
  wire [2:0] c7;
  wire n7_integrate;
  wire n7_restart;
  wire n7_dump;
  wire n7_cap_only;
  wire [17:0] n7_length;
  wire [6:0] n7_flags;
  wire n7_long;
  wire [7:0] n7_jumps;
  wire [7:0] n7_slews;
  wire [31:0] n7_frac;
  wire [11:0] n7_chip;
  wire [4:0] n7_epoch;
  wire [15:0] n7_second;
  wire [31:0] n7_code_rate;
  wire [31:0] n7_carr_rate;
  wire [15:0] n7_carr_high;
  wire [31:0] n7_cycle;


  // header of the running integration
  reg [63:0] hdr_first_reg[0:CHANNELS-1];
  reg [43:0] hdr_phase_reg[0:CHANNELS-1];
  reg [4:0] hdr_epoch_reg[0:CHANNELS-1];
  reg [15:0] hdr_second_reg[0:CHANNELS-1];
  reg [7:0] hdr_jumps_reg[0:CHANNELS-1];
  reg [7:0] hdr_slews_reg[0:CHANNELS-1];
  reg [31:0] hdr_code_rate_reg[0:CHANNELS-1];
  reg [31:0] hdr_carr_rate_reg[0:CHANNELS-1];
  reg [6:0] hdr_flags_reg[0:CHANNELS-1];

  wire [127:0] mode_slots;
  wire [127:0] start_slots;

  genvar g;
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_mode_slots
      assign mode_slots[g*16+:16]  = mode_state[g*MODE_W+4+:16];
      assign start_slots[g*16+:16] = start_mode_reg[g][19:4];
    end
  endgenerate

  // bits 63:52 of the mode word are reserved
  wire [11:0] mode_reserved_unused = cmd_mode[63:52];

  // command intake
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
  wire n0_valid = started_reg;
  wire [2:0] n0_channel = turn_reg;

  reg n1_valid_reg;
  reg [2:0] n1_channel_reg;
  reg n1_run_reg;
  reg n1_wait_reg;
  reg n1_start_pend_reg;
  reg n1_stop_pend_reg;
  reg n1_stop_old_reg;
  reg n1_mode_pend_reg;
  reg n1_mode_old_reg;
  reg n1_mode_slot_reg;
  reg n1_slew_pend_reg;
  reg n1_slew_old_reg;
  reg n1_slew_norm_reg;
  reg n1_upd_pend_reg;
  reg n1_cross_reg;
  reg [17:0] n1_length_reg;
  reg n1_partial_reg;
  reg [1:0] n1_start_gen_reg;
  reg [1:0] n1_stop_gen_reg;
  reg [1:0] n1_mode_gen_reg;
  reg [1:0] n1_slew_gen_reg;
  reg [1:0] n1_upd_gen_reg;
  reg [2:0] n1_cmp_effect_reg;
  reg [2:0] n1_cmp_first_reg;
  reg [2:0] n1_cmp_stop_reg;
  reg [2:0] n1_cmp_mode_reg;
  reg [2:0] n1_cmp_slew_reg;
  reg [2:0] n1_cmp_upd_reg;
  reg [2:0] n1_cmp_late_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      n1_valid_reg <= 1'b0;
    end else begin
      n1_valid_reg <= n0_valid;
    end
  end

  always @(posedge clk) begin
    n1_channel_reg <= n0_channel;
    n1_run_reg <= run_reg[n0_channel];
    n1_wait_reg <= wait_reg[n0_channel];
    n1_start_pend_reg <= start_pend_reg[n0_channel];
    n1_stop_pend_reg <= stop_pend_reg[n0_channel];
    n1_stop_old_reg <= stop_old_reg[n0_channel];
    n1_mode_pend_reg <= mode_pend_reg[n0_channel];
    n1_mode_old_reg <= mode_old_reg[n0_channel];
    n1_mode_slot_reg <= mode_slot_reg[n0_channel];
    n1_slew_pend_reg <= slew_pend_reg[n0_channel];
    n1_slew_old_reg <= slew_old_reg[n0_channel];
    n1_slew_norm_reg <= slew_norm_reg[n0_channel];
    n1_upd_pend_reg <= upd_pend_reg[n0_channel];
    n1_cross_reg <= cross_state[n0_channel];
    n1_length_reg <= length_reg[n0_channel];
    n1_partial_reg <= hdr_flags_reg[n0_channel][FLAG_PARTIAL];
    n1_start_gen_reg <= start_gen_reg[n0_channel];
    n1_stop_gen_reg <= stop_gen_reg[n0_channel];
    n1_mode_gen_reg <= mode_gen_reg[n0_channel];
    n1_slew_gen_reg <= slew_gen_reg[n0_channel];
    n1_upd_gen_reg <= upd_gen_reg[n0_channel];
    n1_cmp_effect_reg <= split_compare(hold_index_reg, start_thresh_reg[n0_channel]);
    n1_cmp_first_reg <= split_compare(hold_index_reg, start_index_reg[n0_channel]);
    n1_cmp_stop_reg <= split_compare(hold_index_reg, stop_thresh_reg[n0_channel]);
    n1_cmp_mode_reg <= split_compare(hold_index_reg, mode_thresh_reg[n0_channel]);
    n1_cmp_slew_reg <= split_compare(hold_index_reg, slew_thresh_reg[n0_channel]);
    n1_cmp_upd_reg <= split_compare(hold_index_reg, upd_not_before_reg[n0_channel]);
    n1_cmp_late_reg <= split_compare(hdr_first_reg[n0_channel], upd_not_before_reg[n0_channel]);
  end

  // N1: decisions
  wire [2:0] c1 = n1_channel_reg;
  wire start_same = start_gen_reg[c1] == n1_start_gen_reg;
  wire stop_same = stop_gen_reg[c1] == n1_stop_gen_reg;
  wire mode_same = mode_gen_reg[c1] == n1_mode_gen_reg;
  wire slew_same = slew_gen_reg[c1] == n1_slew_gen_reg;
  wire upd_same = upd_gen_reg[c1] == n1_upd_gen_reg;

  wire start_effect = n1_start_pend_reg && start_same && reached(n1_cmp_effect_reg);
  wire running = n1_run_reg && !start_effect;
  wire waiting = n1_wait_reg || start_effect;
  wire stop_live = n1_stop_pend_reg && stop_same && reached(
      n1_cmp_stop_reg
  ) && !(start_effect && n1_stop_old_reg);
  wire cap = n1_length_reg == LENGTH_MAX;
  wire cap_only = cap && !n1_cross_reg;
  wire boundary = running && (n1_cross_reg || cap);
  wire stop_run = stop_live && boundary;
  wire stop_idle = stop_live && !running;
  wire stop_cancel = stop_idle && !n1_stop_old_reg;
  wire clear_all = stop_run || stop_cancel;
  wire start_go = waiting && !stop_cancel && reached(n1_cmp_first_reg);
  wire live = boundary && !stop_run;

  wire held = n1_start_pend_reg;
  wire mode_usable = n1_mode_pend_reg && mode_same &&
      (held ? (n1_mode_old_reg && !start_effect) : 1'b1);
  wire slew_usable = n1_slew_pend_reg && slew_same &&
      (held ? (n1_slew_old_reg && !start_effect) : 1'b1);
  wire mode_due = reached(n1_cmp_mode_reg);
  wire mode_ordinary = mode_usable && !n1_mode_slot_reg && mode_due && (live || start_go);
  wire upd_go = live && n1_upd_pend_reg && upd_same && reached(n1_cmp_upd_reg);
  wire late = upd_go && reached(n1_cmp_late_reg);
  wire full = !n1_partial_reg && !cap_only;
  wire [1:0] upd_jump_now = upd_jump_reg[c1];
  wire [1:0] jump_value = (upd_go && (upd_jump_now != `DM_JUMP_NONE)) ? upd_jump_now :
      jump_pend_reg[c1];
  wire slot_waiting = mode_usable && n1_mode_slot_reg;
  wire slot_ready = slot_waiting && mode_due;
  wire slew_ready = slew_usable && reached(n1_cmp_slew_reg) && n1_slew_norm_reg;
  wire slot_go = live && full && slot_ready && (!slew_usable || slew_ready);
  wire slew_go = live && full && slew_ready && (!slot_waiting || slot_ready);
  wire jump_go = live && full && (jump_value != `DM_JUMP_NONE);
  wire mode_go = mode_ordinary || slot_go;
  wire restart = start_go || live;
  wire integrate = start_go || (running && !stop_run);
  wire dump = boundary;
  wire move_partial = jump_go || (slew_go && !slew_period_reg[c1]);

  // pending clears, skipped when a newer command arrived after N0
  wire clear_start = (start_effect || stop_cancel) && start_same;
  wire clear_stop = (stop_run || stop_idle || (start_effect && n1_stop_old_reg)) && stop_same;
  wire clear_mode = (mode_go || clear_all || (start_effect && n1_mode_old_reg)) && mode_same;
  wire clear_slew = (slew_go || clear_all || (start_effect && n1_slew_old_reg)) && slew_same;
  wire clear_upd = (upd_go || clear_all || start_effect) && upd_same;
  wire [1:0] jump_next = (jump_go || clear_all || start_effect) ? `DM_JUMP_NONE :
      (upd_go && (upd_jump_now != `DM_JUMP_NONE)) ? upd_jump_now : jump_pend_reg[c1];

  wire [MODE_W-1:0] mode_now = mode_state[c1*MODE_W+:MODE_W];
  wire [MODE_W-1:0] start_mode_now = start_mode_reg[c1];
  wire [MODE_W-1:0] mode_next = mode_go ? mode_value_reg[c1] : start_go ? start_mode_now : mode_now;
  wire long_next = start_go ? gps_slot(start_mode_now[`DM_MODE_PILOT_SLOT]) : long_state[c1];

  wire [6:0] flags_next;
  assign flags_next[FLAG_PARTIAL] = start_go || move_partial;
  assign flags_next[FLAG_START] = start_go;
  assign flags_next[FLAG_MODE_APPLIED] = mode_go;
  assign flags_next[FLAG_LATE_UPDATE] = late;
  assign flags_next[FLAG_JUMPED] = jump_go;
  assign flags_next[FLAG_SLEWED] = slew_go;
  assign flags_next[FLAG_GPS] = long_next;

  wire [63:0] n1_index = (c1 == 3'd7) ? prev_index_reg : hold_index_reg;

  // per-channel control
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_control
      wire pipe = n1_valid_reg && (c1 == g[2:0]);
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
            run_reg[g] <= integrate;
            wait_reg[g] <= waiting && !start_go && !stop_cancel;
            jump_pend_reg[g] <= jump_next;
            if (clear_start) start_pend_reg[g] <= 1'b0;
            if (clear_stop) stop_pend_reg[g] <= 1'b0;
            if (clear_mode) mode_pend_reg[g] <= 1'b0;
            if (clear_slew) slew_pend_reg[g] <= 1'b0;
            if (clear_upd) upd_pend_reg[g] <= 1'b0;
            if (start_go) late_count_reg[g] <= 8'd0;
            else if (late) late_count_reg[g] <= late_count_reg[g] + 8'd1;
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

  always @(posedge clk) begin
    if (n1_valid_reg) begin
      if (restart) length_reg[c1] <= 18'd1;
      else if (integrate) length_reg[c1] <= n1_length_reg + 18'd1;
    end
  end

  // N1 operand reads
  reg n2_valid_reg;
  reg [2:0] n2_channel_reg;
  reg n2_integrate_reg;
  reg n2_restart_reg;
  reg n2_dump_reg;
  reg n2_start_go_reg;
  reg n2_upd_go_reg;
  reg n2_slew_go_reg;
  reg n2_jump_go_reg;
  reg n2_jump_late_reg;
  reg n2_swap_reg;
  reg n2_cap_only_reg;
  reg [17:0] n2_length_reg;
  reg [6:0] n2_flags_reg;
  reg [MODE_W-1:0] n2_mode_reg;
  reg n2_long_reg;
  reg [7:0] n2_jumps_reg;
  reg [7:0] n2_slews_reg;
  reg [64:0] n2_start_phase_reg;
  reg [31:0] n2_start_carr_reg;
  reg [31:0] n2_start_code_rate_reg;
  reg [31:0] n2_start_carr_rate_reg;
  reg [31:0] n2_upd_code_rate_reg;
  reg [31:0] n2_upd_carr_rate_reg;
  reg [31:0] n2_slew_frac_reg;
  reg [11:0] n2_slew_chip_reg;
  reg [4:0] n2_slew_epoch_reg;
  reg [15:0] n2_slew_second_reg;
  reg n2_mode_applied_reg;
  reg n2_late_reg;
  reg [63:0] n2_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      n2_valid_reg <= 1'b0;
      n2_integrate_reg <= 1'b0;
      n2_dump_reg <= 1'b0;
      n2_mode_applied_reg <= 1'b0;
      n2_late_reg <= 1'b0;
    end else begin
      n2_valid_reg <= n1_valid_reg;
      n2_integrate_reg <= n1_valid_reg && integrate;
      n2_dump_reg <= n1_valid_reg && dump;
      n2_mode_applied_reg <= n1_valid_reg && mode_go;
      n2_late_reg <= n1_valid_reg && late;
    end
  end

  always @(posedge clk) begin
    n2_channel_reg <= c1;
    n2_restart_reg <= restart;
    n2_start_go_reg <= start_go;
    n2_upd_go_reg <= upd_go;
    n2_slew_go_reg <= slew_go;
    n2_jump_go_reg <= jump_go;
    n2_jump_late_reg <= jump_value == `DM_JUMP_LATE;
    n2_swap_reg <= start_go || slew_go || slot_go;
    n2_cap_only_reg <= cap_only;
    n2_length_reg <= n1_length_reg;
    n2_flags_reg <= flags_next;
    n2_mode_reg <= mode_next;
    n2_long_reg <= long_next;
    n2_jumps_reg <= start_go ? 8'd0 : jumps_state[c1*8+:8] + {7'd0, jump_go};
    n2_slews_reg <= start_go ? 8'd0 : slews_state[c1*8+:8] + {7'd0, slew_go};
    n2_start_phase_reg <= start_phase_reg[c1];
    n2_start_carr_reg <= start_carr_reg[c1];
    n2_start_code_rate_reg <= start_code_rate_reg[c1];
    n2_start_carr_rate_reg <= start_carr_rate_reg[c1];
    n2_upd_code_rate_reg <= upd_code_rate_reg[c1];
    n2_upd_carr_rate_reg <= upd_carr_rate_reg[c1];
    n2_slew_frac_reg <= slew_frac_reg[c1];
    n2_slew_chip_reg <= slew_chip_reg[c1];
    n2_slew_epoch_reg <= slew_epoch_reg[c1];
    n2_slew_second_reg <= slew_second_reg[c1];
    n2_index_reg <= n1_index;
  end

  // status pulses and events
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_applied_valid <= 1'b0;
      start_late_valid   <= 1'b0;
    end else begin
      mode_applied_valid <= n2_mode_applied_reg;
      start_late_valid   <= i2_start && start_late;
    end
  end

  always @(posedge clk) begin
    mode_applied_channel <= {ENGINE_ID, n2_channel_reg};
    start_late_channel   <= {ENGINE_ID, i2_channel_reg};
  end

  reg [74:0] event_reg[0:EVENT_DEPTH-1];
  reg [2:0] event_write_reg;
  reg [2:0] event_read_reg;
  reg [3:0] event_count_reg;

  wire event_start = i2_start && start_late;
  wire event_update = n2_late_reg;
  wire [3:0] event_room = EVENT_DEPTH[3:0] - event_count_reg;
  wire push_start = event_start && (event_room != 4'd0);
  wire push_update = event_update && (event_room > {3'd0, push_start});
  wire pop_event = event_count_reg != 4'd0;
  wire [74:0] start_event = {i2_channel_reg, `DM_EVT_START_LATE, i2_index_reg};
  wire [74:0] update_event = {n2_channel_reg, `DM_EVT_UPDATE_LATE, n2_index_reg};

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

  dm_nco_phase u_phase (
      .clk(clk),
      .rst_n(rst_n),
      .step_cap_only(n2_cap_only_reg),
      .step_channel(n2_channel_reg),
      .step_dump(n2_dump_reg),
      .step_flags(n2_flags_reg),
      .step_integrate(n2_integrate_reg),
      .step_jump_go(n2_jump_go_reg),
      .step_jump_late(n2_jump_late_reg),
      .step_jumps(n2_jumps_reg),
      .step_length(n2_length_reg),
      .step_long(n2_long_reg),
      .step_mode(n2_mode_reg),
      .step_restart(n2_restart_reg),
      .step_slew_chip(n2_slew_chip_reg),
      .step_slew_epoch(n2_slew_epoch_reg),
      .step_slew_frac(n2_slew_frac_reg),
      .step_slew_go(n2_slew_go_reg),
      .step_slew_second(n2_slew_second_reg),
      .step_slews(n2_slews_reg),
      .step_start_carr(n2_start_carr_reg),
      .step_start_carr_rate(n2_start_carr_rate_reg),
      .step_start_code_rate(n2_start_code_rate_reg),
      .step_start_go(n2_start_go_reg),
      .step_start_phase(n2_start_phase_reg),
      .step_swap(n2_swap_reg),
      .step_upd_carr_rate(n2_upd_carr_rate_reg),
      .step_upd_code_rate(n2_upd_code_rate_reg),
      .step_upd_go(n2_upd_go_reg),
      .step_valid(n2_valid_reg),
      .mode_state(mode_state),
      .long_state(long_state),
      .jumps_state(jumps_state),
      .slews_state(slews_state),
      .cross_state(cross_state),
      .tap_channel(c4),
      .tap_frac(n4_frac),
      .tap_fields(n4_taps),
      .window_valid(n5_integrate),
      .window_channel(c5),
      .window_chip(n5_chip),
      .window_half(n5_half),
      .window_long(n5_long),
      .window_swap(n5_swap),
      .target_valid(n6_valid),
      .target_channel(c6),
      .out_valid(n7_valid),
      .out_channel(c7),
      .out_integrate(n7_integrate),
      .out_restart(n7_restart),
      .out_dump(n7_dump),
      .out_cap_only(n7_cap_only),
      .out_length(n7_length),
      .out_flags(n7_flags),
      .out_long(n7_long),
      .out_jumps(n7_jumps),
      .out_slews(n7_slews),
      .out_frac(n7_frac),
      .out_chip(n7_chip),
      .out_epoch(n7_epoch),
      .out_second(n7_second),
      .out_code_rate(n7_code_rate),
      .out_carr_rate(n7_carr_rate),
      .out_carr_high(n7_carr_high),
      .out_cycle(n7_cycle)
  );

  // N7: secondary advance, dump header, latch, outputs
  wire current = c7 == 3'd0;
  wire [63:0] n7_index = current ? hold_index_reg : prev_index_reg;
  wire [5:0] n7_i = current ? hold_i_reg : prev_i_reg;
  wire [5:0] n7_q = current ? hold_q_reg : prev_q_reg;
  wire n7_latch = current ? hold_latch_reg : prev_latch_reg;
  wire [7:0] dump_flags_out = {
    1'b0, hdr_flags_reg[c7][6:1], hdr_flags_reg[c7][FLAG_PARTIAL] || n7_cap_only
  };

  always @(posedge clk) begin
    if (n7_valid && n7_restart) begin
      hdr_first_reg[c7] <= n7_index;
      hdr_phase_reg[c7] <= {n7_chip, n7_frac};
      hdr_epoch_reg[c7] <= n7_epoch;
      hdr_second_reg[c7] <= n7_second;
      hdr_jumps_reg[c7] <= n7_jumps;
      hdr_slews_reg[c7] <= n7_slews;
      hdr_code_rate_reg[c7] <= n7_code_rate;
      hdr_carr_rate_reg[c7] <= n7_carr_rate;
      hdr_flags_reg[c7] <= n7_flags;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      nco_valid   <= 1'b0;
      latch_valid <= 1'b0;
    end else begin
      nco_valid   <= n7_valid && (n7_integrate || n7_dump);
      latch_valid <= n7_valid && n7_latch;
    end
  end

  always @(posedge clk) begin
    nco_channel <= c7;
    nco_integrate <= n7_integrate;
    nco_restart <= n7_restart;
    nco_dump <= n7_dump;
    nco_i <= n7_i;
    nco_q <= n7_q;
    nco_carr_index <= n7_carr_high[15:10];
    nco_header <= {
      hdr_first_reg[c7],
      n7_length,
      hdr_phase_reg[c7],
      hdr_epoch_reg[c7],
      hdr_second_reg[c7],
      hdr_jumps_reg[c7],
      hdr_slews_reg[c7],
      hdr_code_rate_reg[c7],
      hdr_carr_rate_reg[c7],
      dump_flags_out
    };
    latch_channel <= {ENGINE_ID, c7};
    latch_sample_index <= n7_index;
    if (n7_integrate) begin
      latch_data <= {
        62'd0,
        n7_long,
        1'b1,
        n7_jumps,
        n7_slews,
        n7_carr_rate,
        n7_code_rate,
        n7_cycle,
        n7_carr_high,
        n7_second[14:0],
        n7_epoch,
        n7_chip,
        n7_frac
      };
    end else begin
      latch_data <= 256'd0;
    end
  end

  // swap-set target of the channel in N6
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
  wire target_valid6 = wait_reg[c6] || move_target6;
  wire [11:0] target_base6 = wait_reg[c6] ? start_base6 : move_base6;
  wire [15:0] target_slots6 = wait_reg[c6] ? start_slots6 : move_slots6;
  wire target_long6 = wait_reg[c6] ? start_long6 : long_state[c6];

  // windows and replicas
  wire [63:0] pilot_slots;
  wire [63:0] data_slots;
  wire [47:0] window_value;

  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_slots
      assign pilot_slots[g*8+:8] = mode_slots[g*16+:8];
      assign data_slots[g*8+:8]  = mode_slots[g*16+8+:8];
    end
  endgenerate

  dm_nco_window u_window (
      .clk              (clk),
      .rst_n            (rst_n),
      .phase_valid      (n5_integrate),
      .phase_channel    (c5),
      .phase_chip       (n5_chip),
      .phase_half       (n5_half),
      .phase_long       (n5_long),
      .phase_swap       (n5_swap),
      .target_channel   (c6),
      .target_valid     (n6_valid && target_valid6),
      .target_base      (target_base6),
      .target_pilot_slot(target_slots6[7:0]),
      .target_data_slot (target_slots6[15:8]),
      .target_long      (target_long6),
      .pilot_slots      (pilot_slots),
      .data_slots       (data_slots),
      .window_value     (window_value),
      .m_code_valid     (m_code_valid),
      .m_code_ready     (m_code_ready),
      .m_code_addr      (m_code_addr),
      .m_code_rvalid    (m_code_rvalid),
      .m_code_rdata     (m_code_rdata)
  );

  dm_nco_replica u_replica (
      .clk          (clk),
      .phase_channel(c4),
      .phase_frac   (n4_frac),
      .early_spacing(n4_taps[19:4]),
      .very_spacing (n4_taps[35:20]),
      .pilot_replica(n4_taps[1:0]),
      .data_replica (n4_taps[3:2]),
      .phase_chip   (n5_chip),
      .window_value (window_value),
      .levels       (nco_levels)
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
