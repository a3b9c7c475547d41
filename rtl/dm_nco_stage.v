module dm_nco_stage #(
    parameter ENGINE = 0
) (
    input clk,
    input rst_n,

    input        commit,
    input [63:0] far,

    input        tag_live,
    input        cmd_valid,
    input [ 4:0] cmd_channel,
    input [ 2:0] cmd_op,
    input [63:0] cmd_start_index,
    input [64:0] cmd_code_phase,
    input [31:0] cmd_carr_phase,
    input [31:0] cmd_code_rate,
    input [31:0] cmd_carr_rate,
    input [63:0] cmd_slew,
    input [63:0] cmd_mode,

    output         refused,
    output         run_refused,
    output         accept_valid,
    output         accept_start,
    output [  2:0] arrive_channel,
    output [  7:0] batch_start,
    output [  7:0] batch_stop,
    output [  7:0] batch_stop_old,
    output [  7:0] batch_mode,
    output [  7:0] batch_mode_old,
    output [  7:0] batch_slew,
    output [  7:0] batch_slew_old,
    output [511:0] batch_start_index_flat,
    output [519:0] batch_phase_flat,
    output [255:0] batch_carr_flat,
    output [255:0] batch_code_rate_flat,
    output [255:0] batch_carr_rate_flat,
    output [415:0] batch_start_mode_flat,
    output [415:0] batch_mode_value_flat,
    output [511:0] batch_slew_value_flat
);

  `include "dm_defs.vh"

  localparam CHANNELS = 8;
  localparam MODE_W = 52;
  localparam [15:0] HALF_CHIP = `DM_HALF_CHIP_SPACING;
  localparam [1:0] ENGINE_ID = ENGINE;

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

  function [15:0] clamp_spacing;
    input [15:0] spacing;
    begin
      clamp_spacing = (spacing > HALF_CHIP) ? HALF_CHIP : spacing;
    end
  endfunction

  // staged commands of the current sample
  reg [CHANNELS-1:0] staged_start_reg;
  reg [CHANNELS-1:0] staged_stop_reg;
  reg [CHANNELS-1:0] staged_stop_old_reg;
  reg [CHANNELS-1:0] staged_mode_reg;
  reg [CHANNELS-1:0] staged_mode_old_reg;
  reg [CHANNELS-1:0] staged_slew_reg;
  reg [CHANNELS-1:0] staged_slew_old_reg;
  reg [63:0] staged_start_index_reg[0:CHANNELS-1];
  reg [64:0] staged_phase_reg[0:CHANNELS-1];
  reg [31:0] staged_carr_reg[0:CHANNELS-1];
  reg [31:0] staged_code_rate_reg[0:CHANNELS-1];
  reg [31:0] staged_carr_rate_reg[0:CHANNELS-1];
  reg [MODE_W-1:0] staged_start_mode_reg[0:CHANNELS-1];
  reg [MODE_W-1:0] staged_mode_value_reg[0:CHANNELS-1];
  reg [63:0] staged_slew_value_reg[0:CHANNELS-1];

  // command arrival
  // bits 63:52 of the mode word are reserved
  wire [11:0] mode_reserved_unused = cmd_mode[63:52];
  wire command_here = cmd_valid && (cmd_channel[4:3] == ENGINE_ID);
  assign arrive_channel = cmd_channel[2:0];
  wire [2:0] start_late_halves = split_compare(cmd_start_index, far);
  wire start_late = !reached(start_late_halves);
  wire arrive_start = command_here && (cmd_op == `DM_CMD_START);
  wire arrive_stop = command_here && (cmd_op == `DM_CMD_STOP);
  wire arrive_slew = command_here && (cmd_op == `DM_CMD_SLEW);
  wire arrive_mode = command_here && (cmd_op == `DM_CMD_MODE);
  wire arrive_run = arrive_stop || (arrive_start && !start_late);
  assign refused = arrive_start && start_late;
  assign run_refused = arrive_run && tag_live;
  assign accept_valid = arrive_run && !tag_live;
  assign accept_start = arrive_start;
  wire [MODE_W-1:0] arrive_mode_value = {
    clamp_spacing(cmd_mode[`DM_MODE_VE_SPACING]),
    clamp_spacing(cmd_mode[`DM_MODE_E_SPACING]),
    cmd_mode[19:0]
  };

  // staging, with this cycle's arrival merged in arrival order
  wire [63:0] batch_start_index[0:CHANNELS-1];
  wire [64:0] batch_phase[0:CHANNELS-1];
  wire [31:0] batch_carr[0:CHANNELS-1];
  wire [31:0] batch_code_rate[0:CHANNELS-1];
  wire [31:0] batch_carr_rate[0:CHANNELS-1];
  wire [MODE_W-1:0] batch_start_mode[0:CHANNELS-1];
  wire [MODE_W-1:0] batch_mode_value[0:CHANNELS-1];
  wire [63:0] batch_slew_value[0:CHANNELS-1];

  genvar g;
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_batch
      wire hit = arrive_channel == g[2:0];
      wire hit_start = hit && arrive_start && !start_late && !tag_live;
      wire hit_stop = hit && arrive_stop && !tag_live;
      wire hit_mode = hit && arrive_mode;
      wire hit_slew = hit && arrive_slew;

      assign batch_start[g] = staged_start_reg[g] || hit_start;
      assign batch_stop[g] = staged_stop_reg[g] || hit_stop;
      assign batch_stop_old[g] = hit_start || (!hit_stop && staged_stop_old_reg[g]);
      assign batch_mode[g] = staged_mode_reg[g] || hit_mode;
      assign batch_mode_old[g] = hit_start || (!hit_mode && staged_mode_old_reg[g]);
      assign batch_slew[g] = staged_slew_reg[g] || hit_slew;
      assign batch_slew_old[g] = hit_start || (!hit_slew && staged_slew_old_reg[g]);
      assign batch_start_index[g] = hit_start ? cmd_start_index : staged_start_index_reg[g];
      assign batch_phase[g] = hit_start ? cmd_code_phase : staged_phase_reg[g];
      assign batch_carr[g] = hit_start ? cmd_carr_phase : staged_carr_reg[g];
      assign batch_code_rate[g] = hit_start ? cmd_code_rate : staged_code_rate_reg[g];
      assign batch_carr_rate[g] = hit_start ? cmd_carr_rate : staged_carr_rate_reg[g];
      assign batch_start_mode[g] = hit_start ? arrive_mode_value : staged_start_mode_reg[g];
      assign batch_mode_value[g] = hit_mode ? arrive_mode_value : staged_mode_value_reg[g];
      assign batch_slew_value[g] = hit_slew ? cmd_slew : staged_slew_value_reg[g];

      always @(posedge clk) begin
        if (!rst_n || commit) begin
          staged_start_reg[g] <= 1'b0;
          staged_stop_reg[g]  <= 1'b0;
          staged_mode_reg[g]  <= 1'b0;
          staged_slew_reg[g]  <= 1'b0;
        end else begin
          staged_start_reg[g] <= batch_start[g];
          staged_stop_reg[g]  <= batch_stop[g];
          staged_mode_reg[g]  <= batch_mode[g];
          staged_slew_reg[g]  <= batch_slew[g];
        end
      end

      always @(posedge clk) begin
        staged_stop_old_reg[g] <= batch_stop_old[g];
        staged_mode_old_reg[g] <= batch_mode_old[g];
        staged_slew_old_reg[g] <= batch_slew_old[g];
        if (hit_start) begin
          staged_start_index_reg[g] <= cmd_start_index;
          staged_phase_reg[g] <= cmd_code_phase;
          staged_carr_reg[g] <= cmd_carr_phase;
          staged_code_rate_reg[g] <= cmd_code_rate;
          staged_carr_rate_reg[g] <= cmd_carr_rate;
          staged_start_mode_reg[g] <= arrive_mode_value;
        end
        if (hit_mode) begin
          staged_mode_value_reg[g] <= arrive_mode_value;
        end
        if (hit_slew) begin
          staged_slew_value_reg[g] <= cmd_slew;
        end
      end
    end
  endgenerate

  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_flat
      assign batch_start_index_flat[g*64+:64] = batch_start_index[g];
      assign batch_phase_flat[g*65+:65] = batch_phase[g];
      assign batch_carr_flat[g*32+:32] = batch_carr[g];
      assign batch_code_rate_flat[g*32+:32] = batch_code_rate[g];
      assign batch_carr_rate_flat[g*32+:32] = batch_carr_rate[g];
      assign batch_start_mode_flat[g*MODE_W+:MODE_W] = batch_start_mode[g];
      assign batch_mode_value_flat[g*MODE_W+:MODE_W] = batch_mode_value[g];
      assign batch_slew_value_flat[g*64+:64] = batch_slew_value[g];
    end
  endgenerate

endmodule
