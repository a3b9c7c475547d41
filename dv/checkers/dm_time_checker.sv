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
    input logic                  m_evt_ready,
    input logic [          63:0] m_evt_data,
    input logic                  m_evt_last,
    input logic                  meas_epoch,
    input logic                  meas_dropped,
    input logic                  meas_running,
    input logic [          63:0] latched_index,
    input logic [           2:0] slot,
    input logic [          63:0] fe_sample_index,
    input logic [           2:0] fe_slot,
    input logic [          63:0] epoch_index,
    input logic                  epoch_armed,
    input logic                  latch_epoch,
    input logic                  ifm_record,
    input logic [           1:0] pps_mode,
    input logic                  pps_arm,
    input logic                  pps,
    input logic                  pps_armed,
    input logic                  pps_fired,
    input logic                  pps_skipped,
    input logic [          63:0] pps_record_index,
    input logic [           2:0] pps_record_slot,
    input logic                  pps_queue_empty,
    input logic                  pps_due,
    input logic                  pps_series_late,
    input logic                  pps_series_close,
    input logic                  pps_series_search,
    input logic                  pps_decide,
    input logic                  pps_late,
    input logic                  pps_restart,
    input logic [           1:0] pps_report_state,
    input logic                  pps_report_dropped,
    input logic                  pps_report,
    input logic [          95:0] pps_edge_time,
    input logic [          66:0] pps_reference,
    input logic [          95:0] pps_period,
    input logic [          95:0] pps_report_time,
    input logic [          63:0] pps_report_count,
    input logic [          63:0] pps_record_count,
    input logic                  tm_valid,
    input logic [          95:0] tm_time,
    input logic [           7:0] tm_missed,
    input logic [          95:0] pps_time
);

  localparam CHANNELS = 8 * ENGINES;
  localparam LATCH_WINDOW = 64;

  default clocking cb @(posedge clk);
  endclocking

  // latch strobe on the eight cycles of the epoch sample
  // Rules that look past their first cycle take rst_n as sampled in the
  // antecedent, because a one-cycle reset ends at the edge that starts an
  // attempt on the reset cycle's values.
  a_latch_on_strobe :
  assert property (disable iff (!rst_n) $rose(latch_now) |-> sample_valid);

  a_latch_length :
  assert property (disable iff (!rst_n) rst_n && $rose(latch_now) |-> latch_now [* 8] ##1 !latch_now);

  a_latch_is_epoch :
  assert property (disable iff (!rst_n) $rose(latch_now) |-> meas_epoch && !meas_dropped);

  a_epoch_needs_run :
  assert property (disable iff (!rst_n) meas_epoch |-> $past(meas_running));

  // every channel latched once, at the epoch's sample, soon after the strobe
  logic [CHANNELS-1:0] latched;
  logic [7:0] since_latch;
  logic [63:0] strobe_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latched <= {CHANNELS{1'b1}};
      since_latch <= 8'hff;
    end else begin
      if ($rose(latch_now)) begin
        latched <= '0;
        since_latch <= 8'd0;
        strobe_index <= sample_index;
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
  assert property (disable iff (!rst_n) rst_n && $rose(latch_now) |=> latched_index == strobe_index);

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
        latch_valid[g] |-> latch_sample_index[64*g+:64] == strobe_index);
    end
  endgenerate

  // the epoch that dm_ifm is given is the one being decided
  a_epoch_index :
  assert property (disable iff (!rst_n) meas_epoch |-> epoch_armed && epoch_index == sample_index);

  a_latch_epoch :
  assert property (disable iff (!rst_n) latch_epoch == meas_epoch);

  // record stream: the channels of a bank in order, then at most one
  // front-end record
  logic [2:0] beat;
  logic [4:0] channel;
  logic front;
  logic front_allowed;
  logic [63:0] bank_index;

  wire record_start = m_rec_valid && beat == 3'd0;
  wire front_start = record_start && m_rec_data[3:0] == 4'd6;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= 3'd0;
      channel <= 5'd0;
      front <= 1'b0;
      front_allowed <= 1'b0;
    end else if (m_rec_valid && m_rec_ready) begin
      beat <= beat + 3'd1;
      if (beat == 3'd0) begin
        front <= front_start;
        front_allowed <= 1'b0;
      end
      if (beat == 3'd1 && !front) bank_index <= m_rec_data;
      if (beat == 3'd7 && !front) begin
        channel <= (channel == 5'(CHANNELS - 1)) ? 5'd0 : channel + 5'd1;
        front_allowed <= (channel == 5'(CHANNELS - 1));
      end
    end
  end

  a_record_held :
  assert property (disable iff (!rst_n) rst_n && m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      m_rec_data
  ) && $stable(
      m_rec_last
  ));

  a_record_last :
  assert property (disable iff (!rst_n) m_rec_valid |-> m_rec_last == (beat == 3'd7));

  a_record_header :
  assert property (disable iff (!rst_n)
    record_start && !front_start |-> m_rec_data[7:0] == 8'd1 && !m_rec_data[8] &&
                                     m_rec_data[15:12] == 4'd0 &&
                                     m_rec_data[23:16] == {3'd0, channel} &&
                                     m_rec_data[63:24] == 40'd0);

  a_front_header :
  assert property (disable iff (!rst_n)
    front_start |-> front_allowed && m_rec_data[8:4] == 5'd0 && m_rec_data[15] == 1'b0 &&
                    m_rec_data[17:16] != 2'd3 && m_rec_data[63:18] == 46'd0);

  a_front_index :
  assert property (disable iff (!rst_n) m_rec_valid && front && beat == 3'd1 |-> m_rec_data == bank_index);

  a_record_tail :
  assert property (disable iff (!rst_n) m_rec_valid && !front && beat == 3'd7 |-> m_rec_data == 64'd0);

  // pps commands
  localparam logic [1:0] MODE_FREE = 2'd1;
  localparam logic [1:0] MODE_STEERED = 2'd2;
  localparam logic [1:0] MODE_MARK = 2'd3;
  localparam REPLACE_WINDOW = 3;

  logic [1:0] mode_before;
  logic command_live;
  logic command_steered;
  logic command_decided;
  logic [1:0] arm_age;
  logic mark_seen;
  logic [66:0] mark_before;

  wire accepted_arm = pps_arm && (pps_mode == MODE_FREE || pps_mode == MODE_STEERED);
  wire mode_changed = pps_mode != mode_before;
  // a replaced series' skip report can come after the new command's arm
  logic replaced_report;
  wire pps_decision = pps_fired || (pps_skipped && !replaced_report);

  always_ff @(posedge clk) begin
    replaced_report <= rst_n && pps_report && pps_report_dropped;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_before <= 2'd0;
      command_live <= 1'b0;
      command_steered <= 1'b0;
      command_decided <= 1'b0;
      arm_age <= 2'd3;
      mark_seen <= 1'b0;
    end else begin
      mode_before <= pps_mode;
      if (arm_age != 2'd3) arm_age <= arm_age + 2'd1;
      if (pps_decision && arm_age >= REPLACE_WINDOW) begin
        command_decided <= 1'b1;
        if (command_steered) command_live <= 1'b0;
      end
      if (mode_changed) command_live <= 1'b0;
      if (accepted_arm) begin
        command_live <= 1'b1;
        command_steered <= (pps_mode == MODE_STEERED);
        command_decided <= 1'b0;
        arm_age <= 2'd1;
      end
      if (tm_valid) begin
        mark_seen   <= 1'b1;
        mark_before <= tm_time[95:29];
      end
    end
  end

  a_pps_rise_fired :
  assert property (disable iff (!rst_n) $rose(pps) |-> pps_fired);

  // a decision within two cycles of an arm belongs to the replaced command
  a_pps_needs_command :
  assert property (disable iff (!rst_n) pps_decision && arm_age >= REPLACE_WINDOW |-> command_live);

  a_pps_one_decision :
  assert property (disable iff (!rst_n)
    pps_decision && arm_age >= REPLACE_WINDOW && command_steered |-> !command_decided);

  a_pps_exclusive :
  assert property (disable iff (!rst_n) !(pps_fired && pps_skipped));

  a_pps_on_edge :
  assert property (disable iff (!rst_n)
    pps_fired |-> {fe_sample_index, fe_slot} + 67'd2 == {pps_record_index, pps_record_slot});

  a_pps_low_in_mark_mode :
  assert property (disable iff (!rst_n) pps_mode == MODE_MARK && !mode_changed |-> !pps);

  a_pps_armed_steered :
  assert property (disable iff (!rst_n) pps_armed |-> command_steered);

  localparam logic [1:0] REPORT_NONE = 2'd0;
  localparam logic [1:0] REPORT_CLOSED = 2'd2;
  localparam logic [7:0] RESUME_WAIT = 8'd252;

  // the report of a replaced series goes out at a late edge of the new one
  wire pps_report_forced = pps_series_late && pps_report_state == REPORT_CLOSED && pps_report_dropped;

  // a series reports a skipped edge only into an empty PPS queue
  a_pps_report_room :
  assert property (disable iff (!rst_n)
    pps_skipped && pps_mode == MODE_FREE && $past(pps_mode) == MODE_FREE |->
      $past(pps_queue_empty) || $past(pps_report_forced));

  // a report that closes with room and no edge due is given in the next cycle
  a_pps_report_prompt :
  assert property (disable iff (!rst_n)
    rst_n && pps_series_close && pps_queue_empty && !pps_fired && !pps_skipped && !pps_due && !$past(pps_due)
      |=> pps_skipped);

  // a report leaves its register only as a skipped record, also when a new
  // command or mode change ends its series
  a_pps_report_kept :
  assert property (disable iff (!rst_n)
    $past(rst_n) && $past(pps_report_state) != REPORT_NONE && pps_report_state == REPORT_NONE
      |-> pps_skipped);

  // One report holds a run of consecutive skipped edges. That holds while the
  // bus advances one position a cycle, because no edge after a fired one is
  // late, and a bus that jumps ahead breaks it, so a jump since the report
  // opened turns the check off.
  logic fired_with_report;
  logic jumped_with_report;
  logic joined_report;
  logic [7:0] resume_timer;
  logic steady;
  logic [66:0] position_before;

  wire pps_dropped = accepted_arm || mode_changed;
  wire [95:0] previous_time = pps_edge_time - pps_period;
  wire [66:0] previous_edge = 67'((previous_time + 96'h1000_0000) >> 29);
  wire [66:0] previous_margin = previous_edge - (pps_reference + 67'd16);
  wire [95:0] counted_time = pps_report_time + 96'(pps_report_count * pps_period);

  always_ff @(posedge clk) begin
    position_before <= {sample_index, slot};
    if (!rst_n || pps_dropped) begin
      fired_with_report <= 1'b0;
      jumped_with_report <= 1'b0;
      joined_report <= 1'b0;
      resume_timer <= 8'd0;
      steady <= 1'b0;
    end else begin
      if (pps_series_late && (pps_report_state == REPORT_NONE || pps_report_forced)) begin
        fired_with_report <= 1'b0;
        jumped_with_report <= 1'b0;
        joined_report <= 1'b0;
      end else begin
        if (pps_series_late && pps_report_state == REPORT_CLOSED) begin
          joined_report <= 1'b1;
        end
        if (pps_fired) begin
          fired_with_report <= 1'b1;
        end
        if ({sample_index, slot} != position_before + 67'd1) begin
          jumped_with_report <= 1'b1;
        end
      end
      if (pps_series_search) begin
        resume_timer <= RESUME_WAIT;
        steady <= 1'b1;
      end else if (resume_timer != 8'd0) begin
        resume_timer <= resume_timer - 8'd1;
      end
      if ({sample_index, slot} != position_before + 67'd1) begin
        steady <= 1'b0;
      end
    end
  end

  a_pps_report_consecutive :
  assert property (disable iff (!rst_n)
    pps_series_late && pps_report_state != REPORT_NONE && !pps_report_forced && !jumped_with_report
      |-> !fired_with_report);

  // a late edge joins a closed report that waits only after a jump of the bus
  a_pps_report_join :
  assert property (disable iff (!rst_n)
    pps_series_late && pps_report_state == REPORT_CLOSED && !pps_report_forced |-> jumped_with_report);

  // a series resumes exactly 256 cycles after the start of a late edge that
  // starts a search
  a_pps_resume_cycle :
  assert property (disable iff (!rst_n) resume_timer == 8'd1 && !pps_dropped |-> pps_restart);

  // the report counts every edge up to the one that closes it, unless an edge
  // joined it after a jump, and the edge before that one would have been late
  a_pps_report_count :
  assert property (disable iff (!rst_n)
    pps_series_close && !joined_report |-> pps_edge_time == counted_time);

  a_pps_resume_first :
  assert property (disable iff (!rst_n) pps_series_close |-> previous_margin[66]);

  logic [2:0] resumed_age;

  always_ff @(posedge clk) begin
    if (!rst_n || pps_dropped) begin
      resumed_age <= 3'd0;
    end else if (resume_timer == 8'd1) begin
      resumed_age <= 3'd4;
    end else if (resumed_age != 3'd0) begin
      resumed_age <= resumed_age - 3'd1;
    end
  end

  a_pps_resume_on_time :
  assert property (disable iff (!rst_n)
    resumed_age == 3'd1 && steady && !pps_dropped |-> pps_decide && !pps_late);

  a_pps_report_closed :
  assert property (disable iff (!rst_n)
    pps_skipped && pps_mode == MODE_FREE && $past(pps_mode) == MODE_FREE |->
      $past(pps_report_state == REPORT_CLOSED || pps_series_close));

  a_pps_report_counted :
  assert property (disable iff (!rst_n) pps_skipped |-> pps_record_count != 64'd0);

  // time marks
  a_mark_spacing :
  assert property (disable iff (!rst_n) tm_valid && mark_seen |-> tm_time[95:29] - mark_before >= 67'd16);

  a_mark_fraction :
  assert property (disable iff (!rst_n) tm_valid |-> tm_time[28:0] == 29'd0);

  a_missed_count :
  assert property (disable iff (!rst_n) tm_missed >= $past(tm_missed) || $past(!rst_n));

  // formal rules, also proved in dv/formal/time

  // every epoch is latched or dropped, never both
  a_drop_is_epoch :
  assert property (disable iff (!rst_n) meas_dropped |-> meas_epoch);

  a_epoch_outcome :
  assert property (disable iff (!rst_n) meas_epoch |-> meas_dropped != $rose(latch_now));

  // a steered edge is skipped five cycles after its command when late, and
  // otherwise fires in the cycle that begins at its edge
  localparam logic [66:0] PPS_LEAD = 67'd16;
  localparam int PPS_CHECK_CYCLES = 5;

  logic [66:0] command_edge;
  logic command_late;
  logic [2:0] command_age;
  wire [66:0] position = {fe_sample_index, fe_slot};

  // late when bit 66 of X - (R + 16) mod 2^67 is set
  wire [66:0] command_margin = 67'((pps_time + 96'h1000_0000) >> 29) - (position + PPS_LEAD);

  always_ff @(posedge clk) begin
    if (accepted_arm) begin
      command_edge <= 67'((pps_time + 96'h1000_0000) >> 29);
      command_late <= command_margin[66];
      command_age  <= 3'd0;
    end else if (command_age != 3'd7) begin
      command_age <= command_age + 3'd1;
    end
  end

  wire steered_open = command_live && command_steered && !command_decided && !mode_changed &&
      arm_age >= REPLACE_WINDOW;

  a_pps_skip_late :
  assert property (disable iff (!rst_n)
    pps_skipped && !replaced_report && steered_open |-> command_late && command_age == 3'(PPS_CHECK_CYCLES - 1));

  a_pps_skip_due :
  assert property (disable iff (!rst_n)
    steered_open && command_late && command_age == 3'(PPS_CHECK_CYCLES - 1) |-> pps_skipped);

  a_pps_fire_due :
  assert property (disable iff (!rst_n)
    steered_open && !command_late && command_age >= 3'(PPS_CHECK_CYCLES - 1) &&
    position == command_edge - 67'd2 |-> pps_fired);

  // event records
  logic [2:0] event_beat;
  logic event_lost;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_beat <= 3'd0;
    end else if (m_evt_valid && m_evt_ready) begin
      event_beat <= event_beat + 3'd1;
      if (event_beat == 3'd0) event_lost <= m_evt_data[9];
    end
  end

  a_event_held :
  assert property (disable iff (!rst_n) rst_n && m_evt_valid && !m_evt_ready |=> m_evt_valid && $stable(
      m_evt_data
  ) && $stable(
      m_evt_last
  ));

  a_event_last :
  assert property (disable iff (!rst_n) m_evt_valid |-> m_evt_last == (event_beat == 3'd7));

  a_event_header :
  assert property (disable iff (!rst_n)
    m_evt_valid && event_beat == 3'd0 |-> m_evt_data[8:0] == 9'd4 && m_evt_data[15:10] == 6'd0 &&
                                          m_evt_data[63:24] == 40'd0 &&
                                          m_evt_data[23:16] inside {8'h20, 8'h21, 8'h22, 8'h23});

  a_event_body :
  assert property (disable iff (!rst_n)
    m_evt_valid && (event_beat == 3'd5 || event_beat == 3'd6) |-> m_evt_data == 64'd0);

  // LOST says the lost count in word 7 rose since the previous record of the source
  a_event_lost_count :
  assert property (disable iff (!rst_n)
    m_evt_valid && event_beat == 3'd7 |-> m_evt_data[63:16] == 48'd0 &&
                                          (m_evt_data[15:0] != 16'd0 || !event_lost));

  // cover points
  c_pps_steered :
  cover property (disable iff (!rst_n) pps_fired && pps_mode == MODE_STEERED);

  c_pps_free :
  cover property (disable iff (!rst_n) pps_fired && pps_mode == MODE_FREE);

  c_pps_late :
  cover property (disable iff (!rst_n) pps_skipped);

  c_pps_reset :
  cover property (pps && rst_n ##1 !rst_n);

  c_latch :
  cover property (disable iff (!rst_n) $rose(latch_now));

  c_latch_stall :
  cover property (disable iff (!rst_n) m_rec_valid && !m_rec_ready);

  c_epoch_dropped :
  cover property (disable iff (!rst_n) meas_dropped);

  c_time_mark :
  cover property (disable iff (!rst_n) tm_valid);

  c_mark_missed :
  cover property (disable iff (!rst_n) tm_missed != $past(tm_missed));

  c_front_end_record :
  cover property (disable iff (!rst_n) front_start);

  // the record turned off at an epoch after a front-end record was written
  logic front_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) front_seen <= 1'b0;
    else if (front_start) front_seen <= 1'b1;
  end

  c_front_end_off :
  cover property (disable iff (!rst_n) meas_epoch && !meas_dropped && !ifm_record && front_seen);

  c_event_lost :
  cover property (disable iff (!rst_n) m_evt_valid && event_beat == 3'd0 && m_evt_data[9]);

endmodule
