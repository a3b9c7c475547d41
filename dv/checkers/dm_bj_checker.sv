`include "dm_defs.vh"

module dm_bj_checker #(
    parameter int ENGINES = 4
) (
    input         clk,
    input         rst_n,
    input         feed_valid,
    input [  4:0] feed_channel,
    input [ 31:0] ch_bj_enable,
    input [ 63:0] ch_pilot_replica,
    input         bj_valid,
    input [  4:0] bj_channel,
    input [  1:0] bj_dir,
    input [ 31:0] bj_verified,
    input [511:0] bj_status,
    input         bj_irq_jump,
    input         bj_irq_fail,
    input         m_evt_valid,
    input         m_evt_ready,
    input [ 63:0] m_evt_data,
    input         m_evt_last,
    input         capture,
    input         enable_reg,
    input [  1:0] replica_reg
);

  localparam int NCH = 8 * ENGINES;
  localparam int FEED_GAP = 16;

  int         since_feed;
  logic [2:0] evt_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_feed <= FEED_GAP;
      evt_beat   <= '0;
    end else begin
      since_feed <= feed_valid ? 1 : (since_feed < FEED_GAP ? since_feed + 1 : since_feed);
      if (m_evt_valid && m_evt_ready) evt_beat <= evt_beat + 1'b1;
    end
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !bj_valid && !bj_irq_jump && !bj_irq_fail && !m_evt_valid);

  // feed spacing that the design relies on
  a_feed_gap :
  assert property (@(posedge clk) disable iff (!rst_n) feed_valid |-> since_feed >= FEED_GAP);

  // requests
  a_request_dir :
  assert property (@(posedge clk) disable iff (!rst_n)
    bj_valid |-> bj_dir == `DM_JUMP_LATE || bj_dir == `DM_JUMP_EARLY);

  a_request_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bj_valid |=> !bj_valid);

  a_request_irq :
  assert property (@(posedge clk) disable iff (!rst_n) bj_irq_jump == bj_valid);

  a_request_present :
  assert property (@(posedge clk) disable iff (!rst_n) bj_valid |-> 32'(bj_channel) < NCH);

  a_request_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    bj_valid |-> enable_reg && replica_reg != `DM_REPLICA_BPSK);

  logic       sampled_enable;
  logic [1:0] sampled_replica;
  always_ff @(posedge clk) begin
    if (capture) begin
      sampled_enable  <= ch_bj_enable[feed_channel];
      sampled_replica <= ch_pilot_replica[2*feed_channel+:2];
    end
  end

  a_enable_sampled :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      capture
  ) |-> enable_reg == sampled_enable && replica_reg == sampled_replica);

  a_fail_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bj_irq_fail |=> !bj_irq_fail);

  // absent channels
  if (NCH < 32) begin : g_absent
    a_absent_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
      bj_verified[31:NCH] == '0 && bj_status[511:16*NCH] == '0);
  end

  // record port
  // rst_n as sampled is part of the antecedent, because a one-cycle reset ends
  // at the edge that starts an attempt on the reset cycle's values
  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_evt_valid && !m_evt_ready |=> m_evt_valid && $stable(
      m_evt_data
  ) && $stable(
      m_evt_last
  ));

  a_evt_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_evt_valid |-> m_evt_last == (evt_beat == 3'd7));

  a_evt_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_evt_valid && evt_beat == 3'd0 |-> m_evt_data[3:0] == `DM_REC_EVENT &&
      m_evt_data[63:32] == '0 && (m_evt_data[23:16] == `DM_EVT_BJ_JUMP ||
      m_evt_data[23:16] == `DM_EVT_BJ_VERIFIED || m_evt_data[23:16] == `DM_EVT_BJ_VERIFY_FAILED));

  c_request :
  cover property (@(posedge clk) disable iff (!rst_n) bj_valid);

  c_fail :
  cover property (@(posedge clk) disable iff (!rst_n) bj_irq_fail);

  c_evt_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_evt_valid && !m_evt_ready);

endmodule

module dm_bj_chan_checker #(
    parameter int ENGINES = 4
) (
    input                   clk,
    input                   rst_n,
    input                   decide_valid,
    input [            4:0] channel,
    input [            7:0] flags,
    input [            7:0] jumps,
    input                   enable,
    input [            1:0] replica,
    input                   bj_valid,
    input [            4:0] bj_channel,
    input                   decide,
    input                   request,
    input [            5:0] threshold,
    input [            4:0] pass_length,
    input [5*8*ENGINES-1:0] early_reg,
    input [5*8*ENGINES-1:0] late_reg,
    input [  8*ENGINES-1:0] frozen_reg,
    input [  8*ENGINES-1:0] passed_reg,
    input [  8*ENGINES-1:0] failed_reg,
    input [5*8*ENGINES-1:0] run_reg
);

  localparam int NCH = 8 * ENGINES;
  localparam int TIMEOUT_DUMPS = 8;

  // own record of outstanding requests
  logic [NCH-1:0] outstanding;
  logic [    7:0] stored      [NCH];
  int             age         [NCH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      for (int c = 0; c < NCH; c++) begin
        stored[c] <= '0;
        age[c]    <= 0;
      end
    end else begin
      if (decide_valid && 32'(channel) < NCH && outstanding[channel]) begin
        if (flags[`DM_DUMP_START] || jumps != stored[channel] || age[channel] + 1 == TIMEOUT_DUMPS) begin
          outstanding[channel] <= 1'b0;
        end else begin
          age[channel] <= age[channel] + 1;
        end
      end
      if (bj_valid) begin
        outstanding[bj_channel] <= 1'b1;
        stored[bj_channel]      <= jumps;
        age[bj_channel]         <= 0;
      end
    end
  end

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) bj_valid |-> !outstanding[bj_channel]);

  // the unit freezes one cycle before its request leaves
  wire [NCH-1:0] leaving = bj_valid ? NCH'(1) << bj_channel : '0;

  a_frozen_matches :
  assert property (@(posedge clk) disable iff (!rst_n) frozen_reg == (outstanding | leaving));

  a_request_decides :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_valid && request |-> decide && enable && replica != `DM_REPLICA_BPSK);

  // counters
  for (genvar c = 0; c < NCH; c++) begin : g_channel
    wire [4:0] early = early_reg[5*c+:5];
    wire [4:0] late = late_reg[5*c+:5];
    wire [4:0] run = run_reg[5*c+:5];

    a_frozen_clear :
    assert property (@(posedge clk) disable iff (!rst_n) frozen_reg[c] |-> early == '0 && late == '0);

    a_outcome_once :
    assert property (@(posedge clk) disable iff (!rst_n) !(passed_reg[c] && failed_reg[c]));

    a_run_limit :
    assert property (@(posedge clk) disable iff (!rst_n) run <= 5'd16);

    a_below_threshold :
    assert property (@(posedge clk) disable iff (!rst_n)
      decide_valid && decide && 32'(channel) == c |=> {1'b0, early} < threshold &&
        {1'b0, late} < threshold);
  end

  a_pass_run :
  assert property (@(posedge clk) disable iff (!rst_n) pass_length >= 5'd1 && pass_length <= 5'd16);

endmodule

module dm_bj_evt_checker #(
    parameter int DEPTH = 8
) (
    input        clk,
    input        rst_n,
    input        push,
    input        full,
    input        write,
    input        take,
    input [ 3:0] count_reg,
    input [ 2:0] head_reg,
    input [ 2:0] tail_reg,
    input [15:0] lost_count_reg
);

  a_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= 4'(DEPTH));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> count_reg < 4'(DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> count_reg != '0);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) 3'(tail_reg - head_reg) == count_reg[2:0]);

  // the loss count clears at the edge that ends a one-cycle reset
  a_loss_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && push && full && lost_count_reg != 16'hffff |=> lost_count_reg == $past(
      lost_count_reg
  ) + 16'd1);

  a_no_silent_loss :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !(push && full) |=> lost_count_reg == $past(
      lost_count_reg
  ));

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) push && full);

endmodule
