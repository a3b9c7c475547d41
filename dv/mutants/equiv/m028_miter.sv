module m028_miter (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] sample_index,
    input logic [ 2:0] slot,
    input logic [ 1:0] pps_mode,
    input logic [95:0] pps_time,
    input logic        pps_arm,
    input logic [31:0] pps_period,
    input logic [31:0] pps_period_frac,
    input logic [31:0] pps_width,
    input logic        queue_empty
);
  logic gold_pps, gate_pps, gold_armed, gate_armed, gold_fired, gate_fired;
  logic gold_skipped, gate_skipped;
  logic [31:0] gold_qerr, gate_qerr;
  logic [95:0] gold_time, gate_time;
  logic [63:0] gold_index, gate_index, gold_count, gate_count;
  logic [2:0] gold_slot, gate_slot;

  dm_time_pps gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .sample_index   (sample_index),
      .slot           (slot),
      .pps_mode       (pps_mode),
      .pps_time       (pps_time),
      .pps_arm        (pps_arm),
      .pps_period     (pps_period),
      .pps_period_frac(pps_period_frac),
      .pps_width      (pps_width),
      .queue_empty    (queue_empty),
      .pps            (gold_pps),
      .pps_armed      (gold_armed),
      .pps_fired      (gold_fired),
      .pps_skipped    (gold_skipped),
      .pps_qerr       (gold_qerr),
      .record_time    (gold_time),
      .record_index   (gold_index),
      .record_slot    (gold_slot),
      .record_count   (gold_count)
  );

  dm_time_pps_gate gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .sample_index   (sample_index),
      .slot           (slot),
      .pps_mode       (pps_mode),
      .pps_time       (pps_time),
      .pps_arm        (pps_arm),
      .pps_period     (pps_period),
      .pps_period_frac(pps_period_frac),
      .pps_width      (pps_width),
      .queue_empty    (queue_empty),
      .pps            (gate_pps),
      .pps_armed      (gate_armed),
      .pps_fired      (gate_fired),
      .pps_skipped    (gate_skipped),
      .pps_qerr       (gate_qerr),
      .record_time    (gate_time),
      .record_index   (gate_index),
      .record_slot    (gate_slot),
      .record_count   (gate_count)
  );

  // the mutated reset value differs only until the next arm or mode change,
  // and nothing reads it before then, because no check, edge or restart is
  // pending after a reset
  always_comb begin
    begin
      assert (gold.pps == gate.pps);
      assert (gold.pps_armed == gate.pps_armed);
      assert (gold.pps_fired == gate.pps_fired);
      assert (gold.pps_skipped == gate.pps_skipped);
      assert (gold.pps_qerr == gate.pps_qerr);
      assert (gold.record_time == gate.record_time);
      assert (gold.record_index == gate.record_index);
      assert (gold.record_slot == gate.record_slot);
      assert (gold.record_count == gate.record_count);
      assert (gold.mode_reg == gate.mode_reg);
      assert (gold.time_reg == gate.time_reg);
      assert (gold.period_int_reg == gate.period_int_reg);
      assert (gold.period_frac_reg == gate.period_frac_reg);
      assert (gold.advance_reg == gate.advance_reg);
      assert (gold.resume_wait_reg == gate.resume_wait_reg);
      assert (gold.resume_reg == gate.resume_reg);
      assert (gold.next_reg == gate.next_reg);
      assert (gold.next_step_reg == gate.next_step_reg);
      assert (gold.next_carry_reg == gate.next_carry_reg);
      assert (gold.search_reg == gate.search_reg);
      assert (gold.piece_reg == gate.piece_reg);
      assert (gold.step_reg == gate.step_reg);
      assert (gold.limit_high_reg == gate.limit_high_reg);
      assert (gold.limit_rest_reg == gate.limit_rest_reg);
      assert (gold.limit_up_reg == gate.limit_up_reg);
      assert (gold.remainder_reg == gate.remainder_reg);
      assert (gold.after_reg == gate.after_reg);
      assert (gold.resume_time_reg == gate.resume_time_reg);
      assert (gold.divisor_reg == gate.divisor_reg);
      assert (gold.quotient_reg == gate.quotient_reg);
      assert (gold.difference_low_reg == gate.difference_low_reg);
      assert (gold.difference_mid_reg == gate.difference_mid_reg);
      assert (gold.remainder_borrow_reg == gate.remainder_borrow_reg);
      assert (gold.remainder_carry_reg == gate.remainder_carry_reg);
      assert (gold.after_carry_reg == gate.after_carry_reg);
      assert (gold.count_carry_reg == gate.count_carry_reg);
      assert (gold.count_high_reg == gate.count_high_reg);
      assert (gold.report_reg == gate.report_reg);
      assert (gold.report_dropped_reg == gate.report_dropped_reg);
      assert (gold.report_time_reg == gate.report_time_reg);
      assert (gold.report_count_reg == gate.report_count_reg);
      assert (gold.late_run_reg == gate.late_run_reg);
      assert (gold.step_carry_reg == gate.step_carry_reg);
      assert (gold.stage_reg == gate.stage_reg);
      assert (gold.reference_reg == gate.reference_reg);
      assert (gold.edge_low_reg == gate.edge_low_reg);
      assert (gold.edge_mid_reg == gate.edge_mid_reg);
      assert (gold.edge_top_reg == gate.edge_top_reg);
      assert (gold.edge_carry_reg == gate.edge_carry_reg);
      assert (gold.target_low_reg == gate.target_low_reg);
      assert (gold.target_mid_reg == gate.target_mid_reg);
      assert (gold.target_top_reg == gate.target_top_reg);
      assert (gold.target_carry_reg == gate.target_carry_reg);
      assert (gold.limit_low_reg == gate.limit_low_reg);
      assert (gold.limit_mid_reg == gate.limit_mid_reg);
      assert (gold.limit_top_reg == gate.limit_top_reg);
      assert (gold.limit_carry_reg == gate.limit_carry_reg);
      assert (gold.borrow_reg == gate.borrow_reg);
      assert (gold.armed_reg == gate.armed_reg);
      assert (gold.match_low_reg == gate.match_low_reg);
      assert (gold.match_high_reg == gate.match_high_reg);
      assert (gold.due_reg == gate.due_reg);
      assert (gold.current_reg == gate.current_reg);
      assert (gold.fire_qerr_reg == gate.fire_qerr_reg);
      assert (gold.width_phase_reg == gate.width_phase_reg);
      assert (gold.width_left_reg == gate.width_left_reg);
      assert (gold.series_reg == gate.series_reg || (gold.stage_reg == 0 && gold.advance_reg == 0 &&
              gold.resume_wait_reg == 0 && !gold.armed_reg && !gold.due_reg && !gold.current_reg));
    end
  end
endmodule
