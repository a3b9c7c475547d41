module dm_trk_checker #(
    parameter ENGINES = 4
) (
    input                   clk,
    input                   rst_n,
    input [    ENGINES-1:0] upd_valid,
    input [  5*ENGINES-1:0] upd_channel,
    input [  2*ENGINES-1:0] upd_jump,
    input                   m_rec_valid,
    input                   m_rec_ready,
    input [           63:0] m_rec_data,
    input                   m_rec_last,
    input                   m_evt_valid,
    input                   m_evt_ready,
    input [           63:0] m_evt_data,
    input                   m_evt_last,
    input                   core_ready,
    input                   feed_hold,
    input                   disp_valid,
    input                   rec_load,
    input                   rec_busy,
    input                   lock_push,
    input [            7:0] lock_code,
    input                   lock_room,
    input                   feed_valid,
    input                   disp_stale,
    input [  8*ENGINES-1:0] restart_hit,
    input [           31:0] trk_stale,
    input [            6:0] step_reg,
    input [    ENGINES-1:0] dump_valid,
    input [  5*ENGINES-1:0] dump_channel,
    input [    ENGINES-1:0] dump_overrun,
    input [            4:0] disp_channel
);

  localparam [6:0] S_PARTIAL = 7'd67;

  int rec_beat;
  int evt_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_beat <= 0;
      evt_beat <= 0;
    end else begin
      if (m_rec_valid && m_rec_ready) rec_beat <= m_rec_last ? 0 : rec_beat + 1;
      if (m_evt_valid && m_evt_ready) evt_beat <= m_evt_last ? 0 : evt_beat + 1;
    end
  end

  // record streams hold their beat until accepted
  // Rules that reach past their first cycle take rst_n as sampled in the
  // antecedent, because a one-cycle reset ends at the edge that starts an
  // attempt on the reset cycle's values.
  a_rec_hold: assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(m_rec_data) && $stable(m_rec_last));
  a_evt_hold: assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_evt_valid && !m_evt_ready |=> m_evt_valid && $stable(m_evt_data) && $stable(m_evt_last));

  // record lengths and headers
  a_rec_last: assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid |-> m_rec_last == (rec_beat == 15));
  a_evt_last: assert property (@(posedge clk) disable iff (!rst_n)
      m_evt_valid |-> m_evt_last == (evt_beat == 7));
  a_rec_header: assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid && rec_beat == 0 |-> m_rec_data[3:0] == 4'd2 && m_rec_data[8] == 1'b0 &&
      m_rec_data[63:32] == 32'd0);
  a_evt_header: assert property (@(posedge clk) disable iff (!rst_n)
      m_evt_valid && evt_beat == 0 |-> m_evt_data[3:0] == 4'd4 && m_evt_data[15:8] == 8'd0 &&
      m_evt_data[63:32] == 32'd0);

  // one update per cycle and a legal jump
  a_upd_onehot: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(upd_valid));
  generate
    for (genvar e = 0; e < ENGINES; e++) begin : g_jump
      a_jump_code: assert property (@(posedge clk) disable iff (!rst_n)
          upd_valid[e] |-> upd_jump[2*e+:2] != 2'd3);
      a_upd_engine: assert property (@(posedge clk) disable iff (!rst_n)
          upd_valid[e] |-> ENGINES == 1 || upd_channel[5*e+3+:2] == e);
    end
  endgenerate

  // internal handshakes
  a_dispatch_idle: assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid |-> core_ready);
  a_record_free: assert property (@(posedge clk) disable iff (!rst_n)
      rec_load |-> !rec_busy);
  a_lock_room: assert property (@(posedge clk) disable iff (!rst_n)
      lock_push |-> $past(lock_room) || $past(lock_push));
  a_lock_code: assert property (@(posedge clk) disable iff (!rst_n)
      lock_push |-> lock_code >= 8'h10 && lock_code <= 8'h13);

  // dump feed, one beat per dispatch of a dump that is not stale and at least
  // 16 cycles between beats
  a_feed_dispatch: assert property (@(posedge clk) disable iff (!rst_n)
      feed_valid == $past(rst_n && disp_valid && !disp_stale));
  a_feed_gap: assert property (@(posedge clk) disable iff (!rst_n)
      feed_valid |=> !feed_valid [* 15]);

  // restarts: a stale dump takes the record path only, and no update leaves for
  // a channel that was restarted before its run ended
  generate
    for (genvar c = 0; c < 8 * ENGINES; c++) begin : g_restart
      a_restart_stale: assert property (@(posedge clk) disable iff (!rst_n)
          rst_n && restart_hit[c] |=> trk_stale[c]);
    end
  endgenerate
  a_stale_record_only: assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && disp_valid && disp_stale |=> step_reg == S_PARTIAL);
  // The flags of the cycle before are registered whole and indexed by the channel of the
  // update, because $past of an indexed wire would index with the previous cycle's channel.
  logic [          31:0] stale_before;
  logic [8*ENGINES-1:0] restart_before;
  always @(posedge clk) begin
    stale_before   <= trk_stale;
    restart_before <= restart_hit;
  end

  generate
    for (genvar e = 0; e < ENGINES; e++) begin : g_stale
      a_update_fresh: assert property (@(posedge clk) disable iff (!rst_n)
          upd_valid[e] |-> !stale_before[upd_channel[5*e+:5]] &&
          !restart_before[upd_channel[5*e+:5]]);
    end
  endgenerate

  // no unknowns on control outputs
  a_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({upd_valid, m_rec_valid, m_evt_valid, feed_valid}));

  // formal rules, also proved in dv/formal/trk

  // dumps stored and not yet dispatched, per channel; a dump that is dropped
  // or replaces another shows overrun two cycles after it came
  localparam int CHANNELS = 8 * ENGINES;
  localparam int READ_GAP = 16;
  localparam int IDLE_BOUND = READ_GAP + CHANNELS + 3;

  logic [ENGINES-1:0] arrive_valid[2];
  logic [5*ENGINES-1:0] arrive_channel[2];
  logic [ENGINES-1:0] dump_before;
  int waiting[CHANNELS];
  int any_waiting;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrive_valid[0] <= '0;
      arrive_valid[1] <= '0;
      for (int c = 0; c < CHANNELS; c++) waiting[c] <= 0;
    end else begin
      arrive_valid[0] <= dump_valid;
      arrive_valid[1] <= arrive_valid[0];
      for (int c = 0; c < CHANNELS; c++) begin
        int count;
        count = waiting[c];
        for (int e = 0; e < ENGINES; e++) begin
          if (arrive_valid[1][e] && !dump_overrun[e] && int'(arrive_channel[1][5*e+:5]) == c)
            count++;
        end
        if (disp_valid && int'(disp_channel) == c) count--;
        waiting[c] <= count;
      end
    end
    arrive_channel[0] <= dump_channel;
    arrive_channel[1] <= arrive_channel[0];
    dump_before <= dump_valid;
  end

  always_comb begin
    any_waiting = 0;
    for (int c = 0; c < CHANNELS; c++) if (waiting[c] != 0) any_waiting = 1;
  end

  a_dispatch_waiting: assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid |-> int'(disp_channel) < CHANNELS && waiting[int'(disp_channel) % CHANNELS] > 0);

  // an idle sequencer gets a waiting dump within the bound while no engine
  // dumps in two cycles running and the feed is not held
  int idle;
  always_ff @(posedge clk) begin
    if (!rst_n || !core_ready || feed_hold || any_waiting == 0 || disp_valid ||
        (dump_valid & dump_before) != '0)
      idle <= 0;
    else idle <= idle + 1;
  end

  a_idle_bound: assert property (@(posedge clk) disable iff (!rst_n) idle <= IDLE_BOUND);

  generate
    for (genvar c = 0; c < CHANNELS; c++) begin : g_round_robin
      int others;
      always_ff @(posedge clk) begin
        if (!rst_n || waiting[c] == 0 || (disp_valid && int'(disp_channel) == c)) others <= 0;
        else if (disp_valid) others <= others + 1;
      end

      a_entries: assert property (@(posedge clk) disable iff (!rst_n) waiting[c] <= 2);

      // while a dump of this channel waits, every other channel is dispatched
      // at most once before it
      a_round_robin: assert property (@(posedge clk) disable iff (!rst_n) others <= CHANNELS - 1);
    end
  endgenerate

  c_rec_stall: cover property (@(posedge clk) disable iff (!rst_n) m_rec_valid && !m_rec_ready);
  c_lock_event: cover property (@(posedge clk) disable iff (!rst_n) lock_push);
  c_feed_gap: cover property (@(posedge clk) disable iff (!rst_n) feed_valid ##16 feed_valid);
  c_stale_dump: cover property (@(posedge clk) disable iff (!rst_n) disp_valid && disp_stale);

endmodule

bind dm_trk dm_trk_checker #(
    .ENGINES(ENGINES)
) u_dm_trk_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .upd_valid  (upd_valid),
    .upd_channel(upd_channel),
    .upd_jump   (upd_jump),
    .m_rec_valid(m_rec_valid),
    .m_rec_ready(m_rec_ready),
    .m_rec_data (m_rec_data),
    .m_rec_last (m_rec_last),
    .m_evt_valid(m_evt_valid),
    .m_evt_ready(m_evt_ready),
    .m_evt_data (m_evt_data),
    .m_evt_last (m_evt_last),
    .core_ready (core_ready),
    .feed_hold  (feed_hold),
    .disp_valid (disp_valid),
    .rec_load   (rec_load),
    .rec_busy   (rec_busy),
    .lock_push  (lock_push),
    .lock_code  (lock_code),
    .lock_room  (lock_room),
    .feed_valid (feed_valid),
    .disp_stale (disp_stale),
    .restart_hit(restart_hit),
    .trk_stale  (trk_stale),
    .step_reg   (step_reg),
    .dump_valid (dump_valid),
    .dump_channel(dump_channel),
    .dump_overrun(trk_dump_overrun),
    .disp_channel(disp_channel)
);
