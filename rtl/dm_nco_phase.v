module dm_nco_phase (
    input clk,
    input rst_n,

    input step_valid,
    input [2:0] step_channel,
    input step_integrate,
    input step_restart,
    input step_dump,
    input step_start_go,
    input step_upd_go,
    input step_slew_go,
    input step_jump_go,
    input step_jump_late,
    input step_swap,
    input step_cap_only,
    input [17:0] step_length,
    input [6:0] step_flags,
    input [51:0] step_mode,
    input step_long,
    input [7:0] step_jumps,
    input [7:0] step_slews,
    input [64:0] step_start_phase,
    input [31:0] step_start_carr,
    input [31:0] step_start_code_rate,
    input [31:0] step_start_carr_rate,
    input [31:0] step_upd_code_rate,
    input [31:0] step_upd_carr_rate,
    input [31:0] step_slew_frac,
    input [11:0] step_slew_chip,
    input [4:0] step_slew_epoch,
    input [15:0] step_slew_second,

    output [415:0] mode_state,
    output [  7:0] long_state,
    output [ 63:0] jumps_state,
    output [ 63:0] slews_state,
    output [  7:0] cross_state,

    output [ 2:0] tap_channel,
    output [31:0] tap_frac,
    output [35:0] tap_fields,

    output        window_valid,
    output [ 2:0] window_channel,
    output [11:0] window_chip,
    output        window_half,
    output        window_long,
    output        window_swap,
    output        target_valid,
    output [ 2:0] target_channel,

    output        out_valid,
    output [ 2:0] out_channel,
    output        out_integrate,
    output        out_restart,
    output        out_dump,
    output        out_cap_only,
    output [17:0] out_length,
    output [ 6:0] out_flags,
    output        out_long,
    output [ 7:0] out_jumps,
    output [ 7:0] out_slews,
    output [31:0] out_frac,
    output [11:0] out_chip,
    output [ 4:0] out_epoch,
    output [15:0] out_second,
    output [31:0] out_code_rate,
    output [31:0] out_carr_rate,
    output [15:0] out_carr_high,
    output [31:0] out_cycle
);

  `include "dm_defs.vh"

  localparam CHANNELS = 8;
  localparam MODE_W = 52;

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

  reg [31:0] frac_reg[0:CHANNELS-1];
  reg [11:0] chip_reg[0:CHANNELS-1];
  reg [4:0] epoch_reg[0:CHANNELS-1];
  reg [15:0] second_reg[0:CHANNELS-1];
  reg [31:0] carr_frac_reg[0:CHANNELS-1];
  reg [15:0] carr_cycle_low_reg[0:CHANNELS-1];
  reg [15:0] carr_cycle_high_reg[0:CHANNELS-1];
  reg [31:0] code_rate_reg[0:CHANNELS-1];
  reg [31:0] carr_rate_reg[0:CHANNELS-1];
  reg [7:0] jumps_reg[0:CHANNELS-1];
  reg [7:0] slews_reg[0:CHANNELS-1];
  reg [MODE_W-1:0] mode_reg[0:CHANNELS-1];
  reg [CHANNELS-1:0] long_reg;
  reg [CHANNELS-1:0] cross_reg;

  // N2: fraction plus slew fraction, rates, carrier fraction
  wire [2:0] c2 = step_channel;
  wire [31:0] frac_in = step_start_go ? step_start_phase[31:0] : frac_reg[c2];
  wire [32:0] frac_slewed = {1'b0, frac_in} + {1'b0, step_slew_go ? step_slew_frac : 32'd0};
  wire [31:0] code_rate_next = step_start_go ? step_start_code_rate :
      step_upd_go ? step_upd_code_rate : code_rate_reg[c2];
  wire [31:0] carr_rate_next = step_start_go ? step_start_carr_rate :
      step_upd_go ? step_upd_carr_rate : carr_rate_reg[c2];
  wire [31:0] carr_in = step_start_go ? step_start_carr : carr_frac_reg[c2];
  wire [32:0] carr_sum = {1'b0, carr_in} + {1'b0, carr_rate_next};

  always @(posedge clk) begin
    if (step_integrate) begin
      carr_frac_reg[c2] <= carr_sum[31:0];
      code_rate_reg[c2] <= code_rate_next;
      carr_rate_reg[c2] <= carr_rate_next;
      jumps_reg[c2] <= step_jumps;
      slews_reg[c2] <= step_slews;
      mode_reg[c2] <= step_mode;
      long_reg[c2] <= step_long;
    end
  end

  reg n3_valid_reg;
  reg n3_integrate_reg;
  reg n3_dump_reg;
  reg [2:0] n3_channel_reg;
  reg n3_restart_reg;
  reg n3_start_go_reg;
  reg n3_slew_go_reg;
  reg n3_jump_go_reg;
  reg n3_jump_late_reg;
  reg n3_swap_reg;
  reg n3_cap_only_reg;
  reg [17:0] n3_length_reg;
  reg [6:0] n3_flags_reg;
  reg [35:0] n3_taps_reg;
  reg n3_long_reg;
  reg [7:0] n3_jumps_reg;
  reg [7:0] n3_slews_reg;
  reg [32:0] n3_frac_reg;
  reg [31:0] n3_code_rate_reg;
  reg [31:0] n3_carr_rate_reg;
  reg [15:0] n3_carr_in_reg;
  reg n3_carr_carry_reg;
  reg [32:0] n3_start_upper_reg;
  reg [11:0] n3_slew_chip_reg;
  reg [4:0] n3_slew_epoch_reg;
  reg [15:0] n3_slew_second_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      n3_valid_reg <= 1'b0;
      n3_integrate_reg <= 1'b0;
      n3_dump_reg <= 1'b0;
    end else begin
      n3_valid_reg <= step_valid;
      n3_integrate_reg <= step_integrate;
      n3_dump_reg <= step_dump;
    end
  end

  always @(posedge clk) begin
    n3_channel_reg <= c2;
    n3_restart_reg <= step_restart;
    n3_start_go_reg <= step_start_go;
    n3_slew_go_reg <= step_slew_go;
    n3_jump_go_reg <= step_jump_go;
    n3_jump_late_reg <= step_jump_late;
    n3_swap_reg <= step_swap;
    n3_cap_only_reg <= step_cap_only;
    n3_length_reg <= step_length;
    n3_flags_reg <= step_flags;
    n3_taps_reg <= {step_mode[51:20], step_mode[3:0]};
    n3_long_reg <= step_long;
    n3_jumps_reg <= step_jumps;
    n3_slews_reg <= step_slews;
    n3_frac_reg <= frac_slewed;
    n3_code_rate_reg <= code_rate_next;
    n3_carr_rate_reg <= carr_rate_next;
    n3_carr_in_reg <= carr_in[31:16];
    n3_carr_carry_reg <= carr_sum[32];
    n3_start_upper_reg <= step_start_phase[64:32];
    n3_slew_chip_reg <= step_slew_chip;
    n3_slew_epoch_reg <= step_slew_epoch;
    n3_slew_second_reg <= step_slew_second;
  end

  reg n4_valid_reg;
  reg n4_integrate_reg;
  reg n4_dump_reg;
  reg [2:0] n4_channel_reg;
  reg n4_restart_reg;
  reg n4_start_go_reg;
  reg n4_slew_go_reg;
  reg n4_swap_reg;
  reg n4_cap_only_reg;
  reg [17:0] n4_length_reg;
  reg [6:0] n4_flags_reg;
  reg [35:0] n4_taps_reg;
  reg n4_long_reg;
  reg [7:0] n4_jumps_reg;
  reg [7:0] n4_slews_reg;
  reg [31:0] n4_frac_reg;
  reg n4_rate_carry_reg;
  reg [13:0] n4_chip_sum_reg;
  reg [31:0] n4_code_rate_reg;
  reg [31:0] n4_carr_rate_reg;
  reg [15:0] n4_carr_in_reg;
  reg [31:0] n4_cycle_in_reg;
  reg n4_cycle_carry_reg;
  reg [20:0] n4_start_upper_reg;
  reg [4:0] n4_slew_epoch_reg;
  reg [15:0] n4_slew_second_reg;

  // N3: jump, rate advance of the fraction, chip sum, carrier cycles
  wire [2:0] c3 = n3_channel_reg;
  wire half_bit = n3_frac_reg[31];
  wire [31:0] frac_moved = {half_bit ^ n3_jump_go_reg, n3_frac_reg[30:0]};
  wire [2:0] jump_chip = !n3_jump_go_reg ? 3'd0 : n3_jump_late_reg ? {2'd0, half_bit} :
      half_bit ? 3'd0 : 3'b111;
  wire [2:0] chip_step = {2'd0, n3_frac_reg[32]} + jump_chip;
  wire [32:0] frac_advanced = {1'b0, frac_moved} + {1'b0, n3_code_rate_reg};
  wire [11:0] chip_in = n3_start_go_reg ? n3_start_upper_reg[11:0] : chip_reg[c3];
  wire [13:0] chip_sum = {2'd0, chip_in} + {2'd0, n3_slew_go_reg ? n3_slew_chip_reg : 12'd0} +
      {{11{chip_step[2]}}, chip_step};

  // The carrier cycle count is advanced in halves, the lower in N3 and the
  // upper in N4, to keep the carry chain short. A turn of the same channel in
  // consecutive cycles takes the upper half from N4.
  wire cycle_forward = n4_integrate_reg && (n4_channel_reg == c3);
  wire [15:0] cycle_high_next;
  wire [15:0] cycle_high_in = cycle_forward ? cycle_high_next : carr_cycle_high_reg[c3];
  wire [31:0] cycle_in = n3_start_go_reg ? 32'd0 : {cycle_high_in, carr_cycle_low_reg[c3]};
  wire [16:0] cycle_low_next = {1'b0, cycle_in[15:0]} + {1'b0, {16{n3_carr_rate_reg[31]}}} +
      {16'd0, n3_carr_carry_reg};

  always @(posedge clk) begin
    if (n3_integrate_reg) begin
      frac_reg[c3] <= frac_advanced[31:0];
      carr_cycle_low_reg[c3] <= cycle_low_next[15:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      n4_valid_reg <= 1'b0;
      n4_integrate_reg <= 1'b0;
      n4_dump_reg <= 1'b0;
    end else begin
      n4_valid_reg <= n3_valid_reg;
      n4_integrate_reg <= n3_integrate_reg;
      n4_dump_reg <= n3_dump_reg;
    end
  end

  always @(posedge clk) begin
    n4_channel_reg <= c3;
    n4_restart_reg <= n3_restart_reg;
    n4_start_go_reg <= n3_start_go_reg;
    n4_slew_go_reg <= n3_slew_go_reg;
    n4_swap_reg <= n3_swap_reg;
    n4_cap_only_reg <= n3_cap_only_reg;
    n4_length_reg <= n3_length_reg;
    n4_flags_reg <= n3_flags_reg;
    n4_taps_reg <= n3_taps_reg;
    n4_long_reg <= n3_long_reg;
    n4_jumps_reg <= n3_jumps_reg;
    n4_slews_reg <= n3_slews_reg;
    n4_frac_reg <= frac_moved;
    n4_rate_carry_reg <= frac_advanced[32];
    n4_chip_sum_reg <= chip_sum;
    n4_code_rate_reg <= n3_code_rate_reg;
    n4_carr_rate_reg <= n3_carr_rate_reg;
    n4_carr_in_reg <= n3_carr_in_reg;
    n4_cycle_in_reg <= cycle_in;
    n4_cycle_carry_reg <= cycle_low_next[16];
    n4_start_upper_reg <= n3_start_upper_reg[32:12];
    n4_slew_epoch_reg <= n3_slew_epoch_reg;
    n4_slew_second_reg <= n3_slew_second_reg;
  end

  // N4: chip back into range, code-count sum, upper carrier cycles
  wire [2:0] c4 = n4_channel_reg;
  assign cycle_high_next = n4_cycle_in_reg[31:16] + {16{n4_carr_rate_reg[31]}} +
      {15'd0, n4_cycle_carry_reg};

  always @(posedge clk) begin
    if (n4_integrate_reg) begin
      carr_cycle_high_reg[c4] <= cycle_high_next;
    end
  end

  wire [11:0] length4 = code_length(n4_long_reg);
  wire chip_under = n4_chip_sum_reg[13];
  wire chip_over = !chip_under && (n4_chip_sum_reg >= {2'd0, length4});
  wire [11:0] chip_fixed = chip_under ? n4_chip_sum_reg[11:0] + length4 :
      chip_over ? n4_chip_sum_reg[11:0] - length4 : n4_chip_sum_reg[11:0];
  wire [1:0] epoch_step = chip_under ? 2'b11 : {1'b0, chip_over};
  wire [4:0] epoch_in = n4_start_go_reg ? n4_start_upper_reg[4:0] : epoch_reg[c4];
  wire [6:0] epoch_sum = {2'd0, epoch_in} + {2'd0, n4_slew_go_reg ? n4_slew_epoch_reg : 5'd0} +
      {{5{epoch_step[1]}}, epoch_step};

  reg n5_valid_reg;
  reg n5_integrate_reg;
  reg n5_dump_reg;
  reg [2:0] n5_channel_reg;
  reg n5_restart_reg;
  reg n5_start_go_reg;
  reg n5_slew_go_reg;
  reg n5_swap_reg;
  reg n5_cap_only_reg;
  reg [17:0] n5_length_reg;
  reg [6:0] n5_flags_reg;
  reg n5_long_reg;
  reg [7:0] n5_jumps_reg;
  reg [7:0] n5_slews_reg;
  reg [31:0] n5_frac_reg;
  reg n5_rate_carry_reg;
  reg [11:0] n5_chip_reg;
  reg [6:0] n5_epoch_sum_reg;
  reg [31:0] n5_code_rate_reg;
  reg [31:0] n5_carr_rate_reg;
  reg [15:0] n5_carr_in_reg;
  reg [31:0] n5_cycle_in_reg;
  reg [15:0] n5_start_second_reg;
  reg [15:0] n5_slew_second_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      n5_valid_reg <= 1'b0;
      n5_integrate_reg <= 1'b0;
      n5_dump_reg <= 1'b0;
    end else begin
      n5_valid_reg <= n4_valid_reg;
      n5_integrate_reg <= n4_integrate_reg;
      n5_dump_reg <= n4_dump_reg;
    end
  end

  always @(posedge clk) begin
    n5_channel_reg <= c4;
    n5_restart_reg <= n4_restart_reg;
    n5_start_go_reg <= n4_start_go_reg;
    n5_slew_go_reg <= n4_slew_go_reg;
    n5_swap_reg <= n4_swap_reg;
    n5_cap_only_reg <= n4_cap_only_reg;
    n5_length_reg <= n4_length_reg;
    n5_flags_reg <= n4_flags_reg;
    n5_long_reg <= n4_long_reg;
    n5_jumps_reg <= n4_jumps_reg;
    n5_slews_reg <= n4_slews_reg;
    n5_frac_reg <= n4_frac_reg;
    n5_rate_carry_reg <= n4_rate_carry_reg;
    n5_chip_reg <= chip_fixed;
    n5_epoch_sum_reg <= epoch_sum;
    n5_code_rate_reg <= n4_code_rate_reg;
    n5_carr_rate_reg <= n4_carr_rate_reg;
    n5_carr_in_reg <= n4_carr_in_reg;
    n5_cycle_in_reg <= n4_cycle_in_reg;
    n5_start_second_reg <= n4_start_upper_reg[20:5];
    n5_slew_second_reg <= n4_slew_second_reg;
  end

  // N5: chip advance and crossing, code count back into range, secondary sum
  wire [2:0] c5 = n5_channel_reg;
  wire [11:0] length5 = code_length(n5_long_reg);
  wire [4:0] period5 = secondary_length(n5_long_reg);
  wire crossing = n5_rate_carry_reg && (n5_chip_reg == length5 - 12'd1);
  wire [11:0] chip_advanced = crossing ? 12'd0 : n5_chip_reg + {11'd0, n5_rate_carry_reg};
  wire epoch_under = n5_epoch_sum_reg[6];
  wire epoch_over = !epoch_under && (n5_epoch_sum_reg >= {2'd0, period5});
  wire [4:0] epoch_fixed = epoch_under ? n5_epoch_sum_reg[4:0] + period5 :
      epoch_over ? n5_epoch_sum_reg[4:0] - period5 : n5_epoch_sum_reg[4:0];
  wire [1:0] second_step = epoch_under ? 2'b11 : {1'b0, epoch_over};
  wire [15:0] second_in = n5_start_go_reg ? n5_start_second_reg : second_reg[c5];
  wire [15:0] second_sum = second_in + (n5_slew_go_reg ? n5_slew_second_reg : 16'd0) +
      {{14{second_step[1]}}, second_step};

  always @(posedge clk) begin
    if (n5_integrate_reg) begin
      chip_reg[c5]  <= chip_advanced;
      cross_reg[c5] <= crossing;
    end
  end

  reg n6_valid_reg;
  reg n6_integrate_reg;
  reg n6_dump_reg;
  reg [2:0] n6_channel_reg;
  reg n6_restart_reg;
  reg n6_cap_only_reg;
  reg [17:0] n6_length_reg;
  reg [6:0] n6_flags_reg;
  reg n6_long_reg;
  reg [7:0] n6_jumps_reg;
  reg [7:0] n6_slews_reg;
  reg [31:0] n6_frac_reg;
  reg [11:0] n6_chip_reg;
  reg [4:0] n6_epoch_reg;
  reg n6_crossing_reg;
  reg [15:0] n6_second_reg;
  reg [31:0] n6_code_rate_reg;
  reg [31:0] n6_carr_rate_reg;
  reg [15:0] n6_carr_in_reg;
  reg [31:0] n6_cycle_in_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      n6_valid_reg <= 1'b0;
      n6_integrate_reg <= 1'b0;
      n6_dump_reg <= 1'b0;
    end else begin
      n6_valid_reg <= n5_valid_reg;
      n6_integrate_reg <= n5_integrate_reg;
      n6_dump_reg <= n5_dump_reg;
    end
  end

  always @(posedge clk) begin
    n6_channel_reg <= c5;
    n6_restart_reg <= n5_restart_reg;
    n6_cap_only_reg <= n5_cap_only_reg;
    n6_length_reg <= n5_length_reg;
    n6_flags_reg <= n5_flags_reg;
    n6_long_reg <= n5_long_reg;
    n6_jumps_reg <= n5_jumps_reg;
    n6_slews_reg <= n5_slews_reg;
    n6_frac_reg <= n5_frac_reg;
    n6_chip_reg <= n5_chip_reg;
    n6_epoch_reg <= epoch_fixed;
    n6_crossing_reg <= crossing;
    n6_second_reg <= second_sum;
    n6_code_rate_reg <= n5_code_rate_reg;
    n6_carr_rate_reg <= n5_carr_rate_reg;
    n6_carr_in_reg <= n5_carr_in_reg;
    n6_cycle_in_reg <= n5_cycle_in_reg;
  end

  // N6: code-count advance
  wire [2:0] c6 = n6_channel_reg;
  wire [4:0] period6 = secondary_length(n6_long_reg);
  wire epoch_wrap = n6_crossing_reg && (n6_epoch_reg == period6 - 5'd1);
  wire [4:0] epoch_advanced = epoch_wrap ? 5'd0 : n6_epoch_reg + {4'd0, n6_crossing_reg};

  always @(posedge clk) begin
    if (n6_integrate_reg) begin
      epoch_reg[c6] <= epoch_advanced;
    end
  end

  reg n7_valid_reg;
  reg n7_integrate_reg;
  reg n7_dump_reg;
  reg [2:0] n7_channel_reg;
  reg n7_restart_reg;
  reg n7_cap_only_reg;
  reg [17:0] n7_length_reg;
  reg [6:0] n7_flags_reg;
  reg n7_long_reg;
  reg [7:0] n7_jumps_reg;
  reg [7:0] n7_slews_reg;
  reg [31:0] n7_frac_reg;
  reg [11:0] n7_chip_reg;
  reg [4:0] n7_epoch_reg;
  reg n7_epoch_wrap_reg;
  reg [15:0] n7_second_reg;
  reg [31:0] n7_code_rate_reg;
  reg [31:0] n7_carr_rate_reg;
  reg [15:0] n7_carr_in_reg;
  reg [31:0] n7_cycle_in_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      n7_valid_reg <= 1'b0;
      n7_integrate_reg <= 1'b0;
      n7_dump_reg <= 1'b0;
    end else begin
      n7_valid_reg <= n6_valid_reg;
      n7_integrate_reg <= n6_integrate_reg;
      n7_dump_reg <= n6_dump_reg;
    end
  end

  always @(posedge clk) begin
    n7_channel_reg <= c6;
    n7_restart_reg <= n6_restart_reg;
    n7_cap_only_reg <= n6_cap_only_reg;
    n7_length_reg <= n6_length_reg;
    n7_flags_reg <= n6_flags_reg;
    n7_long_reg <= n6_long_reg;
    n7_jumps_reg <= n6_jumps_reg;
    n7_slews_reg <= n6_slews_reg;
    n7_frac_reg <= n6_frac_reg;
    n7_chip_reg <= n6_chip_reg;
    n7_epoch_reg <= n6_epoch_reg;
    n7_epoch_wrap_reg <= epoch_wrap;
    n7_second_reg <= n6_second_reg;
    n7_code_rate_reg <= n6_code_rate_reg;
    n7_carr_rate_reg <= n6_carr_rate_reg;
    n7_carr_in_reg <= n6_carr_in_reg;
    n7_cycle_in_reg <= n6_cycle_in_reg;
  end


  wire [2:0] c7 = n7_channel_reg;

  always @(posedge clk) begin
    if (n7_integrate_reg) begin
      second_reg[c7] <= n7_second_reg + {15'd0, n7_epoch_wrap_reg};
    end
  end

  genvar g;
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_state
      assign mode_state[g*MODE_W+:MODE_W] = mode_reg[g];
      assign jumps_state[g*8+:8] = jumps_reg[g];
      assign slews_state[g*8+:8] = slews_reg[g];
    end
  endgenerate

  assign long_state = long_reg;
  assign cross_state = cross_reg;

  assign tap_channel = n4_channel_reg;
  assign tap_frac = n4_frac_reg;
  assign tap_fields = n4_taps_reg;

  assign window_valid = n5_integrate_reg;
  assign window_channel = n5_channel_reg;
  assign window_chip = n5_chip_reg;
  assign window_half = n5_frac_reg[31];
  assign window_long = n5_long_reg;
  assign window_swap = n5_swap_reg;
  assign target_valid = n6_valid_reg;
  assign target_channel = n6_channel_reg;

  assign out_valid = n7_valid_reg;
  assign out_channel = n7_channel_reg;
  assign out_integrate = n7_integrate_reg;
  assign out_restart = n7_restart_reg;
  assign out_dump = n7_dump_reg;
  assign out_cap_only = n7_cap_only_reg;
  assign out_length = n7_length_reg;
  assign out_flags = n7_flags_reg;
  assign out_long = n7_long_reg;
  assign out_jumps = n7_jumps_reg;
  assign out_slews = n7_slews_reg;
  assign out_frac = n7_frac_reg;
  assign out_chip = n7_chip_reg;
  assign out_epoch = n7_epoch_reg;
  assign out_second = n7_second_reg;
  assign out_code_rate = n7_code_rate_reg;
  assign out_carr_rate = n7_carr_rate_reg;
  assign out_carr_high = n7_carr_in_reg;
  assign out_cycle = n7_cycle_in_reg;

endmodule
