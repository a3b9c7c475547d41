module dm_sync_beat (
    input             clk,
    input      [ 6:0] stage,
    input      [31:0] pilot_i,
    input      [31:0] pilot_q,
    input      [31:0] data_i,
    input      [ 4:0] epoch,
    input      [ 7:0] slews,
    input             short_jump,
    input             phase_lock,
    input      [ 4:0] shift,
    input      [24:0] hist,
    input      [ 4:0] fill,
    input      [ 4:0] last_epoch,
    input             last_valid,
    input      [ 7:0] last_slews,
    input      [ 4:0] offset,
    input      [31:0] acc,
    input      [31:0] power_before,
    input             data_pol,
    output reg [24:0] hist_new_reg,
    output reg [ 4:0] fill_new_reg,
    output reg        cont_reg,
    output reg        slewed_reg,
    output reg        expected_reg,
    output reg [ 4:0] phase_reg,
    output reg [ 7:0] symbol_reg,
    output reg [31:0] acc_new_reg,
    output reg        fell_reg,
    output reg [31:0] chips_reg
);

  localparam CHIPS = 25;

  function [4:0] next_epoch;
    input [4:0] value;
    begin
      next_epoch = (value == CHIPS - 1) ? 5'd0 : value + 5'd1;
    end
  endfunction

  // magnitudes and data sign
  wire [31:0] abs_i = pilot_i[31] ? 32'd0 - pilot_i : pilot_i;
  wire [31:0] abs_q = pilot_q[31] ? 32'd0 - pilot_q : pilot_q;
  reg  [27:0] abs_i_reg;
  reg  [27:0] abs_q_reg;
  reg  [32:0] data_signed_reg;

  always @(posedge clk) begin
    if (stage[0]) begin
      abs_i_reg <= abs_i[31:4];
      abs_q_reg <= abs_q[31:4];
    end
    if (stage[1]) begin
      data_signed_reg <= data_pol ? 33'd0 - {data_i[31], data_i} : {data_i[31], data_i};
    end
  end

  // history, continuity and the slew check
  wire sign = pilot_i[31];
  wire cont = last_valid && epoch == next_epoch(last_epoch);
  wire slewed = last_valid && slews != last_slews;
  // the half chip left after a -0.5 chip jump lies in the code period before the slew's
  wire [5:0] expected_sum = {1'b0, last_epoch} + {1'b0, offset} + {5'd0, !short_jump};
  wire [4:0] expected_epoch = (expected_sum >= CHIPS) ? expected_sum[4:0] - CHIPS[4:0] :
      expected_sum[4:0];

  reg [31:0] power_reg;
  reg signed [5:0] d_signed_reg;

  always @(posedge clk) begin
    if (stage[1]) begin
      hist_new_reg <= phase_lock ? {sign, hist[24:1]} : hist;
      if (!phase_lock) begin
        fill_new_reg <= 5'd0;
      end else if (cont) begin
        fill_new_reg <= (fill == CHIPS) ? fill : fill + 5'd1;
      end else begin
        fill_new_reg <= 5'd1;
      end
      cont_reg <= cont;
      slewed_reg <= slewed;
      expected_reg <= last_valid && epoch == expected_epoch;
      phase_reg <= next_epoch(epoch);
      power_reg <= {4'd0, abs_i_reg} + {4'd0, abs_q_reg};
      d_signed_reg <= (offset > 5'd12) ? $signed({1'b0, offset}) - 6'sd25 : $signed({1'b0, offset});
    end
  end

  // soft symbol
  wire signed [32:0] data_shifted = $signed(data_signed_reg) >>> shift;

  always @(posedge clk) begin
    if (stage[2]) begin
      if (data_shifted > 33'sd127) begin
        symbol_reg <= 8'd127;
      end else if (data_shifted < -33'sd127) begin
        symbol_reg <= 8'h81;
      end else begin
        symbol_reg <= data_shifted[7:0];
      end
    end
  end

  // step power and slew chips
  // The power sum and its scaled copy are added in 16-bit halves over two
  // stages each, because a whole 32-bit sum after the state RAM read missed
  // 450 MHz.
  reg  [16:0] acc_low_reg;
  reg  [16:0] scaled_low_reg;
  reg  [32:0] acc_scaled_reg;
  wire [32:0] scaled_a = {1'b0, acc_new_reg};
  wire [32:0] scaled_b = {2'b00, acc_new_reg[31:1]};

  always @(posedge clk) begin
    if (stage[2]) begin
      acc_low_reg <= {1'b0, acc[15:0]} + {1'b0, power_reg[15:0]};
      chips_reg <= $unsigned(
          {{26{d_signed_reg[5]}}, d_signed_reg} <<< 12
      ) - $unsigned(
          {{26{d_signed_reg[5]}}, d_signed_reg} <<< 2
      );
    end
    if (stage[3]) begin
      acc_new_reg <= {acc[31:16] + power_reg[31:16] + {15'd0, acc_low_reg[16]}, acc_low_reg[15:0]};
    end
    if (stage[4]) begin
      scaled_low_reg <= {1'b0, scaled_a[15:0]} + {1'b0, scaled_b[15:0]};
    end
    if (stage[5]) begin
      acc_scaled_reg <= {
        scaled_a[32:16] + scaled_b[32:16] + {16'd0, scaled_low_reg[16]}, scaled_low_reg[15:0]
      };
    end
    if (stage[6]) begin
      fell_reg <= acc_scaled_reg < {1'b0, power_before};
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = &{1'b0, abs_i[3:0], abs_q[3:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
