module dm_time #(
    parameter ENGINES = 4
) (
    input                        clk,
    input                        rst_n,
    input                        sample_valid,
    input      [           63:0] sample_index,
    input      [            2:0] slot,
    input                        meas_start,
    input      [           63:0] meas_origin,
    input      [           63:0] meas_index,
    input                        meas_stop,
    input                        global_pending,
    input      [           31:0] global_period,
    output reg                   global_applied,
    output reg                   latch_now,
    input      [    ENGINES-1:0] latch_valid,
    // the engine, the channel's upper bits and the sample index of a beat are
    // checked by the bound checker, so the logic takes only what it stores
    // verilator lint_off UNUSEDSIGNAL
    input      [  5*ENGINES-1:0] latch_channel,
    input      [ 64*ENGINES-1:0] latch_sample_index,
    input      [256*ENGINES-1:0] latch_data,
    // verilator lint_on UNUSEDSIGNAL
    input      [128*ENGINES-1:0] trk_status,
    output reg                   m_rec_valid,
    input                        m_rec_ready,
    output reg [           63:0] m_rec_data,
    output reg                   m_rec_last,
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

  localparam CHANNELS = 8 * ENGINES;
  localparam [4:0] LAST_CHANNEL = CHANNELS[4:0] - 5'd1;
  localparam STATE_BITS = 194;
  localparam STATUS_W = 16;
  localparam ENTRY_W = STATE_BITS + STATUS_W;
  localparam HALF_W = 32;
  localparam PIECE_W = 16;
  localparam PIECES = 4;
  localparam PERIOD_W = 26;
  localparam [31:0] PERIOD_MIN = 32'd562500;
  localparam [31:0] PERIOD_MAX = 32'd56250000;
  localparam [PERIOD_W-1:0] PERIOD_RESET = 26'd56250000;
  localparam [HALF_W-1:0] LEAD = `DM_MEAS_LEAD;
  localparam [3:0] BEATS_PER_ENGINE = 4'd8;
  localparam [3:0] LATCH_CYCLES = 4'd8;

  localparam [1:0] BANK_FREE = 2'd0;
  localparam [1:0] BANK_FILLING = 2'd1;
  localparam [1:0] BANK_FULL = 2'd2;

  localparam [2:0] WRITER_IDLE = 3'd0;
  localparam [2:0] WRITER_READ = 3'd1;
  localparam [2:0] WRITER_WAIT = 3'd2;
  localparam [2:0] WRITER_SEND = 3'd3;
  localparam [2:0] WRITER_FINISH = 3'd4;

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
  reg [1:0] advance_reg;
  reg [PERIOD_W-1:0] period_reg;
  reg [31:0] epoch_count_reg;
  reg match_low_reg;
  reg match_high_reg;
  reg hit_reg;
  reg armed_reg;
  reg [3:0] latch_count_reg;

  // latch banks
  reg [1:0] bank_state_reg[0:1];
  reg fill_bank_reg;
  reg drain_bank_reg;
  reg [3:0] beats_reg[0:ENGINES-1];
  reg [128*ENGINES-1:0] status_reg;
  reg [63:0] meta_index_reg[0:1];
  reg [31:0] meta_number_reg[0:1];
  reg [15:0] meta_dropped_reg[0:1];
  reg [PERIOD_W-1:0] meta_period_reg[0:1];
  reg drop_flag_reg;

  // record writer
  reg [2:0] writer_reg;
  reg [4:0] channel_reg;
  reg [2:0] beat_reg;
  reg [ENTRY_W-1:0] entry_reg;
  reg [ENTRY_W-1:0] read_entry;

  reg [63:0] word;
  reg all_beats;
  reg [PERIOD_W-1:0] period_taken;

  wire other_bank = ~fill_bank_reg;
  wire other_free = (bank_state_reg[other_bank] == BANK_FREE);
  wire decide = running_reg && hit_reg && (slot == 3'd7) && !meas_stop && !meas_start;
  wire                 take_global = global_pending && !global_applied &&
                                     (decide || (!running_reg && start_stage_reg == 5'd0));
  wire [ PERIOD_W-1:0] period_clamped = (global_period < PERIOD_MIN) ? PERIOD_MIN[PERIOD_W-1:0] :
                                        (global_period > PERIOD_MAX) ? PERIOD_MAX[PERIOD_W-1:0] :
                                        global_period[PERIOD_W-1:0];
  wire load_beat = (writer_reg == WRITER_SEND) && (!m_rec_valid || m_rec_ready);
  wire drain_done = (writer_reg == WRITER_FINISH) && m_rec_valid && m_rec_ready;
  wire [1:0] read_engine = channel_reg[4:3];
  wire [63:0] origin = {origin_high_reg, origin_low_reg};
  wire [ENGINES*ENTRY_W-1:0] rdata_bank0;
  wire [ENGINES*ENTRY_W-1:0] rdata_bank1;

  integer e;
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
      advance_reg <= 2'd0;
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
      advance_reg <= {advance_reg[0], decide};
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

  // latch strobe, drops and bank hand-over
  always @(posedge clk) begin
    if (!rst_n) begin
      latch_now <= 1'b0;
      latch_count_reg <= 4'd0;
      bank_state_reg[0] <= BANK_FREE;
      bank_state_reg[1] <= BANK_FREE;
      fill_bank_reg <= 1'b1;
      drain_bank_reg <= 1'b0;
      drop_flag_reg <= 1'b0;
      meas_dropped_count <= 16'd0;
      meas_dropped <= 1'b0;
      for (e = 0; e < ENGINES; e = e + 1) begin
        beats_reg[e] <= 4'd0;
      end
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
      if (load_beat && beat_reg == 3'd0) begin
        drop_flag_reg <= 1'b0;
      end
      if (decide) begin
        if (other_free) begin
          latch_now <= 1'b1;
          latch_count_reg <= LATCH_CYCLES;
          fill_bank_reg <= other_bank;
          bank_state_reg[other_bank] <= BANK_FILLING;
          for (e = 0; e < ENGINES; e = e + 1) begin
            beats_reg[e] <= 4'd0;
          end
        end else begin
          drop_flag_reg <= 1'b1;
          meas_dropped  <= 1'b1;
          if (meas_dropped_count != 16'hffff) begin
            meas_dropped_count <= meas_dropped_count + 1'b1;
          end
        end
      end else if (bank_state_reg[fill_bank_reg] == BANK_FILLING) begin
        for (e = 0; e < ENGINES; e = e + 1) begin
          if (latch_valid[e]) begin
            beats_reg[e] <= beats_reg[e] + 1'b1;
          end
        end
        if (all_beats) begin
          bank_state_reg[fill_bank_reg] <= BANK_FULL;
        end
      end
      if (drain_done) begin
        bank_state_reg[drain_bank_reg] <= BANK_FREE;
        drain_bank_reg <= ~drain_bank_reg;
      end
    end
  end

  always @* begin
    all_beats = 1'b1;
    for (e = 0; e < ENGINES; e = e + 1) begin
      if (beats_reg[e] != BEATS_PER_ENGINE) begin
        all_beats = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (decide && other_free) begin
      status_reg <= trk_status;
      meta_index_reg[other_bank] <= {epoch_high_reg, epoch_low_reg};
      meta_number_reg[other_bank] <= epoch_count_reg;
      meta_dropped_reg[other_bank] <= meas_dropped_count;
      meta_period_reg[other_bank] <= period_taken;
    end
  end

  // bank memories, one per engine
  genvar g;
  generate
    for (g = 0; g < ENGINES; g = g + 1) begin : g_engine
      wire [2:0] channel = latch_channel[5*g+:3];
      wire [127:0] engine_status = status_reg[128*g+:128];
      wire [ENTRY_W-1:0] entry = {
        engine_status[{channel, 4'd0}+:16], latch_data[256*g+:STATE_BITS]
      };
      wire write = latch_valid[g] && (bank_state_reg[fill_bank_reg] == BANK_FILLING);
      wire read = (writer_reg == WRITER_READ) && (read_engine == g);

      dm_ram_sp #(
          .WIDTH     (ENTRY_W),
          .DEPTH     (8),
          .ADDR_WIDTH(3)
      ) u_bank0 (
          .clk  (clk),
          .en   ((write && !fill_bank_reg) || (read && !drain_bank_reg)),
          .we   (write && !fill_bank_reg),
          .addr (write && !fill_bank_reg ? channel : channel_reg[2:0]),
          .wdata(entry),
          .rdata(rdata_bank0[ENTRY_W*g+:ENTRY_W])
      );

      dm_ram_sp #(
          .WIDTH     (ENTRY_W),
          .DEPTH     (8),
          .ADDR_WIDTH(3)
      ) u_bank1 (
          .clk  (clk),
          .en   ((write && fill_bank_reg) || (read && drain_bank_reg)),
          .we   (write && fill_bank_reg),
          .addr (write && fill_bank_reg ? channel : channel_reg[2:0]),
          .wdata(entry),
          .rdata(rdata_bank1[ENTRY_W*g+:ENTRY_W])
      );
    end
  endgenerate

  // record writer
  always @(posedge clk) begin
    if (!rst_n) begin
      writer_reg <= WRITER_IDLE;
      channel_reg <= 5'd0;
      beat_reg <= 3'd0;
      m_rec_valid <= 1'b0;
      m_rec_last <= 1'b0;
    end else begin
      if (m_rec_valid && m_rec_ready) begin
        m_rec_valid <= 1'b0;
      end
      case (writer_reg)
        WRITER_IDLE: begin
          if (bank_state_reg[drain_bank_reg] == BANK_FULL) begin
            writer_reg  <= WRITER_READ;
            channel_reg <= 5'd0;
          end
        end
        WRITER_READ: begin
          writer_reg <= WRITER_WAIT;
        end
        WRITER_WAIT: begin
          writer_reg <= WRITER_SEND;
          beat_reg   <= 3'd0;
        end
        WRITER_SEND: begin
          if (load_beat) begin
            m_rec_valid <= 1'b1;
            m_rec_last <= (beat_reg == 3'd7);
            beat_reg <= beat_reg + 1'b1;
            if (beat_reg == 3'd7) begin
              if (channel_reg == LAST_CHANNEL) begin
                writer_reg <= WRITER_FINISH;
              end else begin
                writer_reg  <= WRITER_READ;
                channel_reg <= channel_reg + 1'b1;
              end
            end
          end
        end
        WRITER_FINISH: begin
          if (drain_done) begin
            writer_reg <= WRITER_IDLE;
          end
        end
        default: begin
          writer_reg <= WRITER_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (writer_reg == WRITER_WAIT) begin
      entry_reg <= read_entry;
    end
    if (load_beat) begin
      m_rec_data <= word;
    end
  end

  // bank output of the engine being read
  always @* begin
    read_entry = {ENTRY_W{1'b0}};
    for (e = 0; e < ENGINES; e = e + 1) begin
      if (read_engine == e[1:0]) begin
        read_entry = read_entry | (drain_bank_reg ? rdata_bank1[ENTRY_W*e+:ENTRY_W] :
                                   rdata_bank0[ENTRY_W*e+:ENTRY_W]);
      end
    end
  end

  always @* begin
    word = 64'd0;
    case (beat_reg)
      3'd0: begin
        word[3:0] = `DM_REC_MEAS;
        word[`DM_MEAS_FLAG_EPOCH_DROPPED] = drop_flag_reg;
        word[`DM_MEAS_FLAG_RUNNING] = entry_reg[192];
        word[`DM_MEAS_FLAG_GPS] = entry_reg[193];
        word[23:16] = {3'd0, channel_reg};
      end
      3'd1: word = meta_index_reg[drain_bank_reg];
      3'd2: word = entry_reg[63:0];
      3'd3: word = {entry_reg[191:176], entry_reg[111:64]};
      3'd4: word = entry_reg[175:112];
      3'd5: begin
        word = {
          entry_reg[ENTRY_W-1:STATE_BITS],
          meta_dropped_reg[drain_bank_reg],
          meta_number_reg[drain_bank_reg]
        };
      end
      3'd6: word[PERIOD_W-1:0] = meta_period_reg[drain_bank_reg];
      default: word = 64'd0;
    endcase
  end

  // pps steering, time marks and their event records
  wire [95:0] pps_record_time;
  wire [63:0] pps_record_index;
  wire [ 2:0] pps_record_slot;
  wire [63:0] pps_record_count;
  wire        pps_queue_empty;

  dm_time_pps u_pps (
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
      .sample_index  (sample_index),
      .slot          (slot),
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
  assign meas_busy = running_reg || (start_stage_reg != 5'd0) ||
                     (bank_state_reg[0] != BANK_FREE) || (bank_state_reg[1] != BANK_FREE);

endmodule
