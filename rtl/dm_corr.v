module dm_corr #(
    parameter ENGINE = 0
) (
    input clk,
    input rst_n,

    input         nco_valid,
    input [  2:0] nco_channel,
    input         nco_integrate,
    input         nco_restart,
    input         nco_dump,
    input [  5:0] nco_i,
    input [  5:0] nco_q,
    input [  5:0] nco_carr_index,
    input [ 11:0] nco_levels,
    input [238:0] nco_header,

    output         dump_valid,
    output [  4:0] dump_channel,
    output [383:0] dump_sums,
    output [ 63:0] dump_first_index,
    output [ 17:0] dump_length,
    output [ 43:0] dump_code_phase,
    output [  4:0] dump_epoch,
    output [ 15:0] dump_second,
    output [  7:0] dump_jumps,
    output [  7:0] dump_slews,
    output [ 31:0] dump_code_rate,
    output [ 31:0] dump_carr_rate,
    output [  7:0] dump_flags,
    output [  3:0] dump_run
);

  `include "dm_defs.vh"

  localparam TAPS = 6;
  localparam PRODUCT_W = 16;

  // round(31 cos(2 pi (k + 0.5) / 64)) and round(31 sin(2 pi (k + 0.5) / 64))
  function [11:0] carrier_table;
    input [5:0] index;
    begin
      case (index)
        6'd0: carrier_table = {6'sd31, 6'sd2};
        6'd1: carrier_table = {6'sd31, 6'sd5};
        6'd2: carrier_table = {6'sd30, 6'sd8};
        6'd3: carrier_table = {6'sd29, 6'sd10};
        6'd4: carrier_table = {6'sd28, 6'sd13};
        6'd5: carrier_table = {6'sd27, 6'sd16};
        6'd6: carrier_table = {6'sd25, 6'sd18};
        6'd7: carrier_table = {6'sd23, 6'sd21};
        6'd8: carrier_table = {6'sd21, 6'sd23};
        6'd9: carrier_table = {6'sd18, 6'sd25};
        6'd10: carrier_table = {6'sd16, 6'sd27};
        6'd11: carrier_table = {6'sd13, 6'sd28};
        6'd12: carrier_table = {6'sd10, 6'sd29};
        6'd13: carrier_table = {6'sd8, 6'sd30};
        6'd14: carrier_table = {6'sd5, 6'sd31};
        6'd15: carrier_table = {6'sd2, 6'sd31};
        6'd16: carrier_table = {-6'sd2, 6'sd31};
        6'd17: carrier_table = {-6'sd5, 6'sd31};
        6'd18: carrier_table = {-6'sd8, 6'sd30};
        6'd19: carrier_table = {-6'sd10, 6'sd29};
        6'd20: carrier_table = {-6'sd13, 6'sd28};
        6'd21: carrier_table = {-6'sd16, 6'sd27};
        6'd22: carrier_table = {-6'sd18, 6'sd25};
        6'd23: carrier_table = {-6'sd21, 6'sd23};
        6'd24: carrier_table = {-6'sd23, 6'sd21};
        6'd25: carrier_table = {-6'sd25, 6'sd18};
        6'd26: carrier_table = {-6'sd27, 6'sd16};
        6'd27: carrier_table = {-6'sd28, 6'sd13};
        6'd28: carrier_table = {-6'sd29, 6'sd10};
        6'd29: carrier_table = {-6'sd30, 6'sd8};
        6'd30: carrier_table = {-6'sd31, 6'sd5};
        6'd31: carrier_table = {-6'sd31, 6'sd2};
        6'd32: carrier_table = {-6'sd31, -6'sd2};
        6'd33: carrier_table = {-6'sd31, -6'sd5};
        6'd34: carrier_table = {-6'sd30, -6'sd8};
        6'd35: carrier_table = {-6'sd29, -6'sd10};
        6'd36: carrier_table = {-6'sd28, -6'sd13};
        6'd37: carrier_table = {-6'sd27, -6'sd16};
        6'd38: carrier_table = {-6'sd25, -6'sd18};
        6'd39: carrier_table = {-6'sd23, -6'sd21};
        6'd40: carrier_table = {-6'sd21, -6'sd23};
        6'd41: carrier_table = {-6'sd18, -6'sd25};
        6'd42: carrier_table = {-6'sd16, -6'sd27};
        6'd43: carrier_table = {-6'sd13, -6'sd28};
        6'd44: carrier_table = {-6'sd10, -6'sd29};
        6'd45: carrier_table = {-6'sd8, -6'sd30};
        6'd46: carrier_table = {-6'sd5, -6'sd31};
        6'd47: carrier_table = {-6'sd2, -6'sd31};
        6'd48: carrier_table = {6'sd2, -6'sd31};
        6'd49: carrier_table = {6'sd5, -6'sd31};
        6'd50: carrier_table = {6'sd8, -6'sd30};
        6'd51: carrier_table = {6'sd10, -6'sd29};
        6'd52: carrier_table = {6'sd13, -6'sd28};
        6'd53: carrier_table = {6'sd16, -6'sd27};
        6'd54: carrier_table = {6'sd18, -6'sd25};
        6'd55: carrier_table = {6'sd21, -6'sd23};
        6'd56: carrier_table = {6'sd23, -6'sd21};
        6'd57: carrier_table = {6'sd25, -6'sd18};
        6'd58: carrier_table = {6'sd27, -6'sd16};
        6'd59: carrier_table = {6'sd28, -6'sd13};
        6'd60: carrier_table = {6'sd29, -6'sd10};
        6'd61: carrier_table = {6'sd30, -6'sd8};
        6'd62: carrier_table = {6'sd31, -6'sd5};
        6'd63: carrier_table = {6'sd31, -6'sd2};
        default: carrier_table = 12'd0;
      endcase
    end
  endfunction

  // A: table and the four wipe-off products
  wire [11:0] carrier = carrier_table(nco_carr_index);
  wire signed [5:0] cosine = carrier[11:6];
  wire signed [5:0] sine = carrier[5:0];
  wire signed [5:0] sample_i = nco_i;
  wire signed [5:0] sample_q = nco_q;

  reg b_valid_reg;
  reg [2:0] b_channel_reg;
  reg b_restart_reg;
  reg [11:0] b_levels_reg;
  reg signed [11:0] i_cos_reg;
  reg signed [11:0] q_sin_reg;
  reg signed [11:0] q_cos_reg;
  reg signed [11:0] i_sin_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= nco_valid && nco_integrate;
    end
  end

  always @(posedge clk) begin
    b_channel_reg <= nco_channel;
    b_restart_reg <= nco_restart;
    b_levels_reg <= nco_levels;
    i_cos_reg <= sample_i * cosine;
    q_sin_reg <= sample_q * sine;
    q_cos_reg <= sample_q * cosine;
    i_sin_reg <= sample_i * sine;
  end

  // B: wiped components
  reg c_valid_reg;
  reg [2:0] c_channel_reg;
  reg c_restart_reg;
  reg [11:0] c_levels_reg;
  reg signed [12:0] wiped_i_reg;
  reg signed [12:0] wiped_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
  end

  always @(posedge clk) begin
    c_channel_reg <= b_channel_reg;
    c_restart_reg <= b_restart_reg;
    c_levels_reg  <= b_levels_reg;
    wiped_i_reg   <= {i_cos_reg[11], i_cos_reg} + {q_sin_reg[11], q_sin_reg};
    wiped_q_reg   <= {q_cos_reg[11], q_cos_reg} - {i_sin_reg[11], i_sin_reg};
  end

  // C: tap products, VE I first
  function [PRODUCT_W-1:0] scale;
    input [12:0] value;
    input [1:0] tap_level;
    reg [PRODUCT_W-1:0] magnitude;
    begin
      magnitude = tap_level[0] ? {{1{value[12]}}, value, 2'b00} : {{2{value[12]}}, value, 1'b0};
      scale = tap_level[1] ? -magnitude : magnitude;
    end
  endfunction

  reg acc_valid_reg;
  reg [2:0] acc_channel_reg;
  reg acc_restart_reg;
  reg [TAPS*2*PRODUCT_W-1:0] acc_products_reg;
  integer t;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_valid_reg <= 1'b0;
    end else begin
      acc_valid_reg <= c_valid_reg;
    end
  end

  always @(posedge clk) begin
    acc_channel_reg <= c_channel_reg;
    acc_restart_reg <= c_restart_reg;
    for (t = 0; t < TAPS; t = t + 1) begin
      acc_products_reg[(2*t)*PRODUCT_W+:PRODUCT_W]   <= scale(wiped_i_reg, c_levels_reg[t*2+:2]);
      acc_products_reg[(2*t+1)*PRODUCT_W+:PRODUCT_W] <= scale(wiped_q_reg, c_levels_reg[t*2+:2]);
    end
  end

  dm_corr_acc #(
      .ENGINE(ENGINE)
  ) u_acc (
      .clk             (clk),
      .rst_n           (rst_n),
      .dump_request    (nco_valid && nco_dump),
      .dump_slot       (nco_channel),
      .dump_header     (nco_header),
      .acc_valid       (acc_valid_reg),
      .acc_channel     (acc_channel_reg),
      .acc_restart     (acc_restart_reg),
      .acc_products    (acc_products_reg),
      .dump_valid      (dump_valid),
      .dump_channel    (dump_channel),
      .dump_sums       (dump_sums),
      .dump_first_index(dump_first_index),
      .dump_length     (dump_length),
      .dump_code_phase (dump_code_phase),
      .dump_epoch      (dump_epoch),
      .dump_second     (dump_second),
      .dump_jumps      (dump_jumps),
      .dump_slews      (dump_slews),
      .dump_code_rate  (dump_code_rate),
      .dump_carr_rate  (dump_carr_rate),
      .dump_flags      (dump_flags),
      .dump_run        (dump_run)
  );

endmodule
