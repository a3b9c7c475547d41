module dm_ifm_blank (
    input             clk,
    input             rst_n,
    input             clear,
    input             first,
    input             run,
    input      [ 2:0] slot,
    input      [ 5:0] in_i,
    input      [ 5:0] in_q,
    input             agc_window_event,
    input      [ 4:0] agc_window,
    input      [ 1:0] mode,
    input      [11:0] threshold,
    input      [ 7:0] mult,
    input      [ 3:0] mean_shift,
    input      [ 9:0] pre,
    input      [ 9:0] post,
    input      [ 7:0] overload_set,
    input      [ 7:0] overload_clear,
    input      [ 7:0] overload_hold,
    output reg        hot,
    output reg        hot_overload,
    output reg        exclude,
    output reg        overload,
    input             stage_valid,
    input             tap,
    input      [ 9:0] stage_pre,
    input      [ 9:0] stage_post,
    output reg        blanked
);

  `include "dm_ifm_defs.vh"

  localparam POWER_W = `DM_IFM_POWER_W;
  localparam MEAN_W = `DM_IFM_MEAN_W;
  localparam MEAN_FRAC = 16;
  localparam LIMIT_W = 16;
  localparam COUNT_W = 22;
  localparam WINDOW_W = 11;
  localparam [4:0] AGC_WINDOW_MIN = 5'd4;
  localparam [4:0] AGC_WINDOW_MAX = 5'd20;

  // power and threshold
  reg [POWER_W-2:0] square_i_reg;
  reg [POWER_W-2:0] square_q_reg;
  reg [LIMIT_W-1:0] scaled_reg;
  reg [POWER_W-1:0] power_reg;
  reg [LIMIT_W-1:0] limit_reg;
  reg hot_raw_reg;

  // windows at the input
  reg [WINDOW_W-1:0] post_count_reg;
  reg [WINDOW_W-1:0] would_count_reg;

  // running mean
  reg [MEAN_W-1:0] mean_reg;
  reg signed [MEAN_W:0] mean_diff_reg;
  reg [MEAN_W-1:0] mean_step_reg;
  reg mean_take_reg;

  // overload over the agc windows
  reg [COUNT_W-1:0] would_blanked_reg;
  reg window_closed_reg;
  reg [4:0] window_used_reg;
  reg over_set_reg;
  reg under_clear_reg;
  reg [7:0] clear_run_reg;

  // blank stage window
  reg [WINDOW_W-1:0] blank_count_reg;

  wire signed [5:0] sample_i = in_i;
  wire signed [5:0] sample_q = in_q;
  wire blanker_on = (mode == `DM_IFM_BLANK_DIRECT) || (mode == `DM_IFM_BLANK_RELATIVE);
  wire [15:0] mean_high = mean_reg[MEAN_W-1:MEAN_W-16];
  // the relative limit drops the eight fractional bits of the product
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LIMIT_W+7:0] scaled = mean_high * mult;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LIMIT_W-1:0] relative_limit = scaled_reg;
  wire [LIMIT_W-1:0] direct_limit = {{(LIMIT_W - 12) {1'b0}}, threshold};
  wire effective_hot = hot_raw_reg && !overload;
  wire [WINDOW_W-1:0] post_window = {1'b0, post};
  wire [WINDOW_W-1:0] both_windows = {1'b0, pre} + {1'b0, post};
  wire [WINDOW_W-1:0] stage_windows = {1'b0, stage_pre} + {1'b0, stage_post};
  wire would_blank = hot_raw_reg || (would_count_reg != {WINDOW_W{1'b0}});
  wire [COUNT_W-1:0] would_next = would_blanked_reg + {{(COUNT_W - 1) {1'b0}}, would_blank};
  wire [29:0] blanked_scaled = {would_blanked_reg, 8'd0};
  wire [29:0] set_scaled = {22'd0, overload_set} << window_used_reg;
  wire [29:0] clear_scaled = {22'd0, overload_clear} << window_used_reg;
  wire [7:0] hold_used = (overload_hold == 8'd0) ? 8'd1 : overload_hold;
  wire [7:0] clear_run_next = under_clear_reg ? clear_run_reg + 8'd1 : 8'd0;
  wire [MEAN_W:0] power_scaled = {1'b0, power_reg, {MEAN_FRAC{1'b0}}};

  // the step is added modulo 2^28, which is exact because the new mean lies in
  // 0 to 2^27 even when the step itself is +2^27
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MEAN_W:0] mean_shifted = mean_diff_reg >>> mean_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  // power and threshold (slots 0 to 2)
  always @(posedge clk) begin
    if (first) begin
      square_i_reg <= sample_i * sample_i;
      square_q_reg <= sample_q * sample_q;
      scaled_reg   <= scaled[LIMIT_W+7:8];
    end
    if (run && slot == 3'd1) begin
      power_reg <= {1'b0, square_i_reg} + {1'b0, square_q_reg};
      if (mode == `DM_IFM_BLANK_RELATIVE && relative_limit > direct_limit) begin
        limit_reg <= relative_limit;
      end else begin
        limit_reg <= direct_limit;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      hot_raw_reg <= 1'b0;
    end else if (run && slot == 3'd2) begin
      hot_raw_reg <= blanker_on && ({{(LIMIT_W - POWER_W) {1'b0}}, power_reg} >= limit_reg);
    end
  end

  // effective hot flag, exclusion and would-be windows (slots 3 and 4)
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      hot <= 1'b0;
      hot_overload <= 1'b0;
      exclude <= 1'b0;
      post_count_reg <= {WINDOW_W{1'b0}};
      would_count_reg <= {WINDOW_W{1'b0}};
    end else begin
      if (run && slot == 3'd3) begin
        hot <= effective_hot;
        hot_overload <= overload;
        if (effective_hot) begin
          post_count_reg <= post_window;
        end else if (post_count_reg != {WINDOW_W{1'b0}}) begin
          post_count_reg <= post_count_reg - 1'b1;
        end
        if (hot_raw_reg) begin
          would_count_reg <= both_windows;
        end else if (would_count_reg != {WINDOW_W{1'b0}}) begin
          would_count_reg <= would_count_reg - 1'b1;
        end
      end
      if (run && slot == 3'd4) begin
        exclude <= (post_count_reg != {WINDOW_W{1'b0}});
      end
    end
  end

  // running mean (slots 3 to 5)
  always @(posedge clk) begin
    if (run && slot == 3'd3) begin
      mean_diff_reg <= $signed(power_scaled) - $signed({1'b0, mean_reg});
      mean_take_reg <= !exclude && !effective_hot;
    end
    if (run && slot == 3'd4) begin
      mean_step_reg <= mean_shifted[MEAN_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mean_reg <= {MEAN_W{1'b0}};
    end else if (run && slot == 3'd5 && mean_take_reg) begin
      mean_reg <= mean_reg + mean_step_reg;
    end
  end

  // overload (slots 0 to 5)
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      would_blanked_reg <= {COUNT_W{1'b0}};
      window_closed_reg <= 1'b0;
      window_used_reg <= AGC_WINDOW_MIN;
      over_set_reg <= 1'b0;
      under_clear_reg <= 1'b0;
      clear_run_reg <= 8'd0;
      overload <= 1'b0;
    end else begin
      if (first) begin
        window_closed_reg <= agc_window_event;
        if (agc_window < AGC_WINDOW_MIN) begin
          window_used_reg <= AGC_WINDOW_MIN;
        end else if (agc_window > AGC_WINDOW_MAX) begin
          window_used_reg <= AGC_WINDOW_MAX;
        end else begin
          window_used_reg <= agc_window;
        end
      end
      if (run && slot == 3'd3 && would_blanked_reg != {COUNT_W{1'b1}}) begin
        would_blanked_reg <= would_next;
      end
      if (run && slot == 3'd4) begin
        over_set_reg <= (overload_set != 8'd0) && (blanked_scaled > set_scaled);
        under_clear_reg <= (blanked_scaled < clear_scaled);
      end
      if (run && slot == 3'd5 && window_closed_reg) begin
        would_blanked_reg <= {COUNT_W{1'b0}};
        if (!overload) begin
          overload <= over_set_reg;
          clear_run_reg <= 8'd0;
        end else if (overload_set == 8'd0 || clear_run_next >= hold_used) begin
          overload <= 1'b0;
          clear_run_reg <= 8'd0;
        end else begin
          clear_run_reg <= clear_run_next;
        end
      end
    end
  end

  // blank stage (sample in the last line stage)
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      blank_count_reg <= {WINDOW_W{1'b0}};
      blanked <= 1'b0;
    end else if (run && slot == 3'd2) begin
      // the window also runs while the stage is still empty after an
      // alignment, so a hot sample within PRE of the first one blanks from it
      blanked <= stage_valid && (tap || (blank_count_reg != {WINDOW_W{1'b0}}));
      if (tap) begin
        blank_count_reg <= stage_windows;
      end else if (blank_count_reg != {WINDOW_W{1'b0}}) begin
        blank_count_reg <= blank_count_reg - 1'b1;
      end
    end
  end

endmodule
