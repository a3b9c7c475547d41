module tb_fe;

  import "DPI-C" function void fem_reset();
  import "DPI-C" function void fem_edge(
    input int pins,
    input int realign,
    input int phase,
    input int dc_enable,
    input int dc_freeze,
    input int dc_shift,
    input int agc_window,
    input int agc_threshold,
    input int agc_target,
    input int agc_hysteresis,
    input int gain_min,
    input int gain_max,
    input int agc_freeze,
    input int manual,
    input int manual_gain,
    input int exclude
  );
  import "DPI-C" function longint fem_get(input int what);
  import "DPI-C" function void fem_set_next_index(input longint index);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [3:0] fe_i = 4'd0;
  logic [3:0] fe_q = 4'd0;
  logic [5:0] fe_agc_gain;
  logic [2:0] fe_phase = 3'd4;
  logic fe_realign = 1'b0;
  logic fe_dc_enable = 1'b1;
  logic fe_dc_freeze = 1'b0;
  logic [4:0] fe_dc_shift = 5'd6;
  logic [4:0] fe_agc_window = 5'd4;
  logic [3:0] fe_agc_threshold = 4'd5;
  logic [21:0] fe_agc_target = 22'd4;
  logic [21:0] fe_agc_hysteresis = 22'd1;
  logic [5:0] fe_agc_gain_min = 6'd0;
  logic [5:0] fe_agc_gain_max = 6'd63;
  logic fe_agc_freeze = 1'b0;
  logic fe_agc_manual = 1'b0;
  logic [5:0] fe_agc_manual_gain = 6'd20;
  logic fe_exclude = 1'b0;
  int exclude_pct = 0;
  logic sample_valid;
  logic [5:0] sample_i;
  logic [5:0] sample_q;
  logic [63:0] sample_index;
  logic [2:0] slot;
  logic fe_aligned;
  logic [2:0] fe_change_position;
  logic [21:0] fe_agc_count;
  logic [5:0] fe_dc_i;
  logic [5:0] fe_dc_q;
  logic fe_aligned_event;
  logic fe_agc_window_event;

  dm_fe dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .fe_i               (fe_i),
      .fe_q               (fe_q),
      .fe_agc_gain        (fe_agc_gain),
      .fe_phase           (fe_phase),
      .fe_realign         (fe_realign),
      .fe_dc_enable       (fe_dc_enable),
      .fe_dc_freeze       (fe_dc_freeze),
      .fe_dc_shift        (fe_dc_shift),
      .fe_agc_window      (fe_agc_window),
      .fe_agc_threshold   (fe_agc_threshold),
      .fe_agc_target      (fe_agc_target),
      .fe_agc_hysteresis  (fe_agc_hysteresis),
      .fe_agc_gain_min    (fe_agc_gain_min),
      .fe_agc_gain_max    (fe_agc_gain_max),
      .fe_agc_freeze      (fe_agc_freeze),
      .fe_agc_manual      (fe_agc_manual),
      .fe_agc_manual_gain (fe_agc_manual_gain),
      .fe_exclude         (fe_exclude),
      .sample_valid       (sample_valid),
      .sample_i           (sample_i),
      .sample_q           (sample_q),
      .sample_index       (sample_index),
      .slot               (slot),
      .fe_aligned         (fe_aligned),
      .fe_change_position (fe_change_position),
      .fe_agc_count       (fe_agc_count),
      .fe_dc_i            (fe_dc_i),
      .fe_dc_q            (fe_dc_q),
      .fe_aligned_event   (fe_aligned_event),
      .fe_agc_window_event(fe_agc_window_event)
  );

  always #1 clk = ~clk;

  int errors = 0;
  int checks = 0;
  int samples_seen = 0;
  int windows_seen = 0;
  int gain_changes = 0;
  int realigns = 0;
  longint edge_count = 0;

  // front-end value source: holds for 8 edges, changes at edges equal to position mod 8
  int change_position = 0;
  int second_position = -1;
  int dc_offset_i = 0;
  int dc_offset_q = 0;
  int spread = 3;
  bit constant_input = 0;
  bit toggle_input = 0;
  longint alignment_base = 0;

  function automatic int relative(int position);
    return int'((longint'(position) - alignment_base) & 7);
  endfunction

  function automatic logic [3:0] draw(int offset);
    int value;
    value = offset + int'($urandom_range(0, 2 * spread)) - spread;
    if (value > 7) value = 7;
    if (value < -8) value = -8;
    return value[3:0];
  endfunction

  task automatic expect_value(string name, longint seen, longint wanted);
    checks++;
    if (seen != wanted) begin
      errors++;
      if (errors < 20)
        $display("tb_fe: FAIL edge %0d %s seen %0d wanted %0d", edge_count, name, seen, wanted);
    end
  endtask

  function automatic longint signed6(logic [5:0] v);
    return longint'($signed(v));
  endfunction

  // compare the cycle after each edge with the model
  task automatic step(bit check);
    int pins;
    pins = {24'd0, fe_i, fe_q};
    @(posedge clk);
    edge_count++;
    if (check) begin
      fem_edge(pins, fe_realign, fe_phase, fe_dc_enable, fe_dc_freeze, fe_dc_shift, fe_agc_window,
               fe_agc_threshold, fe_agc_target, fe_agc_hysteresis, fe_agc_gain_min, fe_agc_gain_max,
               fe_agc_freeze, fe_agc_manual, fe_agc_manual_gain, fe_exclude);
    end
    @(negedge clk);
    if (check) begin
      expect_value("sample_valid", sample_valid, fem_get(0));
      expect_value("slot", slot, fem_get(1));
      expect_value("sample_index", sample_index, fem_get(2));
      if (fem_get(13) != 0) begin
        expect_value("sample_i", signed6(sample_i), fem_get(3));
        expect_value("sample_q", signed6(sample_q), fem_get(4));
      end
      expect_value("fe_agc_gain", fe_agc_gain, fem_get(5));
      expect_value("fe_aligned", fe_aligned, fem_get(6));
      expect_value("fe_change_position", fe_change_position, fem_get(7));
      expect_value("fe_agc_count", fe_agc_count, fem_get(8));
      expect_value("fe_dc_i", signed6(fe_dc_i), fem_get(9));
      expect_value("fe_dc_q", signed6(fe_dc_q), fem_get(10));
      expect_value("fe_aligned_event", fe_aligned_event, fem_get(11));
      expect_value("fe_agc_window_event", fe_agc_window_event, fem_get(12));
      if (sample_valid) samples_seen++;
      if (fe_agc_window_event) windows_seen++;
    end
    // next front-end value
    if (!constant_input && ((edge_count + 1) % 8 == change_position ||
                            (edge_count + 1) % 8 == second_position)) begin
      if (toggle_input) begin
        fe_i = ~fe_i;
      end else begin
        fe_i = draw(dc_offset_i);
        fe_q = draw(dc_offset_q);
      end
    end
    if (fe_realign) alignment_base = edge_count + 1;
    fe_realign = 1'b0;
    fe_exclude = (int'($urandom_range(99, 0)) < exclude_pct);
  endtask

  task automatic wait_for_slot(int wanted);
    while (slot != 3'(wanted)) step(1);
  endtask

  task automatic reset_dut(int cycles);
    rst_n = 1'b0;
    repeat (cycles) step(0);
    rst_n = 1'b1;
    alignment_base = edge_count + 1;
    fem_reset();
  endtask

  // configuration that moves now and then
  task automatic shuffle_config();
    fe_dc_enable = ($urandom_range(0, 5) != 0);
    fe_dc_freeze = ($urandom_range(0, 5) == 0);
    fe_dc_shift = 5'($urandom_range(0, 27));
    fe_agc_window = 5'($urandom_range(0, 7));
    fe_agc_threshold = 4'($urandom_range(2, 9));
    fe_agc_target = 22'($urandom_range(0, 40));
    fe_agc_hysteresis = 22'($urandom_range(0, 8));
    fe_agc_gain_min = 6'($urandom_range(0, 30));
    fe_agc_gain_max = 6'($urandom_range(25, 63));
    fe_agc_freeze = ($urandom_range(0, 6) == 0);
    fe_agc_manual = ($urandom_range(0, 6) == 0);
    fe_agc_manual_gain = 6'($urandom);
    fe_phase = 3'($urandom_range(1, 7));
  endtask

  task automatic run_random(int cycles, bit with_realign);
    int next_shuffle;
    int next_realign;
    next_shuffle = 3000;
    next_realign = with_realign ? int'($urandom_range(2000, cycles / 2)) : cycles;
    for (int c = 0; c < cycles; c++) begin
      if (c == next_shuffle) begin
        shuffle_config();
        next_shuffle = c + int'($urandom_range(200, 4000));
        if ($urandom_range(0, 3) == 0) begin
          dc_offset_i = int'($urandom_range(0, 6)) - 3;
          dc_offset_q = int'($urandom_range(0, 6)) - 3;
        end
      end
      if (c == next_realign) begin
        fe_realign = 1'b1;
        if ($urandom_range(0, 1) == 0) change_position = int'($urandom_range(0, 7));
        next_realign = c + int'($urandom_range(1500, 6000));
        if (next_realign > cycles - 2200) next_realign = cycles;
        realigns++;
      end
      step(1);
    end
  endtask

  // bounds of TARGET + HYSTERESIS at 2^22 or more, and of TARGET - HYSTERESIS below 0
  localparam int BOUND_CASES = 5;
  localparam int BOUND_TARGET[BOUND_CASES] = '{'h3fffff, 10, 'h200000, 'h3fffff, 0};
  localparam int BOUND_HYST[BOUND_CASES] = '{1, 'h3ffff8, 'h200000, 'h3fffff, 'h3fffff};
  int bound_up_windows = 0;
  int bound_level_windows = 0;

  task automatic agc_bounds();
    change_position = 2;
    dc_offset_i = 0;
    dc_offset_q = 0;
    exclude_pct = 10;
    reset_dut(3);
    repeat (2200) step(1);
    fe_agc_threshold = 4'd2;
    fe_agc_gain_min  = 6'd0;
    fe_agc_gain_max  = 6'd63;
    for (int round = 0; round < 4 * BOUND_CASES; round++) begin
      longint lower, upper;

      // ordinary bounds move the gain off its limits
      fe_agc_window = 5'd4;
      fe_agc_target = round % 2 == 0 ? 22'd0 : 22'd32;
      fe_agc_hysteresis = 22'd0;
      repeat (int'($urandom_range(300, 1500))) step(1);

      fe_agc_target = 22'(BOUND_TARGET[round%BOUND_CASES]);
      fe_agc_hysteresis = 22'(BOUND_HYST[round%BOUND_CASES]);
      fe_agc_window = 5'($urandom_range(4, 5));
      lower = longint'(fe_agc_target) - longint'(fe_agc_hysteresis);
      upper = longint'(fe_agc_target) + longint'(fe_agc_hysteresis);
      for (int c = 0; c < 3000; c++) begin
        step(1);
        // a step down would show while the gain is above its minimum
        if (c >= 8 && fe_agc_window_event && fem_get(5) > longint'(fe_agc_gain_min)) begin
          if (longint'(fe_agc_count) < lower) bound_up_windows++;
          else if (longint'(fe_agc_count) <= upper) bound_level_windows++;
        end
      end
    end
    $display("tb_fe: wide AGC bounds: %0d windows below TARGET - HYSTERESIS, %0d inside the band",
             bound_up_windows, bound_level_windows);
    if (bound_up_windows < 40 || bound_level_windows < 150) begin
      errors++;
      $display("tb_fe: FAIL too few windows with wide bounds");
    end
  endtask

  initial begin
    int seed;
    int last_gain;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    if ($test$plusargs("agc_bounds")) begin
      agc_bounds();
      finish_run(0);
    end

    // scenario 1: random data, moving configuration, realigns at random times
    for (int run = 0; run < 3; run++) begin
      change_position = int'($urandom_range(0, 7));
      second_position = -1;
      constant_input = 0;
      dc_offset_i = 2;
      dc_offset_q = -3;
      fe_phase = 3'($urandom_range(1, 7));
      exclude_pct = (run == 0) ? 0 : 25;
      reset_dut(5);
      run_random(24000, run != 0);
      if (fe_change_position != 3'(relative(change_position))) begin
        errors++;
        $display("tb_fe: FAIL change position %0d, front end changes at %0d", fe_change_position,
                 change_position);
      end
    end

    // the time base carry into its upper half; the count is preset because 2^32
    // samples are out of reach in simulation, so this run leaves out the bound
    // checker, whose index assertion the preset breaks
    if ($test$plusargs("carry")) begin
      change_position = 1;
      reset_dut(2);
      repeat (2200) step(1);
      wait_for_slot(3);
      dut.next_low_reg = 32'hfffffff0;
      fem_set_next_index(64'h00000000fffffff0);
      repeat (400) step(1);
      if (sample_index[63:32] != 32'd1) begin
        errors++;
        $display("tb_fe: FAIL sample index did not carry (%h)", sample_index);
      end
      finish_run(0);
    end

    exclude_pct = 0;

    // scenario 2: constant input, no transition
    constant_input = 1;
    fe_i = 4'd3;
    fe_q = 4'd12;
    fe_phase = 3'd3;
    reset_dut(3);
    run_random(2500, 0);
    if (!fe_aligned || fe_change_position != 3'd0) begin
      errors++;
      $display("tb_fe: FAIL constant input gave position %0d", fe_change_position);
    end

    // scenario 3: equal counts at positions 6 and 2, the lower wins
    constant_input = 0;
    change_position = 6;
    second_position = 2;
    toggle_input = 1;
    reset_dut(4);
    run_random(2600, 0);
    if (fe_change_position != 3'(relative(6) < relative(2) ? relative(6) : relative(2))) begin
      errors++;
      $display("tb_fe: FAIL tie gave position %0d", fe_change_position);
    end
    toggle_input = 0;
    second_position = -1;

    // scenario 4: gain steps against the limits in automatic mode
    change_position = 5;
    reset_dut(2);
    fe_agc_manual = 1'b0;
    fe_agc_freeze = 1'b0;
    fe_agc_window = 5'd4;
    fe_agc_threshold = 4'd1;
    fe_agc_target = 22'd0;
    fe_agc_hysteresis = 22'd0;
    fe_agc_gain_min = 6'd28;
    fe_agc_gain_max = 6'd63;
    last_gain = fe_agc_gain;
    for (int c = 0; c < 6000; c++) begin
      step(1);
      if (fe_agc_gain != last_gain) gain_changes++;
      last_gain = fe_agc_gain;
    end
    if (fe_agc_gain != 6'd28) begin
      errors++;
      $display("tb_fe: FAIL gain did not settle at the lower limit (%0d)", fe_agc_gain);
    end

    // scenario 5: a realign sampled at the edge that ends the alignment
    change_position = 3;
    reset_dut(2);
    repeat (2058) step(1);
    fe_realign = 1'b1;
    change_position = 7;
    step(1);
    if (fe_aligned || fe_change_position != 3'd0) begin
      errors++;
      $display("tb_fe: FAIL the cut alignment still took effect");
    end
    repeat (2100) step(1);
    if (!fe_aligned || fe_change_position != 3'(relative(7))) begin
      errors++;
      $display("tb_fe: FAIL no alignment after the cut one");
    end

    // scenario 6: an upward step from the top word is clamped to a lower maximum
    fe_agc_manual = 1'b1;
    fe_agc_manual_gain = 6'd63;
    fe_agc_threshold = 4'd15;
    fe_agc_target = 22'd10;
    fe_agc_gain_max = 6'd40;
    repeat (300) step(1);
    fe_agc_manual = 1'b0;
    repeat (200) step(1);
    if (fe_agc_gain != 6'd40) begin
      errors++;
      $display("tb_fe: FAIL gain above the maximum was not clamped (%0d)", fe_agc_gain);
    end

    finish_run(1);
  end

  task automatic finish_run(bit full);
    if (full && (samples_seen < 5000 || windows_seen < 100 || gain_changes < 4 || realigns < 4 ||
                 fem_get(
            14
        ) < 300)) begin
      errors++;
      $display(
          "tb_fe: FAIL too little activity (%0d samples, %0d windows, %0d gain steps, %0d excluded)",
          samples_seen, windows_seen, gain_changes, fem_get(14));
    end
    $display("tb_fe: %0d checks, %0d samples, %0d excluded, %0d windows, %0d errors", checks,
             samples_seen, fem_get(14), windows_seen, errors);
    if (errors == 0) $display("TEST PASSED");
    if (errors != 0) $error("tb_fe failed");
    $finish;
  endtask

endmodule
