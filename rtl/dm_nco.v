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

    input [79:0] trk_slot_tags,

    output        m_code_valid,
    input         m_code_ready,
    output [13:0] m_code_addr,
    input         m_code_rvalid,
    input  [31:0] m_code_rdata,

    output [31:0] ch_state,
    output [63:0] ch_late_count,
    output        mode_applied_valid,
    output [ 4:0] mode_applied_channel,
    output        start_late_valid,
    output [ 4:0] start_late_channel,
    output        run_valid,
    output [ 4:0] run_channel,
    output [ 3:0] run_tag,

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
    output reg [238:0] nco_header
);

  `include "dm_defs.vh"

  localparam CHANNELS = 8;
  localparam MODE_W = 52;
  localparam [1:0] ENGINE_ID = ENGINE;
  localparam FLAG_PARTIAL = `DM_DUMP_PARTIAL;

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
  reg [3:0] hdr_run_reg[0:CHANNELS-1];
  wire [31:0] run_tags;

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

  // command intake, decisions and phase-step operands
  wire [2:0] c1 = n1_channel_reg;
  wire [63:0] n1_index = (c1 == 3'd7) ? prev_index_reg : hold_index_reg;
  wire restart;
  wire integrate;
  wire target_valid6;
  wire [11:0] target_base6;
  wire [15:0] target_slots6;
  wire target_long6;
  wire step_valid;
  wire [2:0] step_channel;
  wire step_integrate;
  wire step_restart;
  wire step_dump;
  wire step_start_go;
  wire step_upd_go;
  wire step_slew_go;
  wire step_jump_go;
  wire step_jump_late;
  wire step_swap;
  wire step_cap_only;
  wire [17:0] step_length;
  wire [6:0] step_flags;
  wire [MODE_W-1:0] step_mode;
  wire step_long;
  wire [7:0] step_jumps;
  wire [7:0] step_slews;
  wire [64:0] step_start_phase;
  wire [31:0] step_start_carr;
  wire [31:0] step_start_code_rate;
  wire [31:0] step_start_carr_rate;
  wire [31:0] step_upd_code_rate;
  wire [31:0] step_upd_carr_rate;
  wire [31:0] step_slew_frac;
  wire [11:0] step_slew_chip;
  wire [4:0] step_slew_epoch;
  wire [15:0] step_slew_second;

  // decision terms that the engine checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire live;
  wire full;
  wire slew_usable;
  wire slew_due;
  wire n1_slew_norm;
  /* verilator lint_on UNUSEDSIGNAL */

  dm_nco_control #(
      .ENGINE(ENGINE)
  ) u_control (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sample_valid        (sample_valid),
      .sample_index        (sample_index),
      .cmd_valid           (cmd_valid),
      .cmd_channel         (cmd_channel),
      .cmd_op              (cmd_op),
      .cmd_index           (cmd_index),
      .cmd_start_index     (cmd_start_index),
      .cmd_code_phase      (cmd_code_phase),
      .cmd_carr_phase      (cmd_carr_phase),
      .cmd_code_rate       (cmd_code_rate),
      .cmd_carr_rate       (cmd_carr_rate),
      .cmd_slew            (cmd_slew),
      .cmd_mode            (cmd_mode),
      .upd_valid           (upd_valid),
      .upd_channel         (upd_channel),
      .upd_code_rate       (upd_code_rate),
      .upd_carr_rate       (upd_carr_rate),
      .upd_jump            (upd_jump),
      .upd_not_before      (upd_not_before),
      .mode_state          (mode_state),
      .mode_slots          (mode_slots),
      .long_state          (long_state),
      .jumps_state         (jumps_state),
      .slews_state         (slews_state),
      .turn_channel        (n0_channel),
      .turn_index          (hold_index_reg),
      .turn_first          (hdr_first_reg[n0_channel]),
      .decide_valid        (n1_valid_reg),
      .decide_channel      (c1),
      .decide_cross        (n1_cross_reg),
      .decide_length       (n1_length_reg),
      .decide_partial      (n1_partial_reg),
      .decide_index        (n1_index),
      .restart             (restart),
      .integrate           (integrate),
      .live                (live),
      .full                (full),
      .slew_usable         (slew_usable),
      .slew_due            (slew_due),
      .slew_norm           (n1_slew_norm),
      .step_valid          (step_valid),
      .step_channel        (step_channel),
      .step_integrate      (step_integrate),
      .step_restart        (step_restart),
      .step_dump           (step_dump),
      .step_start_go       (step_start_go),
      .step_upd_go         (step_upd_go),
      .step_slew_go        (step_slew_go),
      .step_jump_go        (step_jump_go),
      .step_jump_late      (step_jump_late),
      .step_swap           (step_swap),
      .step_cap_only       (step_cap_only),
      .step_length         (step_length),
      .step_flags          (step_flags),
      .step_mode           (step_mode),
      .step_long           (step_long),
      .step_jumps          (step_jumps),
      .step_slews          (step_slews),
      .step_start_phase    (step_start_phase),
      .step_start_carr     (step_start_carr),
      .step_start_code_rate(step_start_code_rate),
      .step_start_carr_rate(step_start_carr_rate),
      .step_upd_code_rate  (step_upd_code_rate),
      .step_upd_carr_rate  (step_upd_carr_rate),
      .step_slew_frac      (step_slew_frac),
      .step_slew_chip      (step_slew_chip),
      .step_slew_epoch     (step_slew_epoch),
      .step_slew_second    (step_slew_second),
      .target_channel      (c6),
      .target_valid        (target_valid6),
      .target_base         (target_base6),
      .target_slots        (target_slots6),
      .target_long         (target_long6),
      .ch_state            (ch_state),
      .ch_late_count       (ch_late_count),
      .mode_applied_valid  (mode_applied_valid),
      .mode_applied_channel(mode_applied_channel),
      .start_late_valid    (start_late_valid),
      .start_late_channel  (start_late_channel),
      .run_valid           (run_valid),
      .run_channel         (run_channel),
      .run_tag             (run_tag),
      .run_tags            (run_tags),
      .ev_valid            (ev_valid),
      .ev_channel          (ev_channel),
      .ev_code             (ev_code),
      .ev_index            (ev_index),
      .slot_tags           (trk_slot_tags)
  );

  always @(posedge clk) begin
    if (n1_valid_reg) begin
      if (restart) length_reg[c1] <= 18'd1;
      else if (integrate) length_reg[c1] <= n1_length_reg + 18'd1;
    end
  end


  dm_nco_phase u_phase (
      .clk(clk),
      .rst_n(rst_n),
      .step_cap_only(step_cap_only),
      .step_channel(step_channel),
      .step_dump(step_dump),
      .step_flags(step_flags),
      .step_integrate(step_integrate),
      .step_jump_go(step_jump_go),
      .step_jump_late(step_jump_late),
      .step_jumps(step_jumps),
      .step_length(step_length),
      .step_long(step_long),
      .step_mode(step_mode),
      .step_restart(step_restart),
      .step_slew_chip(step_slew_chip),
      .step_slew_epoch(step_slew_epoch),
      .step_slew_frac(step_slew_frac),
      .step_slew_go(step_slew_go),
      .step_slew_second(step_slew_second),
      .step_slews(step_slews),
      .step_start_carr(step_start_carr),
      .step_start_carr_rate(step_start_carr_rate),
      .step_start_code_rate(step_start_code_rate),
      .step_start_go(step_start_go),
      .step_start_phase(step_start_phase),
      .step_swap(step_swap),
      .step_upd_carr_rate(step_upd_carr_rate),
      .step_upd_code_rate(step_upd_code_rate),
      .step_upd_go(step_upd_go),
      .step_valid(step_valid),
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
      hdr_run_reg[c7] <= run_tags[c7*4+:4];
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
      dump_flags_out,
      hdr_run_reg[c7]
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
