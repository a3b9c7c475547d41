module dm_time_checker #(
    parameter ENGINES = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  sample_valid,
    input logic [          63:0] sample_index,
    input logic                  latch_now,
    input logic [   ENGINES-1:0] latch_valid,
    input logic [ 5*ENGINES-1:0] latch_channel,
    input logic [64*ENGINES-1:0] latch_sample_index,
    input logic                  m_rec_valid,
    input logic                  m_rec_ready,
    input logic [          63:0] m_rec_data,
    input logic                  m_rec_last,
    input logic                  m_evt_valid,
    input logic                  meas_epoch,
    input logic                  meas_dropped,
    input logic                  meas_running,
    input logic [          63:0] latched_index
);

  localparam CHANNELS = 8 * ENGINES;
  localparam LATCH_WINDOW = 64;

  default clocking cb @(posedge clk);
  endclocking

  // latch strobe on the eight cycles of the epoch sample
  a_latch_on_strobe :
  assert property (disable iff (!rst_n) $rose(latch_now) |-> sample_valid);

  a_latch_length :
  assert property (disable iff (!rst_n) $rose(latch_now) |-> latch_now [* 8] ##1 !latch_now);

  a_latch_is_epoch :
  assert property (disable iff (!rst_n) $rose(latch_now) |-> meas_epoch && !meas_dropped);

  a_epoch_needs_run :
  assert property (disable iff (!rst_n) meas_epoch |-> $past(meas_running));

  // every channel latched once, at the epoch's sample, soon after the strobe
  logic [CHANNELS-1:0] latched;
  logic [7:0] since_latch;
  logic [63:0] epoch_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latched <= {CHANNELS{1'b1}};
      since_latch <= 8'hff;
    end else begin
      if ($rose(latch_now)) begin
        latched <= '0;
        since_latch <= 8'd0;
        epoch_index <= sample_index;
      end else begin
        if (since_latch != 8'hff) since_latch <= since_latch + 8'd1;
        for (int e = 0; e < ENGINES; e++) begin
          if (latch_valid[e]) latched[latch_channel[5*e+:5]] <= 1'b1;
        end
      end
    end
  end

  a_all_latched :
  assert property (disable iff (!rst_n) $rose(latch_now) |-> latched == {CHANNELS{1'b1}});

  a_latched_index :
  assert property (disable iff (!rst_n) $rose(latch_now) |=> latched_index == epoch_index);

  genvar g;
  generate
    for (g = 0; g < ENGINES; g = g + 1) begin : g_engine
      a_own_channel :
      assert property (disable iff (!rst_n) latch_valid[g] |-> latch_channel[5*g+3+:2] == 2'(g));

      a_channel_once :
      assert property (disable iff (!rst_n) latch_valid[g] && !$rose(
          latch_now
      ) |-> !latched[latch_channel[5*g+:5]]);

      a_beat_window :
      assert property (disable iff (!rst_n) latch_valid[g] |-> since_latch < LATCH_WINDOW);

      a_beat_index :
      assert property (disable iff (!rst_n)
        latch_valid[g] |-> latch_sample_index[64*g+:64] == epoch_index);
    end
  endgenerate

  // record stream
  logic [2:0] beat;
  logic [4:0] channel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= 3'd0;
      channel <= 5'd0;
    end else if (m_rec_valid && m_rec_ready) begin
      beat <= beat + 3'd1;
      if (beat == 3'd7) channel <= (channel == 5'(CHANNELS - 1)) ? 5'd0 : channel + 5'd1;
    end
  end

  a_record_held :
  assert property (disable iff (!rst_n) m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      m_rec_data
  ) && $stable(
      m_rec_last
  ));

  a_record_last :
  assert property (disable iff (!rst_n) m_rec_valid |-> m_rec_last == (beat == 3'd7));

  a_record_header :
  assert property (disable iff (!rst_n)
    m_rec_valid && beat == 3'd0 |-> m_rec_data[7:0] == 8'd1 && !m_rec_data[8] &&
                                    m_rec_data[15:12] == 4'd0 && m_rec_data[23:16] == {3'd0, channel} &&
                                    m_rec_data[63:24] == 40'd0);

  a_record_tail :
  assert property (disable iff (!rst_n) m_rec_valid && beat == 3'd7 |-> m_rec_data == 64'd0);

  a_event_idle :
  assert property (!m_evt_valid);

endmodule
