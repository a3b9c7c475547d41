module dm_time_pps_search_formal (
    input        clk,
    input        rst_n,
    input [95:0] pps_time,
    input        pps_arm,
    input [31:0] pps_period,
    input [31:0] pps_period_frac,
    input [31:0] pps_width,
    input        queue_empty
);

  localparam logic [1:0] MODE_FREE = 2'd1;
  localparam int POSITION_W = 67;
  localparam int TIME_W = 96;
  localparam logic [2:0] SEARCH_IDLE = 3'd0;
  localparam logic [2:0] SEARCH_LIMIT = 3'd1;
  localparam logic [2:0] SEARCH_SPLIT = 3'd2;
  localparam logic [2:0] SEARCH_DIVIDE = 3'd3;
  localparam logic [2:0] SEARCH_RESUME = 3'd4;
  localparam logic [7:0] RESUME_WAIT = 8'd252;

  wire        pps;
  wire        pps_armed;
  wire        pps_fired;
  wire        pps_skipped;
  wire [31:0] pps_qerr;
  wire [95:0] record_time;
  wire [63:0] record_index;
  wire [ 2:0] record_slot;
  wire [63:0] record_count;

  // sample bus after alignment: the position advances by one every cycle
  logic [POSITION_W-1:0] position;
  always_ff @(posedge clk) position <= position + 1'b1;

  dm_time_pps dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .sample_index   (position[POSITION_W-1:3]),
      .slot           (position[2:0]),
      .pps_mode       (MODE_FREE),
      .pps_time       (pps_time),
      .pps_arm        (pps_arm),
      .pps_period     (pps_period),
      .pps_period_frac(pps_period_frac),
      .pps_width      (pps_width),
      .queue_empty    (queue_empty),
      .pps            (pps),
      .pps_armed      (pps_armed),
      .pps_fired      (pps_fired),
      .pps_skipped    (pps_skipped),
      .pps_qerr       (pps_qerr),
      .record_time    (record_time),
      .record_index   (record_index),
      .record_slot    (record_slot),
      .record_count   (record_count)
  );

  // reset in the first cycle; every register of the search is reset, so
  // the properties hold from the cycle after reset on
  logic past_valid = 1'b0;
  logic past_rst_n = 1'b0;
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst_n <= rst_n;
  end

  assume_reset_first :
  assume property (@(posedge clk) past_valid || !rst_n);

  wire checking = past_valid && rst_n;

  // the operands of the search, from the registers it reads
  wire [TIME_W-1:0] period = dut.period;
  wire [POSITION_W-1:0] limit = dut.reference_reg + 67'd271;
  wire [TIME_W-1:0] limit_time = {limit, 1'b1, 28'd0};
  wire [TIME_W-1:0] dividend = limit_time + ~dut.time_reg;
  wire [TIME_W-1:0] after = limit_time + period;

  // cycle of the search, 1 in the cycle after the late decision
  logic [1:0] piece;
  always_comb begin
    case (dut.piece_reg)
      3'b010:  piece = 2'd1;
      3'b100:  piece = 2'd2;
      default: piece = 2'd0;
    endcase
  end

  logic [7:0] elapsed;
  always_comb begin
    case (dut.search_reg)
      SEARCH_LIMIT:  elapsed = 8'd1 + 8'(piece);
      SEARCH_SPLIT:  elapsed = 8'd4 + 8'(piece);
      SEARCH_DIVIDE: elapsed = 8'd7 + 8'd3 * 8'(dut.step_reg) + 8'(piece);
      default:       elapsed = 8'd187 + 8'(piece);
    endcase
  end

  // sum of the shifted divisors taken so far
  logic [TIME_W-1:0] taken;
  always_ff @(posedge clk) begin
    if (dut.series_search) begin
      taken <= '0;
    end else if (dut.search_reg == SEARCH_DIVIDE && dut.piece_reg[2] && dut.take) begin
      taken <= taken + dut.divisor_reg[TIME_W-1:0];
    end
  end

  wire searching = dut.search_reg != SEARCH_IDLE;
  wire waiting = dut.search_reg == SEARCH_IDLE && dut.resume_reg;
  wire [124:0] bound = {1'b0, period[63:0], 60'd0} >> dut.step_reg;
  wire [122:0] divisor = {period[63:0], 59'd0} >> dut.step_reg;
  wire [TIME_W:0] split_sum = {1'b0, taken} + {1'b0, dut.remainder_reg};
  wire [64:0] step_low = {1'b0, dut.remainder_reg[63:0]} - {1'b0, dut.divisor_reg[63:0]};
  wire [32:0] step_first = {1'b0, dut.remainder_reg[31:0]} - {1'b0, dut.divisor_reg[31:0]};
  wire [TIME_W-1:0] resumed = after + ~dut.remainder_reg;
  wire [64:0] resumed_low = {1'b0, after[63:0]} + {1'b0, ~dut.remainder_reg[63:0]};
  wire [32:0] resumed_first = {1'b0, after[31:0]} + {1'b0, ~dut.remainder_reg[31:0]};

  // the resumed edge is the first at or after H, and lies a whole number of
  // shifted periods after the late edge
  assert_first_on_time :
  assert property (@(posedge clk) !checking || !waiting ||
                   (dut.resume_time_reg - limit_time) < period);

  assert_resume_time :
  assert property (@(posedge clk) !checking || !waiting ||
                   dut.resume_time_reg == dut.time_reg + taken + period);

  // the series restarts 256 cycles after the late edge's start, and nothing
  // else starts an edge meanwhile
  assert_resume_cycle :
  assert property (@(posedge clk) !checking || !searching ||
                   (dut.resume_reg && dut.resume_wait_reg == 8'd253 - elapsed &&
                    dut.advance_reg == '0 && dut.stage_reg == '0));

  assert_waiting :
  assert property (@(posedge clk) !checking || !waiting ||
                   (dut.resume_wait_reg != 8'd0 && dut.resume_wait_reg <= 8'd63 &&
                    dut.advance_reg == '0 && dut.stage_reg == '0));

  assert_resume_only_searched :
  assert property (@(posedge clk) !checking || !dut.resume_reg || searching || waiting);

  // a series gives its skip report only once the report has closed, at the
  // earliest in its closing cycle, and only into an empty PPS queue, unless
  // the report belongs to a replaced series and the new series skips an edge
  localparam logic [1:0] REPORT_CLOSED = 2'd2;
  logic report_ready;
  always_ff @(posedge clk) begin
    report_ready <= ((dut.report_reg == REPORT_CLOSED || dut.series_close) && queue_empty) ||
                    (dut.report_reg == REPORT_CLOSED && dut.report_dropped_reg && dut.series_late);
  end

  assert_report :
  assert property (@(posedge clk) !checking || !past_rst_n || !pps_skipped || report_ready);

  assert_report_open :
  assert property (@(posedge clk) !checking || !dut.resume_reg || dut.report_reg == 2'd1);

  // induction helpers, one per state of the search
  assert_piece :
  assert property (@(posedge clk) !checking ||
                   dut.piece_reg == 3'b001 || dut.piece_reg == 3'b010 || dut.piece_reg == 3'b100);

  assert_steps :
  assert property (@(posedge clk) !checking ||
                   (dut.search_reg <= SEARCH_RESUME &&
                    (dut.search_reg != SEARCH_DIVIDE || dut.step_reg <= 6'd59) &&
                    ((dut.search_reg != SEARCH_LIMIT && dut.search_reg != SEARCH_SPLIT) ||
                     dut.step_reg == 6'd0) &&
                    (dut.search_reg != SEARCH_RESUME || dut.step_reg == 6'd60)));

  assert_start :
  assert property (@(posedge clk) !checking ||
                   (dut.search_reg != SEARCH_LIMIT && dut.search_reg != SEARCH_SPLIT) ||
                   (dut.divisor_reg == divisor && taken == '0));

  assert_limit :
  assert property (@(posedge clk) !checking || dut.search_reg != SEARCH_LIMIT || piece == 2'd0 ||
                   (piece == 2'd1 ?
                    {dut.limit_up_reg, dut.limit_rest_reg[31:0]} ==
                    {1'b0, dut.reference_reg[31:0]} + 33'd271 :
                    {dut.limit_up_reg, dut.limit_rest_reg} ==
                    {1'b0, dut.reference_reg[63:0]} + 65'd271));

  wire limit_done = {dut.limit_high_reg, dut.limit_rest_reg} == limit;

  assert_split :
  assert property (@(posedge clk) !checking || dut.search_reg != SEARCH_SPLIT ||
                   (limit_done && (piece == 2'd0 ||
                    (piece == 2'd1 ?
                     ({dut.remainder_carry_reg, dut.remainder_reg[31:0]} ==
                      {1'b0, limit_time[31:0]} + {1'b0, ~dut.time_reg[31:0]} &&
                      {dut.after_carry_reg, dut.after_reg[31:0]} ==
                      {1'b0, limit_time[31:0]} + {1'b0, period[31:0]}) :
                     ({dut.remainder_carry_reg, dut.remainder_reg[63:0]} ==
                      {1'b0, limit_time[63:0]} + {1'b0, ~dut.time_reg[63:0]} &&
                      {dut.after_carry_reg, dut.after_reg[63:0]} ==
                      {1'b0, limit_time[63:0]} + {1'b0, period[63:0]})))));

  assert_divide :
  assert property (@(posedge clk) !checking || dut.search_reg != SEARCH_DIVIDE ||
                   (limit_done && dut.after_reg == after &&
                    dut.divisor_reg == divisor && split_sum == {1'b0, dividend} &&
                    {29'd0, dut.remainder_reg} < bound &&
                    (piece == 2'd0 ||
                     (piece == 2'd1 ?
                      {dut.remainder_borrow_reg, dut.difference_low_reg} == step_first :
                      {dut.remainder_borrow_reg, dut.difference_mid_reg, dut.difference_low_reg}
                      == step_low))));

  assert_resume :
  assert property (@(posedge clk) !checking || (dut.search_reg != SEARCH_RESUME && !waiting) ||
                   (limit_done && dut.after_reg == after &&
                    split_sum == {1'b0, dividend} && dut.remainder_reg < period &&
                    (dut.search_reg != SEARCH_RESUME || piece == 2'd0 ||
                     (piece == 2'd1 ?
                      {dut.after_carry_reg, dut.resume_time_reg[31:0]} == resumed_first :
                      {dut.after_carry_reg, dut.resume_time_reg[63:0]} == resumed_low)) &&
                    (!waiting || dut.resume_time_reg == resumed)));

  assert_period :
  assert property (@(posedge clk) !checking || !dut.series_reg ||
                   (period[95:64] == 32'd0 && period[63:36] != 28'd0));

  wire [9:0] in_flight = {
    dut.stage_reg, dut.advance_reg, dut.resume_reg, dut.armed_reg || (dut.due_reg && dut.current_reg)
  };

  // a series has one edge in flight: in its check, waiting to step, in a
  // search, or armed
  assert_one_edge :
  assert property (@(posedge clk) !checking || (in_flight & (in_flight - 10'd1)) == 10'd0);

  assert_series_edge :
  assert property (@(posedge clk) !checking || in_flight == 10'd0 || dut.series_reg);

  assert_resume_idle :
  assert property (@(posedge clk) !checking || dut.resume_reg || dut.resume_wait_reg == 8'd0);

  assert_series :
  assert property (@(posedge clk) !checking || !dut.resume_reg || dut.series_reg);

endmodule
