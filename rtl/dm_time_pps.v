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
    output reg [63:0] record_count
);

  localparam HALF_W = 32;
  localparam TOP_W = 3;
  localparam TIME_W = 96;
  localparam POSITION_W = 67;
  localparam ROUND_BIT = 28;
  localparam QERR_W = 32;
  localparam STAGES = 4;
  localparam ADVANCE_STEPS = 4;
  localparam PIECE_W = 16;
  localparam PIECES = TIME_W / PIECE_W;

  localparam [1:0] MODE_FREE = 2'd1;
  localparam [1:0] MODE_STEERED = 2'd2;

  localparam [HALF_W-1:0] PERIOD_MIN = 32'd16;
  localparam [HALF_W-1:0] LEAD = 32'd16;
  localparam [HALF_W-1:0] COMPARE_AHEAD = 32'd5;
  localparam COUNT_W = 64;
  localparam PERIOD_W = 64;
  localparam QUOTIENT_W = 60;
  localparam DIVISOR_W = PERIOD_W + QUOTIENT_W - 1;
  localparam STEP_W = 6;
  localparam WAIT_W = 8;
  localparam [STEP_W-1:0] LAST_STEP = 6'd59;
  localparam [HALF_W-1:0] SEARCH_LEAD = 32'd271;
  // the search ends by cycle a + 193, and the resumed edge starts at a + 256
  localparam [WAIT_W-1:0] RESUME_WAIT = 8'd252;
  localparam LATE_RUN_W = 4;
  localparam [LATE_RUN_W-1:0] LAST_LATE_STEP = 4'd15;

  localparam [2:0] SEARCH_IDLE = 3'd0;
  localparam [2:0] SEARCH_LIMIT = 3'd1;
  localparam [2:0] SEARCH_SPLIT = 3'd2;
  localparam [2:0] SEARCH_DIVIDE = 3'd3;
  localparam [2:0] SEARCH_RESUME = 3'd4;

  localparam [1:0] REPORT_NONE = 2'd0;
  localparam [1:0] REPORT_OPEN = 2'd1;
  localparam [1:0] REPORT_CLOSED = 2'd2;
  localparam [1:0] REPORT_CLOSING = 2'd3;

  // command and series
  reg [1:0] mode_reg;
  reg [TIME_W-1:0] time_reg;
  reg series_reg;
  reg [HALF_W-1:0] period_int_reg;
  reg [HALF_W-1:0] period_frac_reg;
  reg [ADVANCE_STEPS-1:0] advance_reg;
  reg [WAIT_W-1:0] resume_wait_reg;
  reg resume_reg;

  // next series time
  reg [TIME_W-1:0] next_reg;
  reg [PIECES-1:0] next_step_reg;
  reg next_carry_reg;

  // catch-up search after a late edge
  reg [2:0] search_reg;
  reg [2:0] piece_reg;
  reg [STEP_W-1:0] step_reg;
  reg [TOP_W-1:0] limit_high_reg;
  reg [2*HALF_W-1:0] limit_rest_reg;
  reg limit_up_reg;
  reg [TIME_W-1:0] remainder_reg;
  reg [TIME_W-1:0] after_reg;
  reg [TIME_W-1:0] resume_time_reg;
  reg [DIVISOR_W-1:0] divisor_reg;
  reg [QUOTIENT_W-1:0] quotient_reg;
  reg [HALF_W-1:0] difference_low_reg;
  reg [HALF_W-1:0] difference_mid_reg;
  reg remainder_borrow_reg;
  reg remainder_carry_reg;
  reg after_carry_reg;
  reg count_carry_reg;
  reg count_high_reg;

  // skip report of a series
  reg [1:0] report_reg;
  reg report_dropped_reg;
  reg [TIME_W-1:0] report_time_reg;
  reg [COUNT_W-1:0] report_count_reg;
  reg [LATE_RUN_W-1:0] late_run_reg;
  reg step_carry_reg;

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
  wire drop = mode_change || arm;
  wire restart_due = advance_reg[ADVANCE_STEPS-1] || (resume_wait_reg == 8'd1);
  wire restart = restart_due && !drop;
  wire start = arm || restart;
  wire decide = stage_reg[STAGES-1] && !drop;
  wire [TOP_W-1:0] late_difference = edge_top_reg - limit_top_reg -
                                     {{(TOP_W - 1) {1'b0}}, borrow_reg};
  // the sign of X - (R + 16) modulo 2^67 keeps the rule whole across the
  // position wrap, where R + 16 itself wraps
  wire late = late_difference[TOP_W-1];
  wire due = match_low_reg && match_high_reg && armed_reg && !mode_change;
  wire fire = due_reg && !mode_change;
  wire series_late = decide && late && series_reg;
  wire series_close = decide && !late && series_reg && (report_reg == REPORT_OPEN);
  wire steered_late = decide && late && !series_reg;
  // a skip report enters only an empty queue and keeps clear of a firing
  // edge, so the fired record that follows it always finds room
  wire report_free = queue_empty && !pps_fired && !pps_skipped && !due && !due_reg && !drop &&
                     !steered_late;
  // the report of a replaced series goes out at once when the new series
  // skips an edge, as one register holds a single report
  wire report_forced = (report_reg == REPORT_CLOSED) && report_dropped_reg && series_late;
  wire report = (((report_reg == REPORT_CLOSED) || series_close) && report_free) || report_forced;
  wire fresh_report = (report_reg == REPORT_NONE) || report;
  wire series_search = series_late && !fresh_report && (late_run_reg == LAST_LATE_STEP);
  wire series_step = series_late && !series_search;
  wire search_uncounted = (search_reg == SEARCH_LIMIT) || (search_reg == SEARCH_SPLIT) ||
                          (search_reg == SEARCH_DIVIDE);
  wire search_count = (search_reg == SEARCH_RESUME) && piece_reg[0];
  wire drop_count = drop && (report_reg == REPORT_OPEN) && search_uncounted;
  wire [POSITION_W-1:0] position = {sample_index, slot};
  wire [POSITION_W-1:0] time_edge = time_reg[TIME_W-1:ROUND_BIT+1];
  wire round_up = time_reg[ROUND_BIT];
  wire [QERR_W-1:0] time_qerr = {
    {(QERR_W - ROUND_BIT - 1) {time_reg[ROUND_BIT]}}, time_reg[ROUND_BIT:0]
  };
  wire [HALF_W-1:0] target_offset = round_up ? (~COMPARE_AHEAD + 32'd2) : (~COMPARE_AHEAD + 32'd1);
  wire [HALF_W-1:0] width_samples = (pps_width == {HALF_W{1'b0}}) ? 32'd1 : pps_width;
  wire [TIME_W-1:0] period = {{HALF_W{1'b0}}, period_int_reg, period_frac_reg};

  // H = 2^29 (R + 272) - 2^28, the earliest time not late against R + 256
  wire [TIME_W-1:0] limit_time = {limit_high_reg, limit_rest_reg, 1'b1, {ROUND_BIT{1'b0}}};
  wire divisor_fits = (divisor_reg[DIVISOR_W-1:TIME_W] == {(DIVISOR_W - TIME_W) {1'b0}});
  wire [HALF_W:0] step_high = {1'b0, remainder_reg[TIME_W-1:2*HALF_W]} -
                              {1'b0, divisor_reg[TIME_W-1:2*HALF_W]} -
                              {{HALF_W{1'b0}}, remainder_borrow_reg};
  wire take = divisor_fits && !step_high[HALF_W];

  integer k;

  // mode, command capture and series advance
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg <= 2'd0;
      series_reg <= 1'b0;
      advance_reg <= {ADVANCE_STEPS{1'b0}};
      resume_wait_reg <= {WAIT_W{1'b0}};
      resume_reg <= 1'b0;
    end else begin
      mode_reg <= pps_mode;
      advance_reg <= {advance_reg[ADVANCE_STEPS-2:0], 1'b0};
      if (resume_wait_reg != {WAIT_W{1'b0}}) begin
        resume_wait_reg <= resume_wait_reg - 1'b1;
      end
      if ((series_reg && fire && current_reg) || series_step) begin
        advance_reg[0] <= 1'b1;
      end
      if (series_search) begin
        resume_wait_reg <= RESUME_WAIT;
        resume_reg <= 1'b1;
      end
      if (restart) begin
        resume_reg <= 1'b0;
      end
      if (mode_change) begin
        series_reg <= 1'b0;
      end
      if (arm) begin
        series_reg <= (pps_mode == MODE_FREE);
      end
      if (drop) begin
        advance_reg <= {ADVANCE_STEPS{1'b0}};
        resume_wait_reg <= {WAIT_W{1'b0}};
        resume_reg <= 1'b0;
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
      time_reg <= resume_reg ? resume_time_reg : next_reg;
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

  // catch-up search: m = floor((D - 1) / P') + 1 by shift and subtract, with
  // D - 1 = H + ~T' and the resumed time H + P' + ~r from the remainder r
  always @(posedge clk) begin
    if (!rst_n || drop) begin
      search_reg <= SEARCH_IDLE;
      piece_reg  <= 3'b001;
      step_reg   <= {STEP_W{1'b0}};
    end else if (series_search) begin
      search_reg <= SEARCH_LIMIT;
      piece_reg  <= 3'b001;
      step_reg   <= {STEP_W{1'b0}};
    end else if (search_reg != SEARCH_IDLE) begin
      piece_reg <= {piece_reg[1:0], piece_reg[2]};
      if (piece_reg[2]) begin
        case (search_reg)
          SEARCH_LIMIT: search_reg <= SEARCH_SPLIT;
          SEARCH_SPLIT: search_reg <= SEARCH_DIVIDE;
          SEARCH_DIVIDE: begin
            step_reg <= step_reg + 1'b1;
            if (step_reg == LAST_STEP) begin
              search_reg <= SEARCH_RESUME;
            end
          end
          default: search_reg <= SEARCH_IDLE;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (series_search) begin
      divisor_reg  <= {period[PERIOD_W-1:0], {(QUOTIENT_W - 1) {1'b0}}};
      quotient_reg <= {QUOTIENT_W{1'b0}};
    end

    // limit R + 271, whose shift left by 29 with bit 28 set is H
    if (search_reg == SEARCH_LIMIT) begin
      if (piece_reg[0]) begin
        {limit_up_reg, limit_rest_reg[HALF_W-1:0]} <= {1'b0, reference_reg[HALF_W-1:0]} +
                                                      {1'b0, SEARCH_LEAD};
      end
      if (piece_reg[1]) begin
        {limit_up_reg, limit_rest_reg[2*HALF_W-1:HALF_W]} <=
            {1'b0, reference_reg[2*HALF_W-1:HALF_W]} + {{HALF_W{1'b0}}, limit_up_reg};
      end
      if (piece_reg[2]) begin
        limit_high_reg <= reference_reg[POSITION_W-1:2*HALF_W] +
                          {{(TOP_W - 1) {1'b0}}, limit_up_reg};
      end
    end

    // D - 1 and H + P'
    if (search_reg == SEARCH_SPLIT) begin
      if (piece_reg[0]) begin
        {remainder_carry_reg, remainder_reg[HALF_W-1:0]} <= {1'b0, limit_time[HALF_W-1:0]} +
                                                            {1'b0, ~time_reg[HALF_W-1:0]};
        {after_carry_reg, after_reg[HALF_W-1:0]} <= {1'b0, limit_time[HALF_W-1:0]} +
                                                    {1'b0, period[HALF_W-1:0]};
      end
      if (piece_reg[1]) begin
        {remainder_carry_reg, remainder_reg[2*HALF_W-1:HALF_W]} <=
            {1'b0, limit_time[2*HALF_W-1:HALF_W]} + {1'b0, ~time_reg[2*HALF_W-1:HALF_W]} +
            {{HALF_W{1'b0}}, remainder_carry_reg};
        {after_carry_reg, after_reg[2*HALF_W-1:HALF_W]} <=
            {1'b0, limit_time[2*HALF_W-1:HALF_W]} + {1'b0, period[2*HALF_W-1:HALF_W]} +
            {{HALF_W{1'b0}}, after_carry_reg};
      end
      if (piece_reg[2]) begin
        remainder_reg[TIME_W-1:2*HALF_W] <= limit_time[TIME_W-1:2*HALF_W] +
                                            ~time_reg[TIME_W-1:2*HALF_W] +
                                            {{(HALF_W - 1) {1'b0}}, remainder_carry_reg};
        after_reg[TIME_W-1:2*HALF_W] <= limit_time[TIME_W-1:2*HALF_W] +
                                        {{(HALF_W - 1) {1'b0}}, after_carry_reg};
      end
    end

    // one quotient bit per three cycles, one 32-bit piece a cycle
    if (search_reg == SEARCH_DIVIDE) begin
      if (piece_reg[0]) begin
        {remainder_borrow_reg, difference_low_reg} <= {1'b0, remainder_reg[HALF_W-1:0]} -
                                                      {1'b0, divisor_reg[HALF_W-1:0]};
      end
      if (piece_reg[1]) begin
        {remainder_borrow_reg, difference_mid_reg} <=
            {1'b0, remainder_reg[2*HALF_W-1:HALF_W]} - {1'b0, divisor_reg[2*HALF_W-1:HALF_W]} -
            {{HALF_W{1'b0}}, remainder_borrow_reg};
      end
      if (piece_reg[2]) begin
        if (take) begin
          remainder_reg <= {step_high[HALF_W-1:0], difference_mid_reg, difference_low_reg};
        end
        quotient_reg <= {quotient_reg[QUOTIENT_W-2:0], take};
        divisor_reg  <= {1'b0, divisor_reg[DIVISOR_W-1:1]};
      end
    end

    // time of edge k + m, and the count of the report
    if (search_reg == SEARCH_RESUME) begin
      if (piece_reg[0]) begin
        {after_carry_reg, resume_time_reg[HALF_W-1:0]} <= {1'b0, after_reg[HALF_W-1:0]} +
                                                          {1'b0, ~remainder_reg[HALF_W-1:0]};
      end
      if (piece_reg[1]) begin
        {after_carry_reg, resume_time_reg[2*HALF_W-1:HALF_W]} <=
            {1'b0, after_reg[2*HALF_W-1:HALF_W]} + {1'b0, ~remainder_reg[2*HALF_W-1:HALF_W]} +
            {{HALF_W{1'b0}}, after_carry_reg};
      end
      if (piece_reg[2]) begin
        resume_time_reg[TIME_W-1:2*HALF_W] <= after_reg[TIME_W-1:2*HALF_W] +
                                              ~remainder_reg[TIME_W-1:2*HALF_W] +
                                              {{(HALF_W - 1) {1'b0}}, after_carry_reg};
      end
    end
  end

  // skip report: opened by a late series edge, counted by its searches,
  // closed by the next edge that is not late or by a new command or mode
  always @(posedge clk) begin
    if (!rst_n) begin
      report_reg <= REPORT_NONE;
      report_dropped_reg <= 1'b0;
    end else if (drop) begin
      if (report_reg == REPORT_OPEN) begin
        report_reg <= REPORT_CLOSING;
      end else if (report_reg == REPORT_CLOSING) begin
        report_reg <= REPORT_CLOSED;
      end
      if (report_reg != REPORT_NONE) begin
        report_dropped_reg <= 1'b1;
      end
    end else begin
      if (report_reg == REPORT_CLOSING) begin
        report_reg <= REPORT_CLOSED;
      end
      if (series_close) begin
        report_reg <= REPORT_CLOSED;
      end
      if (report) begin
        report_reg <= REPORT_NONE;
        report_dropped_reg <= 1'b0;
      end
      if (series_late) begin
        report_reg <= REPORT_OPEN;
      end
    end
  end

  // a step, or a search dropped before its count, counts one edge, with the
  // carry into the upper half a cycle later
  always @(posedge clk) begin
    if (!rst_n || drop) begin
      late_run_reg <= {LATE_RUN_W{1'b0}};
    end else if (series_late) begin
      late_run_reg <= fresh_report ? {{(LATE_RUN_W - 1) {1'b0}}, 1'b1} : late_run_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    step_carry_reg <= 1'b0;
    if (series_step && fresh_report) begin
      report_time_reg  <= time_reg;
      report_count_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end else if (series_step || drop_count) begin
      {step_carry_reg, report_count_reg[HALF_W-1:0]} <= {1'b0, report_count_reg[HALF_W-1:0]} +
                                                        33'd1;
    end
    if (step_carry_reg) begin
      report_count_reg[COUNT_W-1:HALF_W] <= report_count_reg[COUNT_W-1:HALF_W] + 1'b1;
    end
    if (search_count) begin
      {count_carry_reg, report_count_reg[HALF_W-1:0]} <=
          {1'b0, report_count_reg[HALF_W-1:0]} + {1'b0, quotient_reg[HALF_W-1:0]} + 33'd1;
    end
    if (count_high_reg) begin
      report_count_reg[COUNT_W-1:HALF_W] <= report_count_reg[COUNT_W-1:HALF_W] +
                                            {4'd0, quotient_reg[QUOTIENT_W-1:HALF_W]} +
                                            {{(HALF_W - 1) {1'b0}}, count_carry_reg};
    end
  end

  // the upper half of a search count follows even when a drop ends the
  // search in between
  always @(posedge clk) begin
    if (!rst_n) begin
      count_high_reg <= 1'b0;
    end else begin
      count_high_reg <= search_count;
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
      record_time  <= report_time_reg;
      record_count <= report_count_reg;
    end else if (due || (decide && !series_reg)) begin
      record_time   <= time_reg;
      record_count  <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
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
