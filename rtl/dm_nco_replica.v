module dm_nco_replica (
    input clk,

    input [ 2:0] phase_channel,
    input [31:0] phase_frac,
    input [15:0] early_spacing,
    input [15:0] very_spacing,
    input [ 1:0] pilot_replica,
    input [ 1:0] data_replica,

    input [11:0] phase_chip,

    input [47:0] window_value,

    output reg [11:0] levels
);

  `include "dm_defs.vh"

  localparam TAPS = 6;
  localparam TAP_VE = 0;
  localparam TAP_E = 1;
  localparam TAP_P = 2;
  localparam TAP_L = 3;
  localparam TAP_VL = 4;
  localparam TAP_DATA = 5;

  function [1:0] mod3;
    input [11:0] value;
    reg [4:0] digits;
    reg [2:0] folded;
    begin
      digits = {3'd0, value[1:0]} + {3'd0, value[3:2]} + {3'd0, value[5:4]} +
          {3'd0, value[7:6]} + {3'd0, value[9:8]} + {3'd0, value[11:10]};
      folded = {1'b0, digits[1:0]} + {1'b0, digits[3:2]} + {2'd0, digits[4]};
      case (folded)
        3'd0, 3'd3, 3'd6: mod3 = 2'd0;
        3'd1, 3'd4, 3'd7: mod3 = 2'd1;
        default: mod3 = 2'd2;
      endcase
    end
  endfunction

  // floor(12 u / 2^32) is odd exactly when bit 30 of 3 u is set
  function boc6_odd;
    input [30:0] fraction;
    reg [29:0] low_unused;
    begin
      {boc6_odd, low_unused} = fraction + {fraction[29:0], 1'b0};
    end
  endfunction

  // level as {negative, magnitude 4}
  function [1:0] level;
    input [1:0] replica;
    input chip_sign;
    input boc_sign;
    input boc6_sign;
    begin
      case (replica)
        `DM_REPLICA_BPSK: level = {chip_sign, 1'b1};
        `DM_REPLICA_BOC11: level = {chip_sign ^ boc_sign, 1'b1};
        `DM_REPLICA_CBOC_PLUS: level = {chip_sign ^ boc_sign, boc_sign == boc6_sign};
        default: level = {chip_sign ^ boc_sign, boc_sign != boc6_sign};
      endcase
    end
  endfunction

  // tap fractions
  wire [31:0] early_offset = {early_spacing, 16'd0};
  wire [31:0] very_offset = {very_spacing, 16'd0};
  wire [32:0] very_early_sum = {1'b0, phase_frac} + {1'b0, very_offset};
  wire [32:0] early_sum = {1'b0, phase_frac} + {1'b0, early_offset};
  wire [32:0] late_difference = {1'b0, phase_frac} - {1'b0, early_offset};
  wire [32:0] very_late_difference = {1'b0, phase_frac} - {1'b0, very_offset};

  reg [2:0] tap_channel_reg;
  reg [1:0] tap_pilot_replica_reg;
  reg [1:0] tap_data_replica_reg;
  reg [31:0] tap_frac_reg[0:TAP_VL];
  reg [TAP_VL:0] tap_step_reg;

  always @(posedge clk) begin
    tap_channel_reg <= phase_channel;
    tap_pilot_replica_reg <= pilot_replica;
    tap_data_replica_reg <= data_replica;
    tap_frac_reg[TAP_VE] <= very_early_sum[31:0];
    tap_frac_reg[TAP_E] <= early_sum[31:0];
    tap_frac_reg[TAP_P] <= phase_frac;
    tap_frac_reg[TAP_L] <= late_difference[31:0];
    tap_frac_reg[TAP_VL] <= very_late_difference[31:0];
    tap_step_reg <= {
      very_late_difference[32], late_difference[32], 1'b0, early_sum[32], very_early_sum[32]
    };
  end

  // subcarrier signs and tap chips
  wire [1:0] entry = mod3(phase_chip);
  wire [1:0] entry_up = (entry == 2'd2) ? 2'd0 : entry + 2'd1;
  wire [1:0] entry_down = (entry == 2'd0) ? 2'd2 : entry - 2'd1;

  reg [2:0] sign_channel_reg;
  reg [1:0] sign_pilot_replica_reg;
  reg [1:0] sign_data_replica_reg;
  reg [TAP_VL:0] boc_negative_reg;
  reg [TAP_VL:0] boc6_negative_reg;
  reg [1:0] sign_entry_reg[0:TAPS-1];

  genvar g;
  generate
    for (g = 0; g <= TAP_VL; g = g + 1) begin : g_sign
      always @(posedge clk) begin
        boc_negative_reg[g]  <= tap_frac_reg[g][31];
        boc6_negative_reg[g] <= boc6_odd(tap_frac_reg[g][30:0]);
      end
    end
  endgenerate

  always @(posedge clk) begin
    sign_channel_reg <= tap_channel_reg;
    sign_pilot_replica_reg <= tap_pilot_replica_reg;
    sign_data_replica_reg <= tap_data_replica_reg;
    sign_entry_reg[TAP_VE] <= tap_step_reg[TAP_VE] ? entry_up : entry;
    sign_entry_reg[TAP_E] <= tap_step_reg[TAP_E] ? entry_up : entry;
    sign_entry_reg[TAP_P] <= entry;
    sign_entry_reg[TAP_L] <= tap_step_reg[TAP_L] ? entry_down : entry;
    sign_entry_reg[TAP_VL] <= tap_step_reg[TAP_VL] ? entry_down : entry;
    sign_entry_reg[TAP_DATA] <= entry;
  end

  // window read happens one stage later, after the window update of this turn
  reg [2:0] read_channel_reg;
  reg [1:0] read_pilot_replica_reg;
  reg [1:0] read_data_replica_reg;
  reg [TAP_VL:0] read_boc_negative_reg;
  reg [TAP_VL:0] read_boc6_negative_reg;
  reg [1:0] read_entry_reg[0:TAPS-1];
  integer t;

  always @(posedge clk) begin
    read_channel_reg <= sign_channel_reg;
    read_pilot_replica_reg <= sign_pilot_replica_reg;
    read_data_replica_reg <= sign_data_replica_reg;
    read_boc_negative_reg <= boc_negative_reg;
    read_boc6_negative_reg <= boc6_negative_reg;
    for (t = 0; t < TAPS; t = t + 1) begin
      read_entry_reg[t] <= sign_entry_reg[t];
    end
  end

  // chip values and levels
  wire [5:0] channel_window = window_value[read_channel_reg*6+:6];
  reg [TAPS-1:0] chip_negative;
  reg [2:0] code_window;

  always @(*) begin
    for (t = 0; t < TAPS; t = t + 1) begin
      code_window = (t == TAP_DATA) ? channel_window[5:3] : channel_window[2:0];
      case (read_entry_reg[t])
        2'd0: chip_negative[t] = code_window[0];
        2'd1: chip_negative[t] = code_window[1];
        default: chip_negative[t] = code_window[2];
      endcase
    end
  end

  always @(posedge clk) begin
    levels[1:0] <= level(
        read_pilot_replica_reg,
        chip_negative[TAP_VE],
        read_boc_negative_reg[TAP_VE],
        read_boc6_negative_reg[TAP_VE]
    );
    levels[3:2] <= level(
        read_pilot_replica_reg,
        chip_negative[TAP_E],
        read_boc_negative_reg[TAP_E],
        read_boc6_negative_reg[TAP_E]
    );
    levels[5:4] <= level(
        read_pilot_replica_reg,
        chip_negative[TAP_P],
        read_boc_negative_reg[TAP_P],
        read_boc6_negative_reg[TAP_P]
    );
    levels[7:6] <= level(
        read_pilot_replica_reg,
        chip_negative[TAP_L],
        read_boc_negative_reg[TAP_L],
        read_boc6_negative_reg[TAP_L]
    );
    levels[9:8] <= level(
        read_pilot_replica_reg,
        chip_negative[TAP_VL],
        read_boc_negative_reg[TAP_VL],
        read_boc6_negative_reg[TAP_VL]
    );
    levels[11:10] <= level(
        read_data_replica_reg,
        chip_negative[TAP_DATA],
        read_boc_negative_reg[TAP_P],
        read_boc6_negative_reg[TAP_P]
    );
  end

endmodule
