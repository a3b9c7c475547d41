module dm_rec_mux_checker #(
    parameter int SOURCES   = 2,
    parameter int MAX_BEATS = 16
) (
    input                  clk,
    input                  rst_n,
    input [   SOURCES-1:0] s_valid,
    input [   SOURCES-1:0] s_ready,
    input [64*SOURCES-1:0] s_data,
    input [   SOURCES-1:0] s_last,
    input                  m_valid,
    input                  m_ready,
    input [          63:0] m_data,
    input                  m_last,
    input                  buffer_room
);

  wire  [SOURCES-1:0] accepted = s_valid & s_ready;

  logic               open_record;
  int                 owner;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_record <= 1'b0;
      owner       <= 0;
    end else begin
      for (int i = 0; i < SOURCES; i++) begin
        if (accepted[i]) begin
          open_record <= !s_last[i];
          owner       <= i;
        end
      end
    end
  end

  wire [SOURCES-1:0] owner_mask = open_record ? SOURCES'(1) << owner : '0;

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_valid && s_ready == '0);

  // one grant at a time, held by a record from its first beat to its last
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(s_ready));

  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_record |-> (s_ready & ~owner_mask) == '0);

  a_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_record |-> (accepted & ~owner_mask) == '0);

  // a waiting beat is taken whenever the output buffer has room
  // The ready and m_valid gating of the reset reaches these rules in the reset
  // cycle of a one-cycle reset, whose attempt its last edge starts, so they
  // take rst_n as sampled.
  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && buffer_room && (open_record ? (s_valid & owner_mask) != '0 : s_valid != '0) |->
      accepted != '0);

  // output held until taken
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ) && $stable(
      m_last
  ));

  // source contract
  for (genvar i = 0; i < SOURCES; i++) begin : g_source
    a_source_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && s_valid[i] && !s_ready[i] |=> s_valid[i] && $stable(
        s_data[64*i+:64]
    ) && $stable(
        s_last[i]
    ));
  end

  // formal rules, also proved in dv/formal/rec_mux

  // records of at most MAX_BEATS beats, a source contract
  int in_beat[SOURCES];
  always_ff @(posedge clk) begin
    for (int i = 0; i < SOURCES; i++) begin
      if (!rst_n) in_beat[i] <= 0;
      else if (accepted[i]) in_beat[i] <= s_last[i] ? 0 : in_beat[i] + 1;
    end
  end

  // beats taken and not yet shown, in order
  logic [64:0] taken_beats[2];
  int taken_count;
  wire out_fire = m_valid && m_ready;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_count <= 0;
    end else begin
      logic [64:0] beats[2];
      int count;
      beats = taken_beats;
      count = taken_count;
      if (out_fire && count > 0) begin
        beats[0] = beats[1];
        count = count - 1;
      end
      for (int i = 0; i < SOURCES; i++) begin
        if (accepted[i]) begin
          if (count < 2) beats[count] = {s_last[i], s_data[64*i+:64]};
          count = count + 1;
        end
      end
      taken_beats <= beats;
      taken_count <= count;
    end
  end

  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid |-> taken_count > 0 && {m_last, m_data} == taken_beats[0]);

  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> taken_count <= 2 && m_valid == (taken_count > 0));

  for (genvar i = 0; i < SOURCES; i++) begin : g_fair
    a_record_length :
    assert property (@(posedge clk) disable iff (!rst_n)
      s_valid[i] && in_beat[i] == MAX_BEATS - 1 |-> s_last[i]);

    // a source waiting at a record start is served before the others pass
    // more than (SOURCES - 1) * MAX_BEATS beats
    int others;
    wire waiting = s_valid[i] && !(open_record && owner == i);
    always_ff @(posedge clk) begin
      if (!rst_n || !waiting || accepted[i]) others <= 0;
      else if (accepted != '0) others <= others + 1;
    end

    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) others <= (SOURCES - 1) * MAX_BEATS);
  end

  // a record starts in the cycle after the last beat of the one before
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) accepted != '0 && !open_record && $past(
      (accepted & s_last) != '0
  ));

endmodule
