module dm_fe (
    input             clk,
    input             rst_n,
    input      [ 3:0] fe_i,
    input      [ 3:0] fe_q,
    output     [ 5:0] fe_agc_gain,
    input      [ 2:0] fe_phase,
    input             fe_realign,
    input             fe_dc_enable,
    input             fe_dc_freeze,
    input      [ 4:0] fe_dc_shift,
    input      [ 4:0] fe_agc_window,
    input      [ 3:0] fe_agc_threshold,
    input      [21:0] fe_agc_target,
    input      [21:0] fe_agc_hysteresis,
    input      [ 5:0] fe_agc_gain_min,
    input      [ 5:0] fe_agc_gain_max,
    input             fe_agc_freeze,
    input             fe_agc_manual,
    input      [ 5:0] fe_agc_manual_gain,
    input             fe_exclude,
    output reg        sample_valid,
    output     [ 5:0] sample_i,
    output     [ 5:0] sample_q,
    output reg [63:0] sample_index,
    output reg [ 2:0] slot,
    output            fe_aligned,
    output reg [ 2:0] fe_change_position,
    output     [21:0] fe_agc_count,
    output     [ 5:0] fe_dc_i,
    output     [ 5:0] fe_dc_q,
    output reg        fe_aligned_event,
    output            fe_agc_window_event
);

  `include "dm_defs.vh"

  localparam [1:0] STATE_MEASURE = 2'd0;
  localparam [1:0] STATE_DECIDE = 2'd1;
  localparam [1:0] STATE_ARM = 2'd2;
  localparam [1:0] STATE_RUN = 2'd3;

  localparam POSITIONS = `DM_SAMPLE_CYCLES;
  localparam [`DM_SLOT_W-1:0] LAST_POSITION = 3'd7;
  localparam COUNT_W = 9;
  localparam MEASURE_W = 12;
  localparam [MEASURE_W-1:0] MEASURE_FIRST = 12'd2;
  localparam [MEASURE_W-1:0] MEASURE_LAST = 12'd2049;
  localparam HALF_W = `DM_INDEX_W / 2;

  // input capture
  reg [7:0] in_reg;
  reg [7:0] prev_reg;

  // alignment
  reg [1:0] state_reg;
  reg [MEASURE_W-1:0] measure_reg;
  reg [`DM_SLOT_W-1:0] cycle_reg;
  reg [COUNT_W-1:0] transitions_reg[0:POSITIONS-1];
  reg [`DM_SLOT_W-1:0] scan_reg;
  reg [`DM_SLOT_W-1:0] best_position_reg;
  reg [COUNT_W-1:0] best_count_reg;
  reg [`DM_SLOT_W-1:0] capture_position_reg;

  // captured sample and its configuration
  reg [3:0] raw_i_reg;
  reg [3:0] raw_q_reg;
  reg start_reg;
  reg dc_enable_reg;
  reg dc_freeze_reg;
  reg [4:0] dc_shift_reg;
  reg [4:0] agc_window_reg;
  reg [3:0] agc_threshold_reg;
  reg [21:0] agc_target_reg;
  reg [21:0] agc_hysteresis_reg;
  reg [5:0] agc_gain_min_reg;
  reg [5:0] agc_gain_max_reg;
  reg agc_freeze_reg;

  // time base
  reg bus_active_reg;
  reg [HALF_W-1:0] next_low_reg;
  reg [HALF_W-1:0] next_high_reg;
  reg carry_reg;

  wire changed = (in_reg != prev_reg);
  wire [`DM_SLOT_W-1:0] changed_position = cycle_reg - 1'b1;
  wire capture = (state_reg == STATE_RUN) && (cycle_reg == capture_position_reg + 1'b1);
  wire [`DM_SLOT_W-1:0] scan_position = scan_reg;

  integer p;

  always @(posedge clk) begin
    in_reg   <= {fe_i, fe_q};
    prev_reg <= in_reg;
  end

  // change position search
  always @(posedge clk) begin
    if (!rst_n || fe_realign) begin
      state_reg <= STATE_MEASURE;
      measure_reg <= {MEASURE_W{1'b0}};
      cycle_reg <= {`DM_SLOT_W{1'b0}};
      scan_reg <= {`DM_SLOT_W{1'b0}};
      best_position_reg <= {`DM_SLOT_W{1'b0}};
      best_count_reg <= {COUNT_W{1'b0}};
      capture_position_reg <= {`DM_SLOT_W{1'b0}};
      fe_aligned_event <= 1'b0;
      for (p = 0; p < POSITIONS; p = p + 1) begin
        transitions_reg[p] <= {COUNT_W{1'b0}};
      end
    end else begin
      cycle_reg <= cycle_reg + 1'b1;
      fe_aligned_event <= 1'b0;
      case (state_reg)
        STATE_MEASURE: begin
          if (measure_reg >= MEASURE_FIRST && changed) begin
            transitions_reg[changed_position] <= transitions_reg[changed_position] + 1'b1;
          end
          measure_reg <= measure_reg + 1'b1;
          if (measure_reg == MEASURE_LAST) begin
            state_reg <= STATE_DECIDE;
          end
        end
        STATE_DECIDE: begin
          if (transitions_reg[scan_position] > best_count_reg) begin
            best_count_reg <= transitions_reg[scan_position];
            best_position_reg <= scan_position;
          end
          scan_reg <= scan_reg + 1'b1;
          if (scan_reg == LAST_POSITION) begin
            state_reg <= STATE_ARM;
          end
        end
        STATE_ARM: begin
          capture_position_reg <= best_position_reg + fe_phase;
          state_reg <= STATE_RUN;
          fe_aligned_event <= 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fe_change_position <= {`DM_SLOT_W{1'b0}};
    end else if (state_reg == STATE_ARM && !fe_realign) begin
      fe_change_position <= best_position_reg;
    end
  end

  // sample capture
  always @(posedge clk) begin
    if (!rst_n || fe_realign) begin
      start_reg <= 1'b0;
    end else begin
      start_reg <= capture;
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      raw_i_reg <= in_reg[7:4];
      raw_q_reg <= in_reg[3:0];
      dc_enable_reg <= fe_dc_enable;
      dc_freeze_reg <= fe_dc_freeze;
      dc_shift_reg <= fe_dc_shift;
      agc_window_reg <= fe_agc_window;
      agc_threshold_reg <= fe_agc_threshold;
      agc_target_reg <= fe_agc_target;
      agc_hysteresis_reg <= fe_agc_hysteresis;
      agc_gain_min_reg <= fe_agc_gain_min;
      agc_gain_max_reg <= fe_agc_gain_max;
      agc_freeze_reg <= fe_agc_freeze;
    end
  end

  // sample bus and time base
  always @(posedge clk) begin
    if (!rst_n || fe_realign) begin
      sample_valid <= 1'b0;
      slot <= {`DM_SLOT_W{1'b0}};
      sample_index <= {`DM_INDEX_W{1'b0}};
      bus_active_reg <= 1'b0;
      next_low_reg <= {HALF_W{1'b0}};
      next_high_reg <= {HALF_W{1'b0}};
      carry_reg <= 1'b0;
    end else begin
      sample_valid <= start_reg;
      if (start_reg) begin
        bus_active_reg <= 1'b1;
        slot <= {`DM_SLOT_W{1'b0}};
        sample_index <= {next_high_reg, next_low_reg};
      end else if (bus_active_reg) begin
        slot <= slot + 1'b1;
      end
      if (sample_valid) begin
        {carry_reg, next_low_reg} <= {1'b0, next_low_reg} + 1'b1;
      end
      if (bus_active_reg && slot == 3'd1) begin
        next_high_reg <= next_high_reg + {{(HALF_W - 1) {1'b0}}, carry_reg};
      end
    end
  end

  assign fe_aligned = (state_reg == STATE_RUN);

  // a sample in an open blanking window still leaves with the estimate
  // removed, but it neither moves the estimate nor counts in the AGC window
  wire dc_hold = dc_freeze_reg || fe_exclude;
  wire agc_take = start_reg && !fe_exclude;

  // dc removal
  dm_fe_dc u_dc_i (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (start_reg && !fe_realign),
      .x       (raw_i_reg),
      .enable  (dc_enable_reg),
      .freeze  (dc_hold),
      .shift   (dc_shift_reg),
      .y       (sample_i),
      .estimate(fe_dc_i)
  );

  dm_fe_dc u_dc_q (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (start_reg && !fe_realign),
      .x       (raw_q_reg),
      .enable  (dc_enable_reg),
      .freeze  (dc_hold),
      .shift   (dc_shift_reg),
      .y       (sample_q),
      .estimate(fe_dc_q)
  );

  // gain control
  dm_fe_agc u_agc (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (agc_take),
      .restart    (fe_realign),
      .x_i        (raw_i_reg),
      .x_q        (raw_q_reg),
      .window     (agc_window_reg),
      .threshold  (agc_threshold_reg),
      .target     (agc_target_reg),
      .hysteresis (agc_hysteresis_reg),
      .gain_min   (agc_gain_min_reg),
      .gain_max   (agc_gain_max_reg),
      .freeze     (agc_freeze_reg),
      .manual     (fe_agc_manual),
      .manual_gain(fe_agc_manual_gain),
      .gain       (fe_agc_gain),
      .count      (fe_agc_count),
      .window_done(fe_agc_window_event)
  );

endmodule
