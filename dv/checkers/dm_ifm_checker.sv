`include "dm_ifm_defs.vh"

module dm_ifm_checker #(
    parameter LATENCY = 1032
) (
    input logic               clk,
    input logic               rst_n,
    input logic               fe_realign,
    input logic               fe_sample_valid,
    input logic [ 63:0]       fe_sample_index,
    input logic [  2:0]       fe_slot,
    input logic               fe_exclude,
    input logic               sample_valid,
    input logic [  5:0]       sample_i,
    input logic [  5:0]       sample_q,
    input logic [ 63:0]       sample_index,
    input logic [  2:0]       slot,
    input logic               bus_shown,
    input logic               bus_blanked,
    input logic               bus_overload,
    input logic               bus_detect1,
    input logic               bus_detect2,
    input logic [  1:0]       bus_source,
    input logic               bus_saturated,
    input logic               prev_overload,
    input logic               prev_detect1,
    input logic               prev_detect2,
    input logic [  1:0]       blank_mode,
    input logic [  1:0]       notch_mode,
    input logic [  1:0]       gain_mode,
    input logic               cfg_pending_valid,
    input logic               cfg_taken,
    input logic               in_flight,
    input logic               cfg_take,
    input logic [206:0]       cfg_in,
    input logic [  9:0]       blank_pre,
    input logic [  9:0]       blank_post,
    input logic [ 63:0]       notch_cfg,
    input logic [ 63:0]       notch_cfg2,
    input logic [ 11:0]       gain_manual,
    input logic [  5:0]       gain_threshold,
    input logic [  4:0]       gain_window,
    input logic [ 21:0]       gain_target,
    input logic [ 21:0]       gain_hyst,
    input logic               record,
    input logic               events,
    input logic [  1:0]       notch_restart,
    input logic               latch_epoch,
    input logic               m_evt_valid,
    input logic               m_evt_ready,
    input logic [ 63:0]       m_evt_data,
    input logic               m_evt_last,
    input logic               irq_event,
    input logic [  2:0]       queue_used,
    input logic [ 15:0]       lost_count,
    input logic               step,
    input logic [  1:0]       sec_start,
    input logic [  1:0][ 2:0] sec_pair,
    input logic [  1:0]       sec_restart,
    input logic [  1:0]       sec_out_valid,
    input logic [  1:0][15:0] sec_out_i,
    input logic [  1:0][15:0] sec_out_q,
    input logic [  1:0]       sec_out_blank,
    input logic [  1:0]       sec_out_detect,
    input logic [  1:0][15:0] sec_out_freq,
    input logic [  1:0][15:0] sec_out_ratio,
    input logic [  1:0][15:0] sec_coef_i,
    input logic [  1:0][15:0] sec_coef_q,
    input logic [  1:0][31:0] sec_pin,
    input logic [  1:0][31:0] sec_pout,
    input logic [  1:0]       sec_detect,
    input logic [  1:0][17:0] sec_count,
    input logic [  1:0][17:0] sec_warm,
    input logic [  1:0][ 3:0] sec_avg
);

  default clocking cb @(posedge clk);
  endclocking

  // bus slots and exclusion timing
  a_bus_slot0 :
  assert property (disable iff (!rst_n) sample_valid |-> slot == 3'd0);

  a_exclude_slot :
  assert property (disable iff (!rst_n || fe_realign) $past(
      rst_n
  ) && !$past(
      fe_realign
  ) && fe_exclude != $past(
      fe_exclude
  ) |-> fe_slot == 3'd5);

  // settings handshake
  a_taken_pending :
  assert property (disable iff (!rst_n) cfg_taken |-> $past(cfg_pending_valid));

  a_taken_once :
  assert property (disable iff (!rst_n) cfg_taken |=> !cfg_taken);

  // stage copies of the settings
  a_copies_settled :
  assert property (disable iff (!rst_n) !in_flight |->
      blank_pre == cfg_in[`DM_IFM_CFG_PRE] &&
      blank_post == cfg_in[`DM_IFM_CFG_POST] &&
      notch_cfg == cfg_in[`DM_IFM_CFG_NOTCH] &&
      notch_cfg2 == cfg_in[`DM_IFM_CFG_NOTCH] &&
      notch_mode == cfg_in[`DM_IFM_CFG_NOTCH_MODE] &&
      gain_mode == cfg_in[`DM_IFM_CFG_GAIN_MODE] &&
      gain_manual == cfg_in[`DM_IFM_CFG_GAIN_MANUAL] &&
      gain_threshold == cfg_in[`DM_IFM_CFG_GAIN_THRESHOLD] &&
      gain_window == cfg_in[`DM_IFM_CFG_GAIN_WINDOW] &&
      gain_target == cfg_in[`DM_IFM_CFG_GAIN_TARGET] &&
      gain_hyst == cfg_in[`DM_IFM_CFG_GAIN_HYST] &&
      record == cfg_in[`DM_IFM_CFG_RECORD] &&
      events == cfg_in[`DM_IFM_CFG_EVENTS]);

  c_realign_take :
  cover property (disable iff (!rst_n) fe_realign && cfg_take);

  // event port
  // rst_n as sampled is part of the antecedent, because a one-cycle reset ends
  // at the edge that starts an attempt on the reset cycle's values
  a_evt_hold :
  assert property (disable iff (!rst_n) rst_n && m_evt_valid && !m_evt_ready |=> m_evt_valid && $stable(
      m_evt_data
  ) && $stable(
      m_evt_last
  ));

  int beat;
  always_ff @(posedge clk) begin
    if (!rst_n) beat <= 0;
    else if (m_evt_valid && m_evt_ready) beat <= m_evt_last ? 0 : beat + 1;
  end

  a_evt_last :
  assert property (disable iff (!rst_n) m_evt_valid |-> m_evt_last == (beat == 7));

  a_evt_header :
  assert property (disable iff (!rst_n) m_evt_valid && beat == 0 |-> m_evt_data[3:0] == 4'd4 &&
      m_evt_data[23:20] == 4'd5 && m_evt_data[19:18] == 2'd0);

  a_queue_bound :
  assert property (disable iff (!rst_n) queue_used <= 3'd4);

  // formal rules, also proved in dv/formal/ifm

  // samples since the last reset or realign, up to the latency
  int in_count;
  always_ff @(posedge clk) begin
    if (!rst_n || fe_realign) in_count <= 0;
    else if (fe_sample_valid && in_count < LATENCY) in_count <= in_count + 1;
  end

  a_out_per_in :
  assert property (disable iff (!rst_n || fe_realign)
    fe_sample_valid && in_count >= LATENCY |-> sample_valid &&
      sample_index == fe_sample_index - 64'(LATENCY));

  a_out_needs_in :
  assert property (disable iff (!rst_n) sample_valid |-> fe_sample_valid && in_count >= LATENCY);

  a_blanked_zero :
  assert property (disable iff (!rst_n) sample_valid && bus_blanked |-> sample_i == 6'd0 &&
      sample_q == 6'd0);

  // notch sections
  for (genvar n = 0; n < 2; n++) begin : g_sections
    a_start_gap :
    assert property (disable iff (!rst_n) sec_start[n] |=> !sec_start[n] [* 7]);

    a_start_pair :
    assert property (disable iff (!rst_n) sec_start[n] |-> sec_pair[n] == 3'd0);

    a_restart_step :
    assert property (disable iff (!rst_n) sec_restart[n] |-> step);

    a_outputs_held :
    assert property (disable iff (!rst_n) !$stable(
        {
          sec_out_valid[n],
          sec_out_i[n],
          sec_out_q[n],
          sec_out_blank[n],
          sec_out_detect[n],
          sec_out_freq[n],
          sec_out_ratio[n]
        }
    ) |-> $past(
        step
    ) || $past(
        fe_realign
    ) || !$past(
        rst_n
    ));

    a_blanked_zero :
    assert property (disable iff (!rst_n) sec_out_valid[n] && sec_out_blank[n] |->
        sec_out_i[n] == 16'd0 && sec_out_q[n] == 16'd0);

    a_coef_range :
    assert property (disable iff (!rst_n) sec_coef_i[n] != 16'h8000 && sec_coef_q[n] != 16'h8000);

    a_power_bound :
    assert property (disable iff (!rst_n) sec_pin[n] <= 32'h8000_0000 &&
        sec_pout[n] <= 32'h8000_0000);

    a_hold_count :
    assert property (disable iff (!rst_n) !sec_detect[n] |-> sec_count[n] == 18'd0);

    // detection warm-up
    logic [17:0] warm_end;
    logic [17:0] warm_last;
    logic [17:0] warm_end_last;

    assign warm_end = 18'd1 << ({1'b0, sec_avg[n]} + 5'd2);

    always_ff @(posedge clk) begin
      warm_last <= sec_warm[n];
      warm_end_last <= warm_end;
    end

    a_warm_detect :
    assert property (disable iff (!rst_n) $rose(sec_detect[n]) |-> warm_last >= warm_end_last);

    a_warm_count :
    assert property (disable iff (!rst_n) sec_warm[n] != warm_last |->
        sec_warm[n] == warm_last + 18'd1 || sec_warm[n] == 18'd0);
  end

  // cover points

  // make coverage folds the instances of a generate loop into one point, so
  // every mode and source has a line of its own
  c_blank_mode0 : cover property (disable iff (!rst_n) sample_valid && blank_mode == 2'd0);
  c_blank_mode1 : cover property (disable iff (!rst_n) sample_valid && blank_mode == 2'd1);
  c_blank_mode2 : cover property (disable iff (!rst_n) sample_valid && blank_mode == 2'd2);
  c_blank_mode3 : cover property (disable iff (!rst_n) sample_valid && blank_mode == 2'd3);

  c_notch_mode0 : cover property (disable iff (!rst_n) sample_valid && notch_mode == 2'd0);
  c_notch_mode1 : cover property (disable iff (!rst_n) sample_valid && notch_mode == 2'd1);
  c_notch_mode2 : cover property (disable iff (!rst_n) sample_valid && notch_mode == 2'd2);
  c_notch_mode3 : cover property (disable iff (!rst_n) sample_valid && notch_mode == 2'd3);

  c_gain_mode0 : cover property (disable iff (!rst_n) sample_valid && gain_mode == 2'd0);
  c_gain_mode1 : cover property (disable iff (!rst_n) sample_valid && gain_mode == 2'd1);
  c_gain_mode2 : cover property (disable iff (!rst_n) sample_valid && gain_mode == 2'd2);
  c_gain_mode3 : cover property (disable iff (!rst_n) sample_valid && gain_mode == 2'd3);

  c_source0 : cover property (disable iff (!rst_n) sample_valid && bus_source == 2'd0);
  c_source1 : cover property (disable iff (!rst_n) sample_valid && bus_source == 2'd1);
  c_source2 : cover property (disable iff (!rst_n) sample_valid && bus_source == 2'd2);

  c_warm_end1 : cover property (disable iff (!rst_n) sec_warm[0] != g_sections[0].warm_last &&
      sec_warm[0] == g_sections[0].warm_end);
  c_warm_end2 : cover property (disable iff (!rst_n) sec_warm[1] != g_sections[1].warm_last &&
      sec_warm[1] == g_sections[1].warm_end);

  c_blanked :
  cover property (disable iff (!rst_n) sample_valid && bus_blanked);

  c_saturated :
  cover property (disable iff (!rst_n) sample_valid && bus_saturated);

  c_detect1 :
  cover property (disable iff (!rst_n) sample_valid && bus_detect1 && !prev_detect1);

  c_clear1 :
  cover property (disable iff (!rst_n) sample_valid && !bus_detect1 && prev_detect1);

  c_detect2 :
  cover property (disable iff (!rst_n) sample_valid && bus_detect2 && !prev_detect2);

  c_clear2 :
  cover property (disable iff (!rst_n) sample_valid && !bus_detect2 && prev_detect2);

  c_overload_start :
  cover property (disable iff (!rst_n) sample_valid && bus_overload && !prev_overload);

  c_overload_end :
  cover property (disable iff (!rst_n) sample_valid && !bus_overload && prev_overload);

  c_apply :
  cover property (disable iff (!rst_n) cfg_taken && bus_shown);

  c_apply_waits :
  cover property (disable iff (!rst_n) cfg_pending_valid && in_flight);

  c_restart1 :
  cover property (disable iff (!rst_n) notch_restart[0] && bus_shown);

  c_restart2 :
  cover property (disable iff (!rst_n) notch_restart[1] && bus_shown);

  c_realign :
  cover property (disable iff (!rst_n) fe_realign && bus_shown);

  c_latch :
  cover property (disable iff (!rst_n) latch_epoch && bus_shown);

  c_event :
  cover property (disable iff (!rst_n) irq_event);

  c_event_stalled :
  cover property (disable iff (!rst_n) m_evt_valid && !m_evt_ready);

  c_event_lost :
  cover property (disable iff (!rst_n) lost_count != $past(lost_count));

endmodule
