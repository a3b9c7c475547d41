module dm_time_pps (
    input             clk,
    input             rst_n,
    input      [63:0] sample_index,
    input      [ 2:0] slot,
    input      [ 1:0] pps_mode,
    input      [95:0] pps_time,
    input             pps_arm,
    input      [31:0] pps_period,
    input      [31:0] pps_period_frac,
    input      [31:0] pps_width,
    input             queue_empty,
    output reg        pps,
    output reg        pps_armed,
    output reg        pps_fired,
    output reg        pps_skipped,
    output reg [31:0] pps_qerr,
    output reg [95:0] record_time,
    output reg [63:0] record_index,
    output reg [ 2:0] record_slot,
    output reg        lost_valid,
    output reg [15:0] lost_count
);

  localparam HALF_W = 32;
  localparam TOP_W = 3;
  localparam TIME_W = 96;
  localparam POSITION_W = 67;
  localparam ROUND_BIT = 28;
  localparam QERR_W = 32;
  localparam BACKLOG_W = 32;
  localparam LOST_W = 16;
  localparam STAGES = 4;
  localparam ADVANCE_STEPS = 4;
  localparam PIECE_W = 16;
  localparam PIECES = TIME_W / PIECE_W;

  localparam [1:0] MODE_FREE = 2'd1;
  localparam [1:0] MODE_STEERED = 2'd2;

  localparam [HALF_W-1:0] PERIOD_MIN = 32'd16;
  localparam [HALF_W-1:0] LEAD = 32'd16;
  localparam [HALF_W-1:0] COMPARE_AHEAD = 32'd5;
  localparam [BACKLOG_W-1:0] BACKLOG_MAX = {BACKLOG_W{1'b1}};
  localparam [LOST_W-1:0] LOST_MAX = {LOST_W{1'b1}};

  // command and series
  reg [1:0] mode_reg;
  reg [TIME_W-1:0] time_reg;
  reg series_reg;
  reg [HALF_W-1:0] period_int_reg;
  reg [HALF_W-1:0] period_frac_reg;
  reg [ADVANCE_STEPS-1:0] advance_reg;
  reg restart_wait_reg;

  // next series time
  reg [TIME_W-1:0] next_reg;
  reg [PIECES-1:0] next_step_reg;
  reg next_carry_reg;

  // skip reports of a series
  reg [BACKLOG_W-1:0] backlog_reg;
  reg [BACKLOG_W-1:0] backlog_up_reg;
  reg [BACKLOG_W-1:0] backlog_down_reg;
  reg [TIME_W-1:0] skip_time_reg;
  reg [PIECES-1:0] skip_step_reg;
  reg skip_carry_reg;

  // check pipeline
  reg [STAGES-1:0] stage_reg;
  reg [POSITION_W-1:0] reference_reg;
  reg [HALF_W-1:0] edge_low_reg;
  reg [HALF_W-1:0] edge_mid_reg;
  reg [TOP_W-1:0] edge_top_reg;
  reg edge_carry_reg;
  reg [HALF_W-1:0] target_low_reg;
  reg [HALF_W-1:0] target_mid_reg;
  reg [TOP_W-1:0] target_top_reg;
  reg target_carry_reg;
  reg [HALF_W-1:0] limit_low_reg;
  reg [HALF_W-1:0] limit_mid_reg;
  reg [TOP_W-1:0] limit_top_reg;
  reg limit_carry_reg;
  reg borrow_reg;

  // compare and firing
  reg armed_reg;
  reg match_low_reg;
  reg match_high_reg;
  reg due_reg;
  reg current_reg;
  reg [QERR_W-1:0] fire_qerr_reg;
  reg [2:0] width_phase_reg;
  reg [HALF_W-1:0] width_left_reg;

  wire mode_change = (pps_mode != mode_reg);
  wire mode_active = (pps_mode == MODE_FREE) || (pps_mode == MODE_STEERED);
  wire arm = pps_arm && mode_active;
  wire backlog_full = (backlog_reg == BACKLOG_MAX);
  wire restart_due = advance_reg[ADVANCE_STEPS-1] || restart_wait_reg;
  wire restart = restart_due && !backlog_full && !mode_change && !arm;
  wire start = arm || restart;
  wire decide = stage_reg[STAGES-1] && !mode_change && !arm;
  wire [TOP_W-1:0] late_difference = edge_top_reg - limit_top_reg -
                                     {{(TOP_W - 1) {1'b0}}, borrow_reg};
  // the sign of X - (R + 16) modulo 2^67 keeps the rule whole across the
  // position wrap, where R + 16 itself wraps
  wire late = late_difference[TOP_W-1];
  wire due = match_low_reg && match_high_reg && armed_reg && !mode_change;
  wire fire = due_reg && !mode_change;
  wire series_late = decide && late && series_reg;
  wire backlog_empty = (backlog_reg == {BACKLOG_W{1'b0}});
  // a skip report enters only an empty queue and keeps clear of a firing
  // edge, so the fired record that follows it always finds room
  wire report = (!backlog_empty || series_late) && queue_empty && !pps_fired && !pps_skipped &&
                !due && !due_reg && !mode_change && !arm;
  wire skip_load = series_late && backlog_empty && !report;
  wire [POSITION_W-1:0] position = {sample_index, slot};
  wire [POSITION_W-1:0] time_edge = time_reg[TIME_W-1:ROUND_BIT+1];
  wire round_up = time_reg[ROUND_BIT];
  wire [QERR_W-1:0] time_qerr = {
    {(QERR_W - ROUND_BIT - 1) {time_reg[ROUND_BIT]}}, time_reg[ROUND_BIT:0]
  };
  wire [HALF_W-1:0] target_offset = round_up ? (~COMPARE_AHEAD + 32'd2) : (~COMPARE_AHEAD + 32'd1);
  wire [HALF_W-1:0] width_samples = (pps_width == {HALF_W{1'b0}}) ? 32'd1 : pps_width;
  wire [TIME_W-1:0] period = {{HALF_W{1'b0}}, period_int_reg, period_frac_reg};

  integer k;

  // mode, command capture and series advance
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg <= 2'd0;
      series_reg <= 1'b0;
      advance_reg <= {ADVANCE_STEPS{1'b0}};
      restart_wait_reg <= 1'b0;
    end else begin
      mode_reg <= pps_mode;
      advance_reg <= {advance_reg[ADVANCE_STEPS-2:0], 1'b0};
      restart_wait_reg <= restart_due && backlog_full;
      if (series_reg && ((decide && late) || (fire && current_reg))) begin
        advance_reg[0] <= 1'b1;
      end
      if (mode_change) begin
        series_reg <= 1'b0;
        advance_reg <= {ADVANCE_STEPS{1'b0}};
        restart_wait_reg <= 1'b0;
      end
      if (arm) begin
        series_reg <= (pps_mode == MODE_FREE);
        advance_reg <= {ADVANCE_STEPS{1'b0}};
        restart_wait_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (arm) begin
      time_reg <= pps_time;
      if (pps_period < PERIOD_MIN) begin
        period_int_reg  <= PERIOD_MIN;
        period_frac_reg <= {HALF_W{1'b0}};
      end else begin
        period_int_reg  <= pps_period;
        period_frac_reg <= pps_period_frac;
      end
    end else if (restart) begin
      time_reg <= next_reg;
    end
  end

  // the next series time is summed 16 bits a cycle after every start, as a
  // 32-bit add with carry misses the clock, and is ready before the earliest
  // restart, eight cycles after the start
  always @(posedge clk) begin
    if (!rst_n) begin
      next_step_reg <= {PIECES{1'b0}};
    end else begin
      next_step_reg <= start ? {{(PIECES - 1) {1'b0}}, 1'b1} : {next_step_reg[PIECES-2:0], 1'b0};
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < PIECES; k = k + 1) begin
      if (next_step_reg[k]) begin
        {next_carry_reg, next_reg[k*PIECE_W+:PIECE_W]} <=
            {1'b0, time_reg[k*PIECE_W+:PIECE_W]} + {1'b0, period[k*PIECE_W+:PIECE_W]} +
            {{PIECE_W{1'b0}}, next_carry_reg && (k != 0)};
      end
    end
  end

  // backlog of skip reports, dropped with a lost count by a new command or mode;
  // the count keeps its neighbours one up and one down in registers, so a late
  // decision or a report only selects a value and never drives a carry chain
  always @(posedge clk) begin
    if (!rst_n || mode_change || arm) begin
      backlog_reg      <= {BACKLOG_W{1'b0}};
      backlog_up_reg   <= {{(BACKLOG_W - 1) {1'b0}}, 1'b1};
      backlog_down_reg <= {BACKLOG_W{1'b1}};
    end else if (series_late && !report) begin
      backlog_reg      <= backlog_up_reg;
      backlog_up_reg   <= backlog_up_reg + 1'b1;
      backlog_down_reg <= backlog_reg;
    end else if (report && !series_late) begin
      backlog_reg      <= backlog_down_reg;
      backlog_up_reg   <= backlog_reg;
      backlog_down_reg <= backlog_down_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lost_valid <= 1'b0;
      lost_count <= {LOST_W{1'b0}};
    end else begin
      lost_valid <= (mode_change || arm) && !backlog_empty;
      if (mode_change || arm) begin
        lost_count <= (backlog_reg[BACKLOG_W-1:LOST_W] != {(BACKLOG_W - LOST_W) {1'b0}}) ?
                      LOST_MAX : backlog_reg[LOST_W-1:0];
      end
    end
  end

  // time of the oldest report, stepped by the period in 16-bit pieces after
  // each report; the backlog holds consecutive edges, so a late edge that
  // finds it empty is the next one to report
  always @(posedge clk) begin
    if (!rst_n) begin
      skip_step_reg <= {PIECES{1'b0}};
    end else if (skip_load) begin
      skip_step_reg <= {PIECES{1'b0}};
    end else begin
      skip_step_reg <= (report && !backlog_empty) ? {{(PIECES - 1) {1'b0}}, 1'b1} :
                                                    {skip_step_reg[PIECES-2:0], 1'b0};
    end
  end

  always @(posedge clk) begin
    if (skip_load) begin
      skip_time_reg <= time_reg;
    end else begin
      for (k = 0; k < PIECES; k = k + 1) begin
        if (skip_step_reg[k]) begin
          {skip_carry_reg, skip_time_reg[k*PIECE_W+:PIECE_W]} <=
              {1'b0, skip_time_reg[k*PIECE_W+:PIECE_W]} + {1'b0, period[k*PIECE_W+:PIECE_W]} +
              {{PIECE_W{1'b0}}, skip_carry_reg && (k != 0)};
        end
      end
    end
  end

  // late check, one 32-bit piece per stage
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= {STAGES{1'b0}};
    end else begin
      stage_reg <= {stage_reg[STAGES-2:0], 1'b0};
      if (mode_change) begin
        stage_reg <= {STAGES{1'b0}};
      end
      if (start) begin
        stage_reg <= {{(STAGES - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      reference_reg <= position;
    end
    if (stage_reg[0]) begin
      {edge_carry_reg, edge_low_reg} <= {1'b0, time_edge[HALF_W-1:0]} + {{HALF_W{1'b0}}, round_up};
      {target_carry_reg, target_low_reg} <= {1'b0, time_edge[HALF_W-1:0]} + {1'b0, target_offset};
      {limit_carry_reg, limit_low_reg} <= {1'b0, reference_reg[HALF_W-1:0]} + {1'b0, LEAD};
    end
    if (stage_reg[1]) begin
      {edge_carry_reg, edge_mid_reg} <= {1'b0, time_edge[2*HALF_W-1:HALF_W]} +
                                        {{HALF_W{1'b0}}, edge_carry_reg};
      {target_carry_reg, target_mid_reg} <= {1'b0, time_edge[2*HALF_W-1:HALF_W]} +
                                            {1'b0, {HALF_W{1'b1}}} +
                                            {{HALF_W{1'b0}}, target_carry_reg};
      {limit_carry_reg, limit_mid_reg} <= {1'b0, reference_reg[2*HALF_W-1:HALF_W]} +
                                          {{HALF_W{1'b0}}, limit_carry_reg};
      borrow_reg <= (edge_low_reg < limit_low_reg);
    end
    if (stage_reg[2]) begin
      edge_top_reg <= time_edge[POSITION_W-1:2*HALF_W] + {{(TOP_W - 1) {1'b0}}, edge_carry_reg};
      target_top_reg <= time_edge[POSITION_W-1:2*HALF_W] + {TOP_W{1'b1}} +
                        {{(TOP_W - 1) {1'b0}}, target_carry_reg};
      limit_top_reg <= reference_reg[POSITION_W-1:2*HALF_W] +
                       {{(TOP_W - 1) {1'b0}}, limit_carry_reg};
      borrow_reg <= (edge_mid_reg < limit_mid_reg) ||
                    ((edge_mid_reg == limit_mid_reg) && borrow_reg);
    end
  end

  // position compare, two cycles ahead of the due decision
  always @(posedge clk) begin
    match_low_reg  <= (position[HALF_W-1:0] == target_low_reg);
    match_high_reg <= (position[POSITION_W-1:HALF_W] == {target_top_reg, target_mid_reg});
  end

  // arming, due and fire
  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg <= 1'b0;
      due_reg <= 1'b0;
      current_reg <= 1'b0;
      pps_armed <= 1'b0;
      pps_fired <= 1'b0;
      pps_skipped <= 1'b0;
      pps_qerr <= {QERR_W{1'b0}};
    end else begin
      pps_fired   <= 1'b0;
      pps_skipped <= 1'b0;
      due_reg     <= due;
      if (due) begin
        armed_reg   <= 1'b0;
        current_reg <= 1'b1;
      end
      if (decide) begin
        if (late) begin
          pps_skipped <= !series_reg;
          pps_armed   <= 1'b0;
        end else begin
          armed_reg <= 1'b1;
        end
      end
      if (report) begin
        pps_skipped <= 1'b1;
      end
      if (fire) begin
        pps_fired <= 1'b1;
        pps_qerr  <= fire_qerr_reg;
        if (current_reg) begin
          pps_armed <= 1'b0;
        end
      end
      if (mode_change) begin
        armed_reg <= 1'b0;
        pps_armed <= 1'b0;
      end
      if (arm) begin
        armed_reg   <= 1'b0;
        current_reg <= 1'b0;
        pps_armed   <= (pps_mode == MODE_STEERED);
      end
    end
  end

  // edge record, taken at the due cycle, a late command's decision or a skip report
  always @(posedge clk) begin
    if (report) begin
      record_time <= backlog_empty ? time_reg : skip_time_reg;
    end else if (due || (decide && !series_reg)) begin
      record_time   <= time_reg;
      record_index  <= {edge_top_reg, edge_mid_reg, edge_low_reg[HALF_W-1:3]};
      record_slot   <= edge_low_reg[2:0];
      fire_qerr_reg <= time_qerr;
    end
  end

  // pulse width in samples of eight cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      pps <= 1'b0;
      width_phase_reg <= 3'd0;
      width_left_reg <= {HALF_W{1'b0}};
    end else begin
      if (pps) begin
        width_phase_reg <= width_phase_reg + 1'b1;
        if (width_phase_reg == 3'd7) begin
          width_left_reg <= width_left_reg - 1'b1;
          if (width_left_reg == 32'd1) begin
            pps <= 1'b0;
          end
        end
      end
      if (fire) begin
        pps <= 1'b1;
        width_phase_reg <= 3'd0;
        width_left_reg <= width_samples;
      end
      if (mode_change) begin
        pps <= 1'b0;
      end
    end
  end

endmodule
