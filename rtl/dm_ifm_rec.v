module dm_ifm_rec (
    input              clk,
    input              rst_n,
    input              step,
    input              latch,
    input              armed,
    input              bus_valid,
    input              bus_blanked,
    input              bus_overload,
    input              bus_detect1,
    input              bus_insert1,
    input              bus_detect2,
    input              bus_insert2,
    input      [  1:0] bus_source,
    input              bus_saturated,
    input      [ 11:0] bus_gain,
    input      [ 15:0] bus_freq1,
    input      [ 15:0] bus_ratio1,
    input      [ 15:0] bus_freq2,
    input      [ 15:0] bus_ratio2,
    input              prev_blanked,
    input              prev_overload,
    input              prev_detect1,
    input              prev_detect2,
    input      [  5:0] fe_agc_gain,
    input      [ 21:0] fe_agc_count,
    input      [  5:0] fe_dc_i,
    input      [  5:0] fe_dc_q,
    output reg [  6:0] rec_flags,
    output reg [383:0] rec_words
);

  // interval counts
  reg [31:0] blanked_reg;
  reg [31:0] windows_reg;
  reg [7:0] overload_starts_reg;
  reg [7:0] overload_ends_reg;
  reg [15:0] detects1_reg;
  reg [15:0] clears1_reg;
  reg [15:0] detects2_reg;
  reg [15:0] clears2_reg;
  reg [31:0] inserted1_reg;
  reg [31:0] inserted2_reg;
  reg [31:0] saturated_reg;

  wire count = step && bus_valid;
  wire add_blanked = count && bus_blanked;
  wire add_window = count && bus_blanked && !prev_blanked;
  wire add_overload_start = count && bus_overload && !prev_overload;
  wire add_overload_end = count && !bus_overload && prev_overload;
  wire add_detect1 = count && bus_detect1 && !prev_detect1;
  wire add_clear1 = count && !bus_detect1 && prev_detect1;
  wire add_detect2 = count && bus_detect2 && !prev_detect2;
  wire add_clear2 = count && !bus_detect2 && prev_detect2;
  wire add_insert1 = count && bus_insert1;
  wire add_insert2 = count && bus_insert2;
  wire add_saturated = count && bus_saturated;

  function [31:0] bump32;
    input [31:0] value;
    input restart;
    input add;
    begin
      if (restart) begin
        bump32 = {31'd0, add};
      end else if (add && value != 32'hFFFFFFFF) begin
        bump32 = value + 32'd1;
      end else begin
        bump32 = value;
      end
    end
  endfunction

  function [15:0] bump16;
    input [15:0] value;
    input restart;
    input add;
    begin
      if (restart) begin
        bump16 = {15'd0, add};
      end else if (add && value != 16'hFFFF) begin
        bump16 = value + 16'd1;
      end else begin
        bump16 = value;
      end
    end
  endfunction

  function [7:0] bump8;
    input [7:0] value;
    input restart;
    input add;
    begin
      if (restart) begin
        bump8 = {7'd0, add};
      end else if (add && value != 8'hFF) begin
        bump8 = value + 8'd1;
      end else begin
        bump8 = value;
      end
    end
  endfunction

  // counts over the bus samples of the interval
  always @(posedge clk) begin
    if (!rst_n || !armed) begin
      blanked_reg <= 32'd0;
      windows_reg <= 32'd0;
      overload_starts_reg <= 8'd0;
      overload_ends_reg <= 8'd0;
      detects1_reg <= 16'd0;
      clears1_reg <= 16'd0;
      detects2_reg <= 16'd0;
      clears2_reg <= 16'd0;
      inserted1_reg <= 32'd0;
      inserted2_reg <= 32'd0;
      saturated_reg <= 32'd0;
    end else begin
      blanked_reg <= bump32(blanked_reg, latch, add_blanked);
      windows_reg <= bump32(windows_reg, latch, add_window);
      overload_starts_reg <= bump8(overload_starts_reg, latch, add_overload_start);
      overload_ends_reg <= bump8(overload_ends_reg, latch, add_overload_end);
      detects1_reg <= bump16(detects1_reg, latch, add_detect1);
      clears1_reg <= bump16(clears1_reg, latch, add_clear1);
      detects2_reg <= bump16(detects2_reg, latch, add_detect2);
      clears2_reg <= bump16(clears2_reg, latch, add_clear2);
      inserted1_reg <= bump32(inserted1_reg, latch, add_insert1);
      inserted2_reg <= bump32(inserted2_reg, latch, add_insert2);
      saturated_reg <= bump32(saturated_reg, latch, add_saturated);
    end
  end

  // latched record
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_flags <= 7'd0;
      rec_words <= 384'd0;
    end else if (latch) begin
      rec_flags <= {bus_source, bus_insert2, bus_detect2, bus_insert1, bus_detect1, bus_overload};
      rec_words[63:0] <= {
        overload_ends_reg,
        overload_starts_reg,
        2'd0,
        fe_dc_q,
        2'd0,
        fe_dc_i,
        2'd0,
        fe_agc_count,
        2'd0,
        fe_agc_gain
      };
      rec_words[127:64] <= {windows_reg, blanked_reg};
      rec_words[191:128] <= {clears1_reg, detects1_reg, bus_ratio1, bus_freq1};
      rec_words[255:192] <= {clears2_reg, detects2_reg, bus_ratio2, bus_freq2};
      rec_words[319:256] <= {inserted2_reg, inserted1_reg};
      rec_words[383:320] <= {saturated_reg, 20'd0, bus_gain};
    end
  end

endmodule
