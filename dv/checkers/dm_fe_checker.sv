module dm_fe_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        fe_realign,
    input logic        sample_valid,
    input logic [ 5:0] sample_i,
    input logic [ 5:0] sample_q,
    input logic [63:0] sample_index,
    input logic [ 2:0] slot,
    input logic        fe_aligned,
    input logic        fe_agc_manual,
    input logic        fe_agc_window_event,
    input logic [ 5:0] fe_agc_gain,
    input logic        fe_exclude
);

  default clocking cb @(posedge clk);
  endclocking

  // strobe and slots
  // the antecedents also take rst_n as sampled, because a one-cycle core reset
  // ends at the edge that starts an attempt on the reset cycle's values
  a_strobe_in_slot0 :
  assert property (disable iff (!rst_n) sample_valid |-> slot == 3'd0);

  a_strobe_when_aligned :
  assert property (disable iff (!rst_n) sample_valid |-> fe_aligned);

  a_strobe_period :
  assert property (disable iff (!rst_n || fe_realign)
    rst_n && sample_valid |=> (!sample_valid) [* 7] ##1 sample_valid);

  a_slot_sequence :
  assert property (disable iff (!rst_n || fe_realign)
    rst_n && sample_valid |=> slot == 3'd1 ##1 slot == 3'd2 ##1 slot == 3'd3 ##1 slot == 3'd4
                     ##1 slot == 3'd5 ##1 slot == 3'd6 ##1 slot == 3'd7);

  // held sample and time base
  a_sample_held :
  assert property (disable iff (!rst_n || fe_realign) rst_n && sample_valid |=> ($stable(
      sample_index
  ) && $stable(
      sample_i
  ) && $stable(
      sample_q
  )) [* 7]);

  a_index_step :
  assert property (disable iff (!rst_n || fe_realign)
    sample_valid ##8 sample_valid |-> sample_index == $past(
      sample_index, 8
  ) + 64'd1);

  a_sample_range :
  assert property (disable iff (!rst_n) sample_valid |-> $signed(
      sample_i
  ) >= -6'sd30 && $signed(
      sample_i
  ) <= 6'sd30 && $signed(
      sample_q
  ) >= -6'sd30 && $signed(
      sample_q
  ) <= 6'sd30);

  // the automatic gain moves only two cycles after a window closes
  // After a reset of one or two cycles, an attempt that rst_n no longer
  // disables sees the gain return to 32, so the cycle before must be out of reset.
  a_gain_step_time :
  assert property (disable iff (!rst_n) $past(rst_n) && !fe_agc_manual && !$past(
      fe_agc_manual
  ) && fe_agc_gain != $past(
      fe_agc_gain
  ) |-> $past(
      fe_agc_window_event, 2
  ));

  a_no_strobe_in_reset :
  assert property (!rst_n |=> !sample_valid);

  // cover points
  c_realign :
  cover property (@(posedge clk) disable iff (!rst_n) fe_realign);

  c_excluded :
  cover property (@(posedge clk) disable iff (!rst_n) sample_valid && $past(fe_exclude));

  c_excluded_window :
  cover property (@(posedge clk) disable iff (!rst_n) fe_agc_window_event && $past(fe_exclude));

  c_gain_step :
  cover property (@(posedge clk) disable iff (!rst_n) !fe_agc_manual && fe_agc_gain != $past(fe_agc_gain));

endmodule
