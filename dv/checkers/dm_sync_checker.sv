module dm_sync_checker #(
    parameter int ENGINES = 4
) (
    input                 clk,
    input                 rst_n,
    input                 feed_valid,
    input                 feed_hold,
    input                 close_go,
    input [8*ENGINES-1:0] mark_live,
    input [          4:0] feed_channel,
    input [          7:0] feed_flags,
    input [          7:0] feed_slews,
    input [         31:0] sync_done,
    input                 sync_step_valid,
    input                 sync_slew_valid,
    input                 sync_slew_ready,
    input [          4:0] sync_slew_channel,
    input [         31:0] sync_slew_chips,
    input                 sync_irq,
    input                 m_rec_valid,
    input                 m_rec_ready,
    input [         63:0] m_rec_data,
    input                 m_rec_last
);

  localparam int NCH = 8 * ENGINES;
  localparam int SLEWED = 5;

  wire         rec_fire = m_rec_valid && m_rec_ready;
  wire         slew_fire = sync_slew_valid && sync_slew_ready;

  // slew seen applied on the feed
  logic [31:0] armed;
  logic [31:0] applied;
  logic [ 7:0] last_slews                                     [32];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed   <= '0;
      applied <= '0;
    end else begin
      for (int c = 0; c < 32; c++) begin
        if ($rose(sync_done[c])) applied[c] <= 1'b0;
      end
      if (feed_valid) begin
        last_slews[feed_channel] <= feed_slews;
        if (armed[feed_channel] && (feed_flags[SLEWED] || feed_slews != last_slews[feed_channel])) begin
          applied[feed_channel] <= 1'b1;
          armed[feed_channel]   <= 1'b0;
        end
      end
      if (slew_fire) armed[sync_slew_channel] <= 1'b1;
    end
  end

  // record beats and symbol numbers
  logic [ 2:0] beat;
  logic        symbol_record;
  logic        symbol_loss;
  logic [ 4:0] record_channel;
  logic [ 4:0] record_count;
  logic [31:0] next_number    [32];
  logic [31:0] number_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat         <= '0;
      number_known <= '0;
    end else if (rec_fire) begin
      beat <= beat + 1'b1;
      if (beat == 3'd0) begin
        symbol_record  <= m_rec_data[3:0] == 4'd5;
        symbol_loss    <= m_rec_data[10];
        record_channel <= m_rec_data[28:24];
        record_count   <= m_rec_data[20:16];
      end
      if (beat == 3'd2 && symbol_record) begin
        next_number[record_channel]  <= m_rec_data[31:0] + 32'(record_count);
        number_known[record_channel] <= 1'b1;
      end
    end
  end

  // beat spacing
  // The state RAM and the record writes of a beat use their ports until the
  // next beat may start, so beats closer than 16 cycles would collide there.
  localparam int BEAT_GAP = 16;
  logic [4:0] since_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_beat <= 5'(BEAT_GAP);
    end else if (feed_valid) begin
      since_beat <= 5'd1;
    end else if (since_beat != 5'(BEAT_GAP)) begin
      since_beat <= since_beat + 1'b1;
    end
  end

  a_beat_gap :
  assert property (@(posedge clk) disable iff (!rst_n) feed_valid |-> since_beat == 5'(BEAT_GAP));

  // close beats share the pipeline, so every beat, fed or not, is 16 cycles
  // from the one before
  logic [4:0] since_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_any <= 5'(BEAT_GAP);
    end else if (feed_valid || close_go) begin
      since_any <= 5'd1;
    end else if (since_any != 5'(BEAT_GAP)) begin
      since_any <= since_any + 1'b1;
    end
  end

  a_close_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    (feed_valid || close_go) |-> since_any == 5'(BEAT_GAP) && !(feed_valid && close_go));

  // A channel whose record waits for a close beat is served after the pipeline
  // drains (19 cycles) and after at most one close beat of each other channel,
  // because no feed beat can reopen a record while the feed is held.
  localparam int LIVE_LIMIT = 19 + BEAT_GAP * 31;

  for (genvar c = 0; c < NCH; c++) begin : g_close_wait
    int waited;

    always_ff @(posedge clk) begin
      if (!rst_n || !mark_live[c]) waited <= 0;
      else waited <= waited + 1;
    end

    a_close_wait :
    assert property (@(posedge clk) disable iff (!rst_n) waited <= LIVE_LIMIT);
  end

  // A feed beat follows its read by three cycles, and no read starts while the
  // feed is held, so a close beat never meets a feed beat.
  a_feed_hold :
  assert property (@(posedge clk) disable iff (!rst_n) feed_valid |-> !$past(feed_hold, 3));

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_rec_valid && !sync_slew_valid && !sync_step_valid && !sync_irq);

  // record port
  // The hold rules take rst_n as sampled in the antecedent, because a one-cycle
  // reset ends at the edge that starts an attempt on the reset cycle's values.
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      m_rec_data
  ) && $stable(
      m_rec_last
  ));

  a_rec_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid |-> m_rec_last == (beat == 3'd7));

  a_rec_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_rec_valid && beat == 3'd0 |-> m_rec_data[63:32] == 32'd0 &&
      (m_rec_data[3:0] == 4'd4 || m_rec_data[3:0] == 4'd5) && 32'(m_rec_data[28:24]) < NCH);

  a_symbol_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_rec_valid && beat == 3'd0 && m_rec_data[3:0] == 4'd5 |->
      m_rec_data[20:16] >= 5'd1 && m_rec_data[20:16] <= 5'd16);

  a_symbol_number :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_rec_valid && beat == 3'd2 && symbol_record && !symbol_loss && number_known[record_channel] |->
      m_rec_data[31:0] == next_number[record_channel]);

  // slew request
  a_slew_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && sync_slew_valid && !sync_slew_ready |=> sync_slew_valid && $stable(
      sync_slew_channel
  ) && $stable(
      sync_slew_chips
  ));

  a_slew_whole :
  assert property (@(posedge clk) disable iff (!rst_n) sync_slew_valid |-> $signed(
      sync_slew_chips
  ) % 4092 == 0 && 32'(sync_slew_channel) < NCH);

  // carrier step and interrupt pulses
  a_step_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sync_step_valid |=> !sync_step_valid);

  a_irq_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sync_irq |=> !sync_irq);

  // sync only after the slew is seen applied
  genvar channel;
  generate
    for (channel = 0; channel < 32; channel++) begin : g_channel
      a_done_after_slew :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          sync_done[channel]
      ) |-> applied[channel] && channel < NCH);
    end
  endgenerate

  // cover points
  c_sync_done :
  cover property (@(posedge clk) disable iff (!rst_n) sync_done);

  c_carrier_step :
  cover property (@(posedge clk) disable iff (!rst_n) sync_step_valid);

  c_slew_held :
  cover property (@(posedge clk) disable iff (!rst_n) sync_slew_valid && !sync_slew_ready);

  c_record_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_rec_valid && !m_rec_ready);

endmodule
