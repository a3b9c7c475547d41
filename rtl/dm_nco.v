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
    output            start_late_valid,
    output     [ 4:0] start_late_channel,

    output        ev_valid,
    output [ 4:0] ev_channel,
    output [ 7:0] ev_code,
    output [63:0] ev_index,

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
  localparam [1:0] ENGINE_ID = ENGINE;
  localparam FLAG_PARTIAL = `DM_DUMP_PARTIAL;
  localparam FLAG_START = `DM_DUMP_START;
  localparam FLAG_MODE_APPLIED = `DM_DUMP_MODE_APPLIED;
  localparam FLAG_LATE_UPDATE = `DM_DUMP_LATE_UPDATE;
  localparam FLAG_JUMPED = `DM_DUMP_JUMPED;
  localparam FLAG_SLEWED = `DM_DUMP_SLEWED;
  localparam FLAG_GPS = `DM_DUMP_GPS;

  function gps_slot;
    input [7:0] slot_number;
    begin
      gps_slot = slot_number >= `DM_E1_SLOTS;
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

  genvar g;
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_mode_slots
      assign mode_slots[g*16+:16] = mode_state[g*MODE_W+4+:16];
    end
  endgenerate

  // N0: channel of the turn
  wire n0_valid = started_reg;
  wire [2:0] n0_channel = turn_reg;

  reg n1_valid_reg;
  reg [2:0] n1_channel_reg;
  reg n1_cross_reg;
  reg [17:0] n1_length_reg;
  reg n1_partial_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      n1_valid_reg <= 1'b0;
    end else begin
      n1_valid_reg <= n0_valid;
    end
  end

  always @(posedge clk) begin
    n1_channel_reg <= n0_channel;
    n1_cross_reg   <= cross_state[n0_channel];
    n1_length_reg  <= length_reg[n0_channel];
    n1_partial_reg <= hdr_flags_reg[n0_channel][FLAG_PARTIAL];
  end

  // command intake and pending registers
  wire n1_run;
  wire n1_wait;
  wire n1_start_pend;
  wire n1_stop_pend;
  wire n1_stop_old;
  wire n1_mode_pend;
  wire n1_mode_old;
  wire n1_mode_slot;
  wire n1_slew_pend;
  wire n1_slew_old;
  wire n1_slew_norm;
  wire n1_upd_pend;
  wire [2:0] n1_cmp_effect;
  wire [2:0] n1_cmp_first;
  wire [2:0] n1_cmp_stop;
  wire [2:0] n1_cmp_mode;
  wire [2:0] n1_cmp_slew;
  wire [2:0] n1_cmp_upd;
  wire [2:0] n1_cmp_late;
  wire n1_fresh_start;
  wire n1_fresh_stop;
  wire n1_fresh_mode;
  wire n1_fresh_slew;
  wire upd_same;
  wire [1:0] jump_pending;
  wire [1:0] upd_jump_now;
  wire [MODE_W-1:0] mode_pending;
  wire [MODE_W-1:0] start_mode_now;
  wire [64:0] start_phase;
  wire [31:0] start_carr;
  wire [31:0] start_code_rate;
  wire [31:0] start_carr_rate;
  wire [31:0] upd_code_rate_pending;
  wire [31:0] upd_carr_rate_pending;
  wire [31:0] slew_frac;
  wire [11:0] slew_chip;
  wire [4:0] slew_epoch;
  wire [15:0] slew_second;
  wire slew_period;
  wire target_valid6;
  wire [11:0] target_base6;
  wire [15:0] target_slots6;
  wire target_long6;

  wire [2:0] c1 = n1_channel_reg;
  wire integrate;
  wire waiting;
  wire start_go;
  wire stop_cancel;
  wire late;
  wire [1:0] jump_next;
  wire clear_start;
  wire clear_stop;
  wire clear_mode;
  wire clear_slew;
  wire clear_upd;
  wire [MODE_W-1:0] mode_next;
  reg n2_valid_reg;
  reg n2_late_reg;
  reg [2:0] n2_channel_reg;
  reg [63:0] n2_index_reg;
  reg [MODE_W-1:0] n2_mode_reg;

  dm_nco_intake #(
      .ENGINE(ENGINE)
  ) u_intake (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sample_valid         (sample_valid),
      .sample_index         (sample_index),
      .cmd_valid            (cmd_valid),
      .cmd_channel          (cmd_channel),
      .cmd_op               (cmd_op),
      .cmd_index            (cmd_index),
      .cmd_start_index      (cmd_start_index),
      .cmd_code_phase       (cmd_code_phase),
      .cmd_carr_phase       (cmd_carr_phase),
      .cmd_code_rate        (cmd_code_rate),
      .cmd_carr_rate        (cmd_carr_rate),
      .cmd_slew             (cmd_slew),
      .cmd_mode             (cmd_mode),
      .upd_valid            (upd_valid),
      .upd_channel          (upd_channel),
      .upd_code_rate        (upd_code_rate),
      .upd_carr_rate        (upd_carr_rate),
      .upd_jump             (upd_jump),
      .upd_not_before       (upd_not_before),
      .mode_slots           (mode_slots),
      .long_state           (long_state),
      .turn_channel         (n0_channel),
      .turn_index           (hold_index_reg),
      .turn_first           (hdr_first_reg[n0_channel]),
      .cmp_effect           (n1_cmp_effect),
      .cmp_first            (n1_cmp_first),
      .cmp_stop             (n1_cmp_stop),
      .cmp_mode             (n1_cmp_mode),
      .cmp_slew             (n1_cmp_slew),
      .cmp_upd              (n1_cmp_upd),
      .cmp_late             (n1_cmp_late),
      .fresh_start          (n1_fresh_start),
      .fresh_stop           (n1_fresh_stop),
      .fresh_mode           (n1_fresh_mode),
      .fresh_slew           (n1_fresh_slew),
      .decide_channel       (c1),
      .pend_run             (n1_run),
      .pend_wait            (n1_wait),
      .pend_start           (n1_start_pend),
      .pend_stop            (n1_stop_pend),
      .pend_stop_old        (n1_stop_old),
      .pend_mode            (n1_mode_pend),
      .pend_mode_old        (n1_mode_old),
      .pend_mode_slot       (n1_mode_slot),
      .pend_slew            (n1_slew_pend),
      .pend_slew_old        (n1_slew_old),
      .pend_slew_norm       (n1_slew_norm),
      .pend_upd             (n1_upd_pend),
      .upd_same             (upd_same),
      .jump_pending         (jump_pending),
      .jump_update          (upd_jump_now),
      .mode_pending         (mode_pending),
      .start_mode           (start_mode_now),
      .start_phase          (start_phase),
      .start_carr           (start_carr),
      .start_code_rate      (start_code_rate),
      .start_carr_rate      (start_carr_rate),
      .upd_code_rate_pending(upd_code_rate_pending),
      .upd_carr_rate_pending(upd_carr_rate_pending),
      .slew_frac            (slew_frac),
      .slew_chip            (slew_chip),
      .slew_epoch           (slew_epoch),
      .slew_second          (slew_second),
      .slew_period          (slew_period),
      .decide_valid         (n1_valid_reg),
      .decide_run           (integrate),
      .decide_wait          (waiting && !start_go && !stop_cancel),
      .decide_jump          (jump_next),
      .decide_start_go      (start_go),
      .decide_late          (late),
      .clear_start          (clear_start),
      .clear_stop           (clear_stop),
      .clear_mode           (clear_mode),
      .clear_slew           (clear_slew),
      .clear_upd            (clear_upd),
      .decide_slots         (mode_next[19:4]),
      .step_valid           (n2_valid_reg),
      .step_channel         (n2_channel_reg),
      .step_slots           (n2_mode_reg[19:4]),
      .target_channel       (c6),
      .target_valid         (target_valid6),
      .target_base          (target_base6),
      .target_slots         (target_slots6),
      .target_long          (target_long6),
      .late_valid           (n2_late_reg),
      .late_channel         (n2_channel_reg),
      .late_index           (n2_index_reg),
      .ch_state             (ch_state),
      .ch_late_count        (ch_late_count),
      .start_late_valid     (start_late_valid),
      .start_late_channel   (start_late_channel),
      .ev_valid             (ev_valid),
      .ev_channel           (ev_channel),
      .ev_code              (ev_code),
      .ev_index             (ev_index)
  );

  // N1: decisions
  wire start_effect = n1_start_pend && !n1_fresh_start && reached(n1_cmp_effect);
  wire running = n1_run && !start_effect;
  assign waiting = n1_wait || start_effect;
  wire stop_live = n1_stop_pend && !n1_fresh_stop && reached(
      n1_cmp_stop
  ) && !(start_effect && n1_stop_old);
  wire cap = n1_length_reg == LENGTH_MAX;
  wire cap_only = cap && !n1_cross_reg;
  wire boundary = running && (n1_cross_reg || cap);
  wire stop_run = stop_live && boundary;
  wire stop_idle = stop_live && !running;
  assign stop_cancel = stop_idle && !n1_stop_old;
  wire clear_all = stop_run || stop_cancel;
  assign start_go = waiting && !stop_cancel && reached(n1_cmp_first);
  wire live = boundary && !stop_run;

  wire held = n1_start_pend;
  wire mode_usable = n1_mode_pend && (held ? (n1_mode_old && !start_effect) : 1'b1);
  wire slew_usable = n1_slew_pend && (held ? (n1_slew_old && !start_effect) : 1'b1);
  wire mode_due = reached(n1_cmp_mode) && !n1_fresh_mode;
  wire slew_due = reached(n1_cmp_slew) && !n1_fresh_slew;
  wire mode_ordinary = mode_usable && !n1_mode_slot && mode_due && (live || start_go);
  wire upd_go = live && n1_upd_pend && upd_same && reached(n1_cmp_upd);
  assign late = upd_go && reached(n1_cmp_late);
  wire full = !n1_partial_reg && !cap_only;
  wire [1:0] jump_value = (upd_go && (upd_jump_now != `DM_JUMP_NONE)) ? upd_jump_now : jump_pending;
  wire slot_waiting = mode_usable && n1_mode_slot;
  wire slot_ready = slot_waiting && mode_due;
  wire slew_ready = slew_usable && slew_due && n1_slew_norm;
  wire slot_go = live && full && slot_ready && (!slew_usable || slew_ready);
  wire slew_go = live && full && slew_ready && (!slot_waiting || slot_ready);
  wire jump_go = live && full && (jump_value != `DM_JUMP_NONE);
  wire mode_go = mode_ordinary || slot_go;
  wire restart = start_go || live;
  assign integrate = start_go || (running && !stop_run);
  wire dump = boundary;
  wire move_partial = jump_go || (slew_go && !slew_period);

  // pending clears
  assign clear_start = start_effect || stop_cancel;
  assign clear_stop = stop_run || stop_idle || (start_effect && n1_stop_old);
  assign clear_mode = mode_go || clear_all || (start_effect && n1_mode_old);
  assign clear_slew = slew_go || clear_all || (start_effect && n1_slew_old);
  assign clear_upd = upd_go || clear_all || start_effect;
  assign jump_next = (jump_go || clear_all || start_effect) ? `DM_JUMP_NONE :
      (upd_go && (upd_jump_now != `DM_JUMP_NONE)) ? upd_jump_now : jump_pending;

  wire [MODE_W-1:0] mode_now = mode_state[c1*MODE_W+:MODE_W];
  assign mode_next = mode_go ? mode_pending : start_go ? start_mode_now : mode_now;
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

  always @(posedge clk) begin
    if (n1_valid_reg) begin
      if (restart) length_reg[c1] <= 18'd1;
      else if (integrate) length_reg[c1] <= n1_length_reg + 18'd1;
    end
  end
  // N1 operand reads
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
    n2_start_phase_reg <= start_phase;
    n2_start_carr_reg <= start_carr;
    n2_start_code_rate_reg <= start_code_rate;
    n2_start_carr_rate_reg <= start_carr_rate;
    n2_upd_code_rate_reg <= upd_code_rate_pending;
    n2_upd_carr_rate_reg <= upd_carr_rate_pending;
    n2_slew_frac_reg <= slew_frac;
    n2_slew_chip_reg <= slew_chip;
    n2_slew_epoch_reg <= slew_epoch;
    n2_slew_second_reg <= slew_second;
    n2_index_reg <= n1_index;
  end

  // mode pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_applied_valid <= 1'b0;
    end else begin
      mode_applied_valid <= n2_mode_applied_reg;
    end
  end

  always @(posedge clk) begin
    mode_applied_channel <= {ENGINE_ID, n2_channel_reg};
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

endmodule
