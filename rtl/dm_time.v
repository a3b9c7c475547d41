module dm_time #(
    parameter ENGINES = 4
) (
    input                        clk,
    input                        rst_n,
    input                        sample_valid,
    input      [           63:0] sample_index,
    input      [            2:0] slot,
    input      [           63:0] fe_sample_index,
    input      [            2:0] fe_slot,
    input                        meas_start,
    input      [           63:0] meas_origin,
    input      [           63:0] meas_index,
    input                        meas_stop,
    input                        global_pending,
    input      [           31:0] global_period,
    output reg                   global_applied,
    output reg                   latch_now,
    output                       latch_epoch,
    output reg [           63:0] epoch_index,
    output reg                   epoch_armed,
    input                        ifm_record,
    input      [            6:0] ifm_rec_flags,
    input      [          383:0] ifm_rec_words,
    input      [    ENGINES-1:0] latch_valid,
    input      [  5*ENGINES-1:0] latch_channel,
    // the sample index of a beat is checked by the bound checker only
    // verilator lint_off UNUSEDSIGNAL
    input      [ 64*ENGINES-1:0] latch_sample_index,
    // verilator lint_on UNUSEDSIGNAL
    input      [256*ENGINES-1:0] latch_data,
    input      [128*ENGINES-1:0] trk_status,
    output                       m_rec_valid,
    input                        m_rec_ready,
    output     [           63:0] m_rec_data,
    output                       m_rec_last,
    output                       m_evt_valid,
    input                        m_evt_ready,
    output     [           63:0] m_evt_data,
    output                       m_evt_last,
    output reg                   meas_epoch,
    output reg                   meas_dropped,
    output reg                   meas_late,
    output reg [           31:0] meas_epoch_number,
    output reg [           15:0] meas_dropped_count,
    output                       meas_running,
    output                       meas_busy,
    input      [            1:0] pps_mode,
    input      [           95:0] pps_time,
    input                        pps_arm,
    input      [           31:0] pps_period,
    input      [           31:0] pps_period_frac,
    input      [           31:0] pps_width,
    input                        time_mark_sync,
    output                       pps,
    output                       pps_armed,
    output                       pps_fired,
    output                       pps_skipped,
    output     [           31:0] pps_qerr,
    output                       tm_valid,
    output     [           95:0] tm_time,
    output     [            7:0] tm_missed
);

  `include "dm_defs.vh"

  localparam HALF_W = 32;
  localparam PIECE_W = 16;
  localparam PIECES = 4;
  localparam PERIOD_W = 26;
  localparam [31:0] PERIOD_MIN = 32'd562500;
  localparam [31:0] PERIOD_MAX = 32'd56250000;
  localparam [PERIOD_W-1:0] PERIOD_RESET = 26'd56250000;
  localparam [HALF_W-1:0] LEAD = `DM_MEAS_LEAD;
  localparam [3:0] LATCH_CYCLES = 4'd8;

  // start command
  reg [4:0] start_stage_reg;
  reg [HALF_W-1:0] origin_low_reg;
  reg [HALF_W-1:0] origin_high_reg;
  reg [63:0] index_reg;
  reg [63:0] lead_reg;
  reg [PIECES-1:0] piece_borrow_reg;
  reg borrow_reg;
  reg [PIECES:0] borrow_in;

  // epoch schedule
  reg running_reg;
  reg [HALF_W-1:0] epoch_low_reg;
  reg [HALF_W-1:0] epoch_high_reg;
  reg [HALF_W-1:0] target_low_reg;
  reg [HALF_W-1:0] target_high_reg;
  reg epoch_carry_reg;
  reg target_carry_reg;
  reg [2:0] advance_reg;
  reg [PERIOD_W-1:0] period_reg;
  reg [31:0] epoch_count_reg;
  reg match_low_reg;
  reg match_high_reg;
  reg hit_reg;
  reg armed_reg;
  reg [3:0] latch_count_reg;

  reg [PERIOD_W-1:0] period_taken;

  wire other_free;
  wire banks_busy;
  wire decide = running_reg && hit_reg && (slot == 3'd7) && !meas_stop && !meas_start;
  wire                 take_global = global_pending && !global_applied &&
                                     (decide || (!running_reg && start_stage_reg == 5'd0));
  wire [ PERIOD_W-1:0] period_clamped = (global_period < PERIOD_MIN) ? PERIOD_MIN[PERIOD_W-1:0] :
                                        (global_period > PERIOD_MAX) ? PERIOD_MAX[PERIOD_W-1:0] :
                                        global_period[PERIOD_W-1:0];
  wire [63:0] origin = {origin_high_reg, origin_low_reg};

  integer p;
  integer q;

  // start, stop and late check
  always @(posedge clk) begin
    if (!rst_n) begin
      start_stage_reg <= 5'd0;
      meas_late <= 1'b0;
    end else begin
      meas_late <= 1'b0;
      if (meas_stop) begin
        start_stage_reg <= 5'd0;
      end else if (meas_start) begin
        start_stage_reg <= 5'd1;
      end else begin
        start_stage_reg <= {start_stage_reg[3:0], 1'b0};
        if (start_stage_reg[2] && (borrow_reg || lead_reg < {{HALF_W{1'b0}}, LEAD})) begin
          start_stage_reg <= 5'd0;
          meas_late <= 1'b1;
        end
      end
    end
  end

  // the lead O - c is taken in 16-bit pieces, as a 32-bit subtract with
  // borrow misses the clock, and the borrows between pieces settle a cycle
  // later
  always @(posedge clk) begin
    if (meas_start) begin
      {origin_high_reg, origin_low_reg} <= meas_origin;
      index_reg <= meas_index;
    end
    if (start_stage_reg[0]) begin
      for (p = 0; p < PIECES; p = p + 1) begin
        {piece_borrow_reg[p], lead_reg[p*PIECE_W+:PIECE_W]} <=
            {1'b0, origin[p*PIECE_W+:PIECE_W]} - {1'b0, index_reg[p*PIECE_W+:PIECE_W]};
      end
    end
    if (start_stage_reg[1]) begin
      for (p = 0; p < PIECES; p = p + 1) begin
        lead_reg[p*PIECE_W+:PIECE_W] <= lead_reg[p*PIECE_W+:PIECE_W] -
                                        {{(PIECE_W - 1) {1'b0}}, borrow_in[p]};
      end
      borrow_reg <= borrow_in[PIECES];
    end
  end

  always @* begin
    borrow_in[0] = 1'b0;
    for (q = 0; q < PIECES; q = q + 1) begin
      borrow_in[q+1] = piece_borrow_reg[q] ||
                       (lead_reg[q*PIECE_W+:PIECE_W] == {PIECE_W{1'b0}} && borrow_in[q]);
    end
  end

  // epoch schedule
  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      advance_reg <= 3'd0;
      hit_reg <= 1'b0;
      armed_reg <= 1'b0;
      epoch_count_reg <= 32'd0;
      period_reg <= PERIOD_RESET;
      global_applied <= 1'b0;
      meas_epoch <= 1'b0;
      meas_epoch_number <= 32'd0;
    end else begin
      global_applied <= 1'b0;
      meas_epoch <= 1'b0;
      advance_reg <= {advance_reg[1:0], decide};
      if (meas_stop || meas_start) begin
        running_reg <= 1'b0;
      end else if (start_stage_reg[4]) begin
        running_reg <= 1'b1;
        epoch_count_reg <= 32'd0;
      end
      if (!running_reg) begin
        armed_reg <= 1'b0;
        hit_reg   <= 1'b0;
      end else begin
        if (sample_valid) begin
          armed_reg <= 1'b1;
        end
        if (slot == 3'd2) begin
          hit_reg <= match_low_reg && match_high_reg && armed_reg;
        end
      end
      if (take_global) begin
        period_reg <= period_clamped;
        global_applied <= 1'b1;
      end
      if (decide) begin
        meas_epoch <= 1'b1;
        meas_epoch_number <= epoch_count_reg;
        epoch_count_reg <= epoch_count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (slot == 3'd1) begin
      match_low_reg  <= (sample_index[HALF_W-1:0] == target_low_reg);
      match_high_reg <= (sample_index[63:HALF_W] == target_high_reg);
    end
    if (start_stage_reg[3]) begin
      {epoch_high_reg, epoch_low_reg} <= {origin_high_reg, origin_low_reg};
      {target_carry_reg, target_low_reg} <= {1'b0, origin_low_reg} - 1'b1;
    end
    if (start_stage_reg[4]) begin
      target_high_reg <= origin_high_reg - {{(HALF_W - 1) {1'b0}}, target_carry_reg};
    end
    if (advance_reg[0]) begin
      {epoch_carry_reg, epoch_low_reg}   <= {1'b0, epoch_low_reg} + {7'd0, period_reg};
      {target_carry_reg, target_low_reg} <= {1'b0, target_low_reg} + {7'd0, period_reg};
    end
    if (advance_reg[1]) begin
      epoch_high_reg  <= epoch_high_reg + {{(HALF_W - 1) {1'b0}}, epoch_carry_reg};
      target_high_reg <= target_high_reg + {{(HALF_W - 1) {1'b0}}, target_carry_reg};
    end
  end

  always @* begin
    period_taken = take_global ? period_clamped : period_reg;
  end

  // latch strobe and drops
  always @(posedge clk) begin
    if (!rst_n) begin
      latch_now <= 1'b0;
      latch_count_reg <= 4'd0;
      meas_dropped_count <= 16'd0;
      meas_dropped <= 1'b0;
    end else begin
      meas_dropped <= 1'b0;
      if (latch_count_reg != 4'd0) begin
        latch_count_reg <= latch_count_reg - 1'b1;
        if (latch_count_reg == 4'd1) begin
          latch_now <= 1'b0;
        end
      end
      if (start_stage_reg[4] && !meas_stop && !meas_start) begin
        meas_dropped_count <= 16'd0;
      end
      if (decide) begin
        if (other_free) begin
          latch_now <= 1'b1;
          latch_count_reg <= LATCH_CYCLES;
        end else begin
          meas_dropped <= 1'b1;
          if (meas_dropped_count != 16'hffff) begin
            meas_dropped_count <= meas_dropped_count + 1'b1;
          end
        end
      end
    end
  end

  // next epoch for the mitigation settings
  always @(posedge clk) begin
    if (!rst_n || meas_stop || meas_start) begin
      epoch_armed <= 1'b0;
    end else if (start_stage_reg[4]) begin
      epoch_armed <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (start_stage_reg[4] || advance_reg[2]) begin
      epoch_index <= {epoch_high_reg, epoch_low_reg};
    end
  end

  assign latch_epoch = meas_epoch;

  // latch banks and record writer
  dm_time_rec #(
      .ENGINES(ENGINES)
  ) u_rec (
      .clk             (clk),
      .rst_n           (rst_n),
      .accept          (decide && other_free),
      .drop            (decide && !other_free),
      .epoch_index     ({epoch_high_reg, epoch_low_reg}),
      .epoch_number    (epoch_count_reg),
      .dropped_count   (meas_dropped_count),
      .period          (period_taken),
      .trk_status      (trk_status),
      .front_end_enable(ifm_record),
      .front_end_flags (ifm_rec_flags),
      .front_end_words (ifm_rec_words),
      .latch_valid     (latch_valid),
      .latch_channel   (latch_channel),
      .latch_data      (latch_data),
      .other_free      (other_free),
      .busy            (banks_busy),
      .m_rec_valid     (m_rec_valid),
      .m_rec_ready     (m_rec_ready),
      .m_rec_data      (m_rec_data),
      .m_rec_last      (m_rec_last)
  );

  // pps steering, time marks and their event records
  wire [95:0] pps_record_time;
  wire [63:0] pps_record_index;
  wire [ 2:0] pps_record_slot;
  wire [63:0] pps_record_count;
  wire        pps_queue_empty;

  dm_time_pps u_pps (
      .clk            (clk),
      .rst_n          (rst_n),
      .sample_index   (fe_sample_index),
      .slot           (fe_slot),
      .pps_mode       (pps_mode),
      .pps_time       (pps_time),
      .pps_arm        (pps_arm),
      .pps_period     (pps_period),
      .pps_period_frac(pps_period_frac),
      .pps_width      (pps_width),
      .queue_empty    (pps_queue_empty),
      .pps            (pps),
      .pps_armed      (pps_armed),
      .pps_fired      (pps_fired),
      .pps_skipped    (pps_skipped),
      .pps_qerr       (pps_qerr),
      .record_time    (pps_record_time),
      .record_index   (pps_record_index),
      .record_slot    (pps_record_slot),
      .record_count   (pps_record_count)
  );

  dm_time_mark u_mark (
      .clk           (clk),
      .rst_n         (rst_n),
      .sample_index  (fe_sample_index),
      .slot          (fe_slot),
      .pps_mode      (pps_mode),
      .time_mark_sync(time_mark_sync),
      .tm_valid      (tm_valid),
      .tm_time       (tm_time),
      .tm_missed     (tm_missed)
  );

  // the epoch registers step to the next epoch at the end of the meas_dropped
  // cycle, so they still hold the dropped epoch's index in it
  dm_time_evt u_evt (
      .clk             (clk),
      .rst_n           (rst_n),
      .sample_index    (sample_index),
      .pps_fired       (pps_fired),
      .pps_skipped     (pps_skipped),
      .pps_qerr        (pps_qerr),
      .pps_record_time (pps_record_time),
      .pps_record_index(pps_record_index),
      .pps_record_slot (pps_record_slot),
      .pps_record_count(pps_record_count),
      .tm_valid        (tm_valid),
      .tm_time         (tm_time),
      .drop_valid      (meas_dropped),
      .drop_index      ({epoch_high_reg, epoch_low_reg}),
      .drop_number     (meas_epoch_number),
      .pps_queue_empty (pps_queue_empty),
      .m_evt_valid     (m_evt_valid),
      .m_evt_ready     (m_evt_ready),
      .m_evt_data      (m_evt_data),
      .m_evt_last      (m_evt_last)
  );

  assign meas_running = running_reg;
  assign meas_busy = running_reg || (start_stage_reg != 5'd0) || banks_busy;

endmodule
