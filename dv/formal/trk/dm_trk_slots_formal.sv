module dm_trk_slots_formal #(
    parameter int GROUP = 1
) (
    input       clk,
    input       rst_n,
    input       dump_valid,
    input [2:0] dump_channel,
    input       dump_start,
    input       restart_valid,
    input [4:0] restart_channel,
    input [4:0] run_cycles,
    input       feed_hold
);

  `include "dm_defs.vh"

  localparam int CHANNELS = 8;
  localparam int READ_GAP = 16;
  localparam int RUN_MAX = 24;
  localparam int START_BIT = 611 + `DM_DUMP_START;
  // reach every channel in one lap after the read gap, plus the read-to-dispatch
  // pipeline and one cycle lost to a slot write
  localparam int IDLE_BOUND = READ_GAP + CHANNELS + 3;

  wire         disp_valid;
  wire [  4:0] disp_channel;
  wire [618:0] disp_entry;
  wire         disp_stale;
  wire [  7:0] stale;
  wire         overrun;
  wire [  4:0] overrun_channel;
  logic        core_ready;

  dm_trk_slots #(
      .ENGINES(1)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dump_valid     (dump_valid),
      .dump_channel   ({2'b00, dump_channel}),
      .dump_entry     (619'(dump_start) << START_BIT),
      .core_ready     (core_ready),
      .feed_hold      (feed_hold),
      .restart_valid  (restart_valid),
      .restart_channel(restart_channel),
      .disp_valid     (disp_valid),
      .disp_channel   (disp_channel),
      .disp_entry     (disp_entry),
      .disp_stale     (disp_stale),
      .stale          (stale),
      .overrun        (overrun),
      .overrun_channel(overrun_channel)
  );

  // reset in the first cycle
  logic past_valid = 1'b0;
  logic past_rst_n = 1'b0;
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst_n <= rst_n;
  end

  assume_reset_first :
  assume property (@(posedge clk) past_valid || !rst_n);

  wire checking = past_valid && past_rst_n && rst_n;

  // the engine dumps at most every other cycle
  logic dump_before;
  always_ff @(posedge clk) dump_before <= dump_valid;

  assume_dump_rate :
  assume property (@(posedge clk) !(dump_valid && dump_before));

  // the sequencer is busy for 1 to RUN_MAX cycles after each dispatch
  logic [4:0] run_left;
  always_ff @(posedge clk) begin
    if (!rst_n) run_left <= '0;
    else if (disp_valid) run_left <= run_cycles;
    else if (run_left != '0) run_left <= run_left - 1'b1;
  end
  assign core_ready = run_left == '0;

  assume_run :
  assume property (@(posedge clk) run_cycles != '0 && run_cycles <= RUN_MAX);

  // dumps stored and not yet dispatched, per channel; a dump that is dropped
  // or replaces another shows overrun two cycles after it came
  logic [1:0] arrive_valid;
  logic [1:0][2:0] arrive_channel;
  logic [CHANNELS-1:0][1:0] waiting;
  logic       any_waiting;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrive_valid <= '0;
      for (int c = 0; c < CHANNELS; c++) waiting[c] <= '0;
    end else begin
      arrive_valid <= {arrive_valid[0], dump_valid};
      for (int c = 0; c < CHANNELS; c++) begin
        waiting[c] <= waiting[c] + 2'(arrive_valid[1] && !overrun && arrive_channel[1] == c) -
                      2'(disp_valid && disp_channel == c);
      end
    end
    arrive_channel[0] <= dump_channel;
    arrive_channel[1] <= arrive_channel[0];
  end

  always_comb begin
    any_waiting = 1'b0;
    for (int c = 0; c < CHANNELS; c++) any_waiting = any_waiting || waiting[c] != '0;
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    // two entries per channel at most
    if (GROUP == 1) begin : g_assert_entries
      assert_entries :
      assert property (@(posedge clk) !checking || waiting[c] <= 2'd2);
    end

    // round robin: while a dump of this channel waits, every other channel is
    // dispatched at most once before it
    logic [4:0] others;
    always_ff @(posedge clk) begin
      if (!rst_n || waiting[c] == '0 || (disp_valid && disp_channel == c)) others <= '0;
      else if (disp_valid) others <= others + 1'b1;
    end

    if (GROUP == 1) begin : g_assert_round_robin
      assert_round_robin :
      assert property (@(posedge clk) !checking || others <= 5'(CHANNELS - 1));
    end
  end

  // induction helpers: the reference counts follow the entries, the dump in
  // dispatch and the arrivals not yet counted
  wire dispatching = dut.read_pending_reg || disp_valid;

  if (GROUP == 1 || GROUP == 2) begin : g_assert_helpers
    assert_pipeline :
    assert property (@(posedge clk) !checking || (dut.pointer_reg < 5'(CHANNELS) && disp_channel < 5'(CHANNELS) &&
                     !(dut.read_pending_reg && disp_valid) && (!dispatching || (dut.wait_core_reg && core_ready)) &&
                     (!dut.wait_core_reg || dispatching || !core_ready) &&
                     arrive_valid[0] == dut.in_valid_reg[0] && arrive_channel[0] == dut.in_channel_reg[2:0] &&
                     arrive_channel[1] == overrun_channel[2:0]));

    for (genvar c = 0; c < CHANNELS; c++) begin : g_count
      wire arriving = arrive_valid[1] && !overrun && arrive_channel[1] == c;
      wire leaving = dispatching && disp_channel == c;

      assert_waiting :
      assert property (@(posedge clk) !checking ||
                       3'(waiting[c]) + 3'(arriving) == 3'(dut.occ0_reg[c]) + 3'(dut.occ1_reg[c]) + 3'(leaving));

      begin : g_lap
        assert_lap :
        assert property (@(posedge clk) !checking || waiting[c] == '0 || leaving ||
                         8'(g_channel[c].others) + 8'(dispatching) + 8'(3'(c - dut.pointer_reg[2:0])) <= 8'(CHANNELS - 1));
      end
    end
  end

  if (GROUP == 1) begin : g_assert_dispatch_channel
    assert_dispatch_channel :
    assert property (@(posedge clk) !checking || !disp_valid || (disp_channel < CHANNELS &&
                     waiting[disp_channel[2:0]] != '0));
  end

  // an idle sequencer gets a waiting dump within the bound, counted in cycles
  // in which the feed is not held
  logic [5:0] idle;
  always_ff @(posedge clk) begin
    if (!rst_n || !core_ready || feed_hold || !any_waiting || disp_valid) idle <= '0;
    else if (idle != 6'h3f) idle <= idle + 1'b1;
  end

  if (GROUP == 2) begin : g_assert_idle_bound
    assert_idle_bound :
    assert property (@(posedge clk) !checking || idle <= 6'(IDLE_BOUND));
  end

endmodule
