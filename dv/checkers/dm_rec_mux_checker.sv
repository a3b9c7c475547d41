module dm_rec_mux_checker #(
    parameter int SOURCES = 2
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
  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_room && (open_record ? (s_valid & owner_mask) != '0 : s_valid != '0) |->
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
      s_valid[i] && !s_ready[i] |=> s_valid[i] && $stable(
        s_data[64*i+:64]
    ) && $stable(
        s_last[i]
    ));
  end

  // a record starts in the cycle after the last beat of the one before
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) accepted != '0 && !open_record && $past(
      (accepted & s_last) != '0
  ));

endmodule
