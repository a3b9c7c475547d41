module dm_nco_control #(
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

    input [415:0] mode_state,
    input [127:0] mode_slots,
    input [  7:0] long_state,
    input [ 63:0] jumps_state,
    input [ 63:0] slews_state,

    input [ 2:0] turn_channel,
    input [63:0] turn_index,
    input [63:0] turn_first,

    input         decide_valid,
    input  [ 2:0] decide_channel,
    input         decide_cross,
    input  [17:0] decide_length,
    input         decide_partial,
    input  [63:0] decide_index,
    output        restart,
    output        integrate,
    output        live,
    output        full,
    output        slew_usable,
    output        slew_due,
    output        slew_norm,

    output        step_valid,
    output [ 2:0] step_channel,
    output        step_integrate,
    output        step_restart,
    output        step_dump,
    output        step_start_go,
    output        step_upd_go,
    output        step_slew_go,
    output        step_jump_go,
    output        step_jump_late,
    output        step_swap,
    output        step_cap_only,
    output [17:0] step_length,
    output [ 6:0] step_flags,
    output [51:0] step_mode,
    output        step_long,
    output [ 7:0] step_jumps,
    output [ 7:0] step_slews,
    output [64:0] step_start_phase,
    output [31:0] step_start_carr,
    output [31:0] step_start_code_rate,
    output [31:0] step_start_carr_rate,
    output [31:0] step_upd_code_rate,
    output [31:0] step_upd_carr_rate,
    output [31:0] step_slew_frac,
    output [11:0] step_slew_chip,
    output [ 4:0] step_slew_epoch,
    output [15:0] step_slew_second,

    input  [ 2:0] target_channel,
    output        target_valid,
    output [11:0] target_base,
    output [15:0] target_slots,
    output        target_long,

    output     [31:0] ch_state,
    output     [63:0] ch_late_count,
    output reg        mode_applied_valid,
    output reg [ 4:0] mode_applied_channel,
    output            start_late_valid,
    output     [ 4:0] start_late_channel,
    output            run_valid,
    output     [ 4:0] run_channel,
    output     [ 3:0] run_tag,
    output     [31:0] run_tags,
    output            ev_valid,
    output     [ 4:0] ev_channel,
    output     [ 7:0] ev_code,
    output     [63:0] ev_index,

    input [79:0] slot_tags
);

  `include "dm_defs.vh"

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

  wire [2:0] c1 = decide_channel;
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
      .turn_channel         (turn_channel),
      .turn_index           (turn_index),
      .turn_first           (turn_first),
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
      .pend_slew_norm       (slew_norm),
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
      .decide_valid         (decide_valid),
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
      .target_channel       (target_channel),
      .target_valid         (target_valid),
      .target_base          (target_base),
      .target_slots         (target_slots),
      .target_long          (target_long),
      .late_valid           (n2_late_reg),
      .late_channel         (n2_channel_reg),
      .late_index           (n2_index_reg),
      .ch_state             (ch_state),
      .ch_late_count        (ch_late_count),
      .start_late_valid     (start_late_valid),
      .start_late_channel   (start_late_channel),
      .run_valid            (run_valid),
      .run_channel          (run_channel),
      .run_tag              (run_tag),
      .run_tags             (run_tags),
      .ev_valid             (ev_valid),
      .ev_channel           (ev_channel),
      .ev_code              (ev_code),
      .ev_index             (ev_index),
      .slot_tags            (slot_tags)
  );

  // N1: decisions
  wire start_effect = n1_start_pend && !n1_fresh_start && reached(n1_cmp_effect);
  wire running = n1_run && !start_effect;
  assign waiting = n1_wait || start_effect;
  wire stop_live = n1_stop_pend && !n1_fresh_stop && reached(
      n1_cmp_stop
  ) && !(start_effect && n1_stop_old);
  wire cap = decide_length == LENGTH_MAX;
  wire cap_only = cap && !decide_cross;
  wire boundary = running && (decide_cross || cap);
  wire stop_run = stop_live && boundary;
  wire stop_idle = stop_live && !running;
  assign stop_cancel = stop_idle && !n1_stop_old;
  wire clear_all = stop_run || stop_cancel;
  assign start_go = waiting && !stop_cancel && reached(n1_cmp_first);
  assign live = boundary && !stop_run;

  // A STOP that ends the run before a pending START takes effect keeps the MODE and SLEW
  // written after that START for its run, so it clears only the older ones.
  wire held = n1_start_pend;
  wire clear_every = stop_cancel || (stop_run && !held);
  wire clear_older = start_effect || (stop_run && held);

  wire mode_usable = n1_mode_pend && (held ? (n1_mode_old && !start_effect) : 1'b1);
  assign slew_usable = n1_slew_pend && (held ? (n1_slew_old && !start_effect) : 1'b1);
  wire mode_due = reached(n1_cmp_mode) && !n1_fresh_mode;
  assign slew_due = reached(n1_cmp_slew) && !n1_fresh_slew;
  wire mode_ordinary = mode_usable && !n1_mode_slot && mode_due && (live || start_go);
  wire upd_go = live && n1_upd_pend && upd_same && reached(n1_cmp_upd);
  assign late = upd_go && reached(n1_cmp_late);
  assign full = !decide_partial && !cap_only;
  wire [1:0] jump_value = (upd_go && (upd_jump_now != `DM_JUMP_NONE)) ? upd_jump_now : jump_pending;
  wire slot_waiting = mode_usable && n1_mode_slot;
  wire slot_ready = slot_waiting && mode_due;
  wire slew_ready = slew_usable && slew_due && slew_norm;
  wire slot_go = live && full && slot_ready && (!slew_usable || slew_ready);
  wire slew_go = live && full && slew_ready && (!slot_waiting || slot_ready);
  wire jump_go = live && full && (jump_value != `DM_JUMP_NONE);
  wire mode_go = mode_ordinary || slot_go;
  assign restart   = start_go || live;
  assign integrate = start_go || (running && !stop_run);
  wire dump = boundary;
  wire move_partial = jump_go || (slew_go && !slew_period);

  // pending clears
  assign clear_start = start_effect || stop_cancel;
  assign clear_stop = stop_run || stop_idle || (start_effect && n1_stop_old);
  assign clear_mode = mode_go || clear_every || (clear_older && n1_mode_old);
  assign clear_slew = slew_go || clear_every || (clear_older && n1_slew_old);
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
      n2_valid_reg <= decide_valid;
      n2_integrate_reg <= decide_valid && integrate;
      n2_dump_reg <= decide_valid && dump;
      n2_mode_applied_reg <= decide_valid && mode_go;
      n2_late_reg <= decide_valid && late;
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
    n2_length_reg <= decide_length;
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
    n2_index_reg <= decide_index;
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

  // operands of the phase step
  assign step_valid = n2_valid_reg;
  assign step_channel = n2_channel_reg;
  assign step_integrate = n2_integrate_reg;
  assign step_restart = n2_restart_reg;
  assign step_dump = n2_dump_reg;
  assign step_start_go = n2_start_go_reg;
  assign step_upd_go = n2_upd_go_reg;
  assign step_slew_go = n2_slew_go_reg;
  assign step_jump_go = n2_jump_go_reg;
  assign step_jump_late = n2_jump_late_reg;
  assign step_swap = n2_swap_reg;
  assign step_cap_only = n2_cap_only_reg;
  assign step_length = n2_length_reg;
  assign step_flags = n2_flags_reg;
  assign step_mode = n2_mode_reg;
  assign step_long = n2_long_reg;
  assign step_jumps = n2_jumps_reg;
  assign step_slews = n2_slews_reg;
  assign step_start_phase = n2_start_phase_reg;
  assign step_start_carr = n2_start_carr_reg;
  assign step_start_code_rate = n2_start_code_rate_reg;
  assign step_start_carr_rate = n2_start_carr_rate_reg;
  assign step_upd_code_rate = n2_upd_code_rate_reg;
  assign step_upd_carr_rate = n2_upd_carr_rate_reg;
  assign step_slew_frac = n2_slew_frac_reg;
  assign step_slew_chip = n2_slew_chip_reg;
  assign step_slew_epoch = n2_slew_epoch_reg;
  assign step_slew_second = n2_slew_second_reg;

endmodule
