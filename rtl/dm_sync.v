`include "dm_defs.vh"

module dm_sync #(
    parameter ENGINES = 4
) (
    input                  clk,
    input                  rst_n,
    input                  feed_valid,
    input  [          4:0] feed_channel,
    input  [          7:0] feed_flags,
    input  [        383:0] feed_sums,
    input  [         63:0] feed_first_index,
    input  [         17:0] feed_length,
    input  [          4:0] feed_epoch,
    input  [         15:0] feed_second,
    input  [          7:0] feed_jumps,
    input  [          7:0] feed_slews,
    input  [        511:0] trk_status,
    input  [         63:0] ch_sec_sel,
    input  [         99:0] sec_code,
    input  [         31:0] sync_cfg,
    input  [  ENGINES-1:0] run_valid,
    input  [5*ENGINES-1:0] run_channel,
    output                 feed_hold,
    output [         31:0] sync_done,
    output [         31:0] sync_polarity,
    output                 sync_step_valid,
    output [          4:0] sync_step_channel,
    output                 sync_step_dir,
    output                 sync_slew_valid,
    input                  sync_slew_ready,
    output [          4:0] sync_slew_channel,
    output [         31:0] sync_slew_chips,
    output [        511:0] sync_status,
    output                 sync_irq,
    output                 m_rec_valid,
    input                  m_rec_ready,
    output [         63:0] m_rec_data,
    output                 m_rec_last
);

  localparam NCH = 8 * ENGINES;
  localparam CH_ADDR_W = (ENGINES == 1) ? 3 : 5;
  localparam CHIPS = 25;
  localparam STAGES = 15;
  localparam FEED_LEAD = 3;
  localparam HOLD_STAGES = STAGES - FEED_LEAD - 1;
  localparam PHASE_LOCK_BIT = 11;
  localparam DEFAULT_LOSS = 5'd8;

  `include "dm_sync_state.vh"

  // SYNC_CFG fields
  localparam CFG_STEP_OFF = 0;
  localparam CFG_MAX_ERRORS_LSB = 1;
  localparam CFG_LOSS_LSB = 4;
  localparam CFG_DATA_INVERT = 8;
  localparam CFG_SHIFT_LSB = 16;

  // state RAM words
  // The last word holds NUMBER, SYM_COUNT and REC_EPOCH. REC_NUMBER is not
  // stored because it equals NUMBER - SYM_COUNT while a record is open.
  localparam WORD_W = 64;
  localparam WORDS = 6;
  localparam LAST_WORD_W = F_REC_NUMBER - (WORDS - 1) * WORD_W;
  localparam WORD_ADDR_W = 3;
  localparam STATE_ADDR_W = WORD_ADDR_W + CH_ADDR_W;

  // pipeline stages, stage k high in cycle k + 1 after the beat
  // A close beat runs the pipeline like a feed beat, on a channel picked from
  // the close marks, in a cycle with no feed beat.
  reg  [STAGES-1:0] stage_reg;
  reg               close_go_reg;
  reg  [       4:0] pick_channel_reg;
  wire              beat_valid = feed_valid || close_go_reg;
  wire [       4:0] beat_channel = close_go_reg ? pick_channel_reg : feed_channel;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= {STAGES{1'b0}};
    end else begin
      stage_reg <= {stage_reg[STAGES-2:0], beat_valid};
    end
  end

  // per-channel flags outside the state RAM
  reg  [   NCH-1:0] init_reg;
  reg  [   NCH-1:0] slew_sent_reg;
  reg  [   NCH-1:0] done_reg;
  reg  [   NCH-1:0] polarity_reg;
  reg  [NCH*16-1:0] status_reg;

  // slew request register
  reg               slew_valid_reg;
  reg  [       4:0] slew_channel_reg;
  reg  [      31:0] slew_chips_reg;
  wire              slew_fire = slew_valid_reg && sync_slew_ready;

  // beat capture
  reg  [       4:0] ch_reg;
  reg               close_reg;
  reg  [       7:0] flags_reg;
  reg  [      31:0] pilot_i_reg;
  reg  [      31:0] pilot_q_reg;
  reg  [      31:0] data_i_reg;
  reg  [      63:0] first_index_reg;
  reg  [       4:0] epoch_reg;
  reg  [       7:0] slews_reg;
  reg               short_jump_reg;
  reg               phase_lock_reg;
  reg  [      24:0] code_reg;
  reg               init_bit_reg;
  reg               slew_sent_bit_reg;
  reg               slew_free_reg;
  reg               step_off_reg;
  reg  [       2:0] max_errors_reg;
  reg  [       4:0] loss_limit_reg;
  reg               data_invert_reg;
  reg  [       4:0] shift_reg;

  wire [       1:0] feed_sec_sel = ch_sec_sel[2*beat_channel+:2];
  wire [       3:0] feed_loss = sync_cfg[CFG_LOSS_LSB+:4];

  always @(posedge clk) begin
    if (beat_valid) begin
      ch_reg            <= beat_channel;
      close_reg         <= close_go_reg;
      flags_reg         <= close_go_reg ? 8'd0 : feed_flags;
      pilot_i_reg       <= feed_sums[4*32+:32];
      pilot_q_reg       <= feed_sums[5*32+:32];
      data_i_reg        <= feed_sums[10*32+:32];
      first_index_reg   <= feed_first_index;
      epoch_reg         <= feed_epoch;
      slews_reg         <= feed_slews;
      short_jump_reg    <= feed_flags[`DM_DUMP_JUMPED] && feed_length[17:16] == 2'd0;
      phase_lock_reg    <= trk_status[16*beat_channel+PHASE_LOCK_BIT];
      code_reg          <= sec_code[CHIPS*feed_sec_sel+:CHIPS];
      init_bit_reg      <= init_reg[beat_channel[CH_ADDR_W-1:0]];
      slew_sent_bit_reg <= slew_sent_reg[beat_channel[CH_ADDR_W-1:0]];
      slew_free_reg     <= !slew_valid_reg;
      step_off_reg      <= sync_cfg[CFG_STEP_OFF];
      max_errors_reg    <= sync_cfg[CFG_MAX_ERRORS_LSB+:3];
      loss_limit_reg    <= (feed_loss == 4'd0) ? DEFAULT_LOSS : {1'b0, feed_loss};
      data_invert_reg   <= sync_cfg[CFG_DATA_INVERT];
      shift_reg         <= sync_cfg[CFG_SHIFT_LSB+:5];
    end
  end

  // channel state RAM
  // A channel's state is read one word a cycle in the first six cycles of its
  // beat and written back from nx_reg in cycles 10 to 15, before the next beat
  // can start.
  wire [WORDS-1:0] read_word = {stage_reg[WORDS-2:0], beat_valid};
  wire [WORDS-1:0] write_word = stage_reg[9+:WORDS];
  wire ram_write = |write_word;
  wire [CH_ADDR_W-1:0] ch_index = ch_reg[CH_ADDR_W-1:0];
  wire [CH_ADDR_W-1:0] ram_channel = beat_valid ? beat_channel[CH_ADDR_W-1:0] : ch_index;
  reg [WORD_ADDR_W-1:0] ram_word;
  reg [WORD_W-1:0] ram_wdata;
  wire [WORD_W-1:0] ram_rdata;
  wire [STATE_W-1:0] nx_reg;
  integer w;

  always @* begin
    ram_word  = {WORD_ADDR_W{1'b0}};
    ram_wdata = {WORD_W{1'b0}};
    for (w = 0; w < WORDS; w = w + 1) begin
      if (read_word[w] || write_word[w]) begin
        ram_word = w[WORD_ADDR_W-1:0];
      end
      if (write_word[w]) begin
        if (w == WORDS - 1) begin
          ram_wdata = {{(WORD_W - LAST_WORD_W) {1'b0}}, nx_reg[F_NUMBER+:LAST_WORD_W]};
        end else begin
          ram_wdata = nx_reg[w*WORD_W+:WORD_W];
        end
      end
    end
  end

  dm_ram_sp #(
      .WIDTH     (WORD_W),
      .DEPTH     (WORDS * NCH),
      .ADDR_WIDTH(STATE_ADDR_W)
  ) u_state_ram (
      .clk  (clk),
      .en   ((|read_word) || ram_write),
      .we   (ram_write),
      .addr ({ram_word, ram_channel}),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // state at the start of the beat, word by word
  wire    [ WORD_W-1:0] entry = init_bit_reg ? ram_rdata : {WORD_W{1'b0}};
  reg     [STATE_W-1:0] st_reg;
  integer               v;

  always @(posedge clk) begin
    for (v = 0; v < WORDS - 1; v = v + 1) begin
      if (stage_reg[v]) begin
        st_reg[v*WORD_W+:WORD_W] <= entry;
      end
    end
    if (stage_reg[WORDS-1]) begin
      st_reg[F_NUMBER+:LAST_WORD_W] <= entry[LAST_WORD_W-1:0];
    end
    if (stage_reg[WORDS]) begin
      st_reg[F_REC_NUMBER+:32] <= st_reg[F_NUMBER+:32] - {27'd0, st_reg[F_SYM_COUNT+:5]};
    end
  end

  wire [                24:0] st_hist = st_reg[F_HIST+:25];
  wire [                 4:0] st_fill = st_reg[F_FILL+:5];
  wire [                 4:0] st_last_epoch = st_reg[F_LAST_EPOCH+:5];
  wire                        st_last_valid = st_reg[F_LAST_VALID];
  wire [                 7:0] st_last_slews = st_reg[F_LAST_SLEWS+:8];
  wire [                 4:0] st_d = st_reg[F_D+:5];
  wire                        st_pol = st_reg[F_POL];
  wire [                31:0] st_before = st_reg[F_BEFORE+:32];
  wire [                31:0] st_acc = st_reg[F_ACC+:32];
  wire                        st_data_pol = st_reg[F_DATA_POL];
  wire [                 4:0] st_sym_count = st_reg[F_SYM_COUNT+:5];
  wire [                63:0] st_rec_index = st_reg[F_REC_INDEX+:64];
  wire [                31:0] st_rec_number = st_reg[F_REC_NUMBER+:32];
  wire [                 4:0] st_rec_epoch = st_reg[F_REC_EPOCH+:5];
  wire                        st_rec_pol = st_reg[F_REC_POL];
  wire [SYMBOLS*SYMBOL_W-1:0] st_syms = st_reg[F_SYMS+:SYMBOLS*SYMBOL_W];

  // beat arithmetic
  wire [                24:0] hist_new_reg;
  wire [                 4:0] fill_new_reg;
  wire                        cont_reg;
  wire                        slewed_reg;
  wire                        expected_reg;
  wire [                 4:0] phase_reg;
  wire [                 7:0] symbol_reg;
  wire [                31:0] acc_new_reg;
  wire                        fell_reg;
  wire [                31:0] chips_reg;

  dm_sync_beat u_beat (
      .clk         (clk),
      .stage       (stage_reg[6:0]),
      .pilot_i     (pilot_i_reg),
      .pilot_q     (pilot_q_reg),
      .data_i      (data_i_reg),
      .epoch       (epoch_reg),
      .slews       (slews_reg),
      .short_jump  (short_jump_reg),
      .phase_lock  (phase_lock_reg),
      .shift       (shift_reg),
      .hist        (st_hist),
      .fill        (st_fill),
      .last_epoch  (st_last_epoch),
      .last_valid  (st_last_valid),
      .last_slews  (st_last_slews),
      .offset      (st_d),
      .acc         (st_acc),
      .power_before(st_before),
      .data_pol    (st_data_pol),
      .hist_new_reg(hist_new_reg),
      .fill_new_reg(fill_new_reg),
      .cont_reg    (cont_reg),
      .slewed_reg  (slewed_reg),
      .expected_reg(expected_reg),
      .phase_reg   (phase_reg),
      .symbol_reg  (symbol_reg),
      .acc_new_reg (acc_new_reg),
      .fell_reg    (fell_reg),
      .chips_reg   (chips_reg)
  );

  // correlation
  wire       unique_reg;
  wire       found_half_reg;
  wire       found_pol_reg;
  wire [4:0] found_d_reg;
  wire [4:0] errors_reg;

  dm_sync_corr u_corr (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (stage_reg[2]),
      .in_hist       (hist_new_reg),
      .in_code       (code_reg),
      .in_max_errors (max_errors_reg),
      .in_step_off   (step_off_reg),
      .in_phase      (phase_reg),
      .in_epoch      (epoch_reg),
      .in_pol        (st_pol),
      .unique_reg    (unique_reg),
      .found_half_reg(found_half_reg),
      .found_pol_reg (found_pol_reg),
      .found_d_reg   (found_d_reg),
      .errors_reg    (errors_reg)
  );

  // state machine
  wire             done_next_reg;
  wire             polarity_next_reg;
  wire             want_slew_reg;
  wire             clear_sent_reg;
  wire             irq_pending_reg;
  wire [SLOTS-1:0] push_reg;
  wire [      1:0] reason_reg;
  wire [      4:0] lost_errors_reg;
  wire [     31:0] step_after_reg;
  wire             step_back_reg;
  wire             step_pending_reg;
  wire             step_dir_pending_reg;
  wire [      4:0] sym_total_reg;
  wire             start_or_gps = flags_reg[`DM_DUMP_START] || flags_reg[`DM_DUMP_GPS];

  dm_sync_fsm #(
      .WIDTH(STATE_W)
  ) u_fsm (
      .clk                 (clk),
      .rst_n               (rst_n),
      .decide              (stage_reg[8]),
      .close               (close_reg),
      .st_reg              (st_reg),
      .flags_reg           (flags_reg),
      .epoch_reg           (epoch_reg),
      .slews_reg           (slews_reg),
      .first_index_reg     (first_index_reg),
      .sign                (pilot_i_reg[31]),
      .phase_lock_reg      (phase_lock_reg),
      .slew_sent_bit_reg   (slew_sent_bit_reg),
      .slew_free_reg       (slew_free_reg),
      .data_invert_reg     (data_invert_reg),
      .loss_limit_reg      (loss_limit_reg),
      .done_now            (done_reg[ch_index]),
      .polarity_now        (polarity_reg[ch_index]),
      .hist_new_reg        (hist_new_reg),
      .fill_new_reg        (fill_new_reg),
      .cont_reg            (cont_reg),
      .slewed_reg          (slewed_reg),
      .expected_reg        (expected_reg),
      .symbol_reg          (symbol_reg),
      .acc_new_reg         (acc_new_reg),
      .fell_reg            (fell_reg),
      .unique_reg          (unique_reg),
      .found_half_reg      (found_half_reg),
      .found_pol_reg       (found_pol_reg),
      .found_d_reg         (found_d_reg),
      .errors_reg          (errors_reg),
      .nx_reg              (nx_reg),
      .done_next_reg       (done_next_reg),
      .polarity_next_reg   (polarity_next_reg),
      .want_slew_reg       (want_slew_reg),
      .clear_sent_reg      (clear_sent_reg),
      .irq_pending_reg     (irq_pending_reg),
      .push_reg            (push_reg),
      .reason_reg          (reason_reg),
      .lost_errors_reg     (lost_errors_reg),
      .step_after_reg      (step_after_reg),
      .step_back_reg       (step_back_reg),
      .step_pending_reg    (step_pending_reg),
      .step_dir_pending_reg(step_dir_pending_reg),
      .sym_total_reg       (sym_total_reg)
  );


  // channel outputs
  wire [15:0] status_word = {
    nx_reg[F_STEPS+:3],
    nx_reg[F_FILL+:5],
    1'b0,
    flags_reg[`DM_DUMP_GPS],
    nx_reg[F_DATA_POL],
    polarity_next_reg,
    done_next_reg,
    nx_reg[F_STATE+:3]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      init_reg     <= {NCH{1'b0}};
      done_reg     <= {NCH{1'b0}};
      polarity_reg <= {NCH{1'b0}};
      status_reg   <= {NCH * 16{1'b0}};
    end else if (stage_reg[9] && !close_reg) begin
      init_reg[ch_index]          <= 1'b1;
      done_reg[ch_index]          <= done_next_reg;
      polarity_reg[ch_index]      <= polarity_next_reg;
      status_reg[16*ch_index+:16] <= status_word;
    end
  end

  // step request
  reg       step_valid_reg;
  reg [4:0] step_channel_reg;
  reg       step_dir_reg;
  reg       irq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_valid_reg   <= 1'b0;
      step_channel_reg <= 5'd0;
      step_dir_reg     <= 1'b0;
      irq_reg          <= 1'b0;
    end else begin
      step_valid_reg <= stage_reg[9] && step_pending_reg;
      irq_reg        <= stage_reg[9] && irq_pending_reg;
      if (stage_reg[9] && step_pending_reg) begin
        step_channel_reg <= ch_reg;
        step_dir_reg     <= step_dir_pending_reg;
      end
    end
  end

  // slew request and sent bits
  always @(posedge clk) begin
    if (!rst_n) begin
      slew_valid_reg   <= 1'b0;
      slew_channel_reg <= 5'd0;
      slew_chips_reg   <= 32'd0;
      slew_sent_reg    <= {NCH{1'b0}};
    end else begin
      if (slew_fire) begin
        slew_valid_reg <= 1'b0;
      end else if (stage_reg[9] && want_slew_reg) begin
        slew_valid_reg   <= 1'b1;
        slew_channel_reg <= ch_reg;
        slew_chips_reg   <= chips_reg;
      end
      if (stage_reg[9] && clear_sent_reg) begin
        slew_sent_reg[ch_index] <= 1'b0;
      end
      if (slew_fire) begin
        slew_sent_reg[slew_channel_reg[CH_ADDR_W-1:0]] <= 1'b1;
      end
    end
  end

  // record close marks
  // The engine's run pulse marks its channel. dm_trk feeds no dump of the
  // channel that it takes after the pulse, so once the pipeline is empty the
  // open record holds every symbol of the old run. A mark of a channel with no
  // open record is dropped in an empty cycle, and a START or GPS beat, which
  // closes the record itself, drops the mark too.
  reg     [NCH-1:0] mark_reg;
  reg     [NCH-1:0] open_reg;
  reg     [NCH-1:0] run_hit;
  reg     [NCH-1:0] mark_done;
  wire              pipe_empty = stage_reg == {STAGES{1'b0}} && !beat_valid;
  wire    [NCH-1:0] mark_live = mark_reg & open_reg;
  wire    [NCH-1:0] mark_keep = mark_reg & ~mark_done & (pipe_empty ? open_reg : {NCH{1'b1}});
  integer           e;
  integer           m;

  always @* begin
    run_hit   = {NCH{1'b0}};
    mark_done = {NCH{1'b0}};
    for (e = 0; e < ENGINES; e = e + 1) begin
      for (m = 0; m < NCH; m = m + 1) begin
        if (run_valid[e] && run_channel[5*e+:5] == m[4:0]) begin
          run_hit[m] = 1'b1;
        end
      end
    end
    if (close_go_reg) begin
      mark_done[pick_channel_reg[CH_ADDR_W-1:0]] = 1'b1;
    end
    if (stage_reg[9] && start_or_gps) begin
      mark_done[ch_index] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_reg <= {NCH{1'b0}};
      open_reg <= {NCH{1'b0}};
    end else begin
      mark_reg <= mark_keep | run_hit;
      if (stage_reg[9]) begin
        open_reg[ch_index] <= nx_reg[F_SYM_COUNT+:5] != 5'd0;
      end
    end
  end

  // lowest live mark, registered
  reg     [4:0] pick_next;
  reg           pick_valid_reg;
  integer       p;

  always @* begin
    pick_next = 5'd0;
    for (p = NCH - 1; p >= 0; p = p - 1) begin
      if (mark_live[p]) begin
        pick_next = p[4:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg   <= 1'b0;
      pick_channel_reg <= 5'd0;
    end else begin
      pick_valid_reg   <= mark_live != {NCH{1'b0}};
      pick_channel_reg <= pick_next;
    end
  end

  // feed hold and close beat
  // While a mark waits, feed_hold stops the reads of dm_trk, whose feed beat
  // follows a read by three cycles. A close beat starts once the hold has
  // been seen for three cycles and the last beat is 16 cycles old, and the
  // hold stays up until a read can no longer land within 16 cycles of it.
  reg hold_reg;
  reg [FEED_LEAD-2:0] hold_seen_reg;
  wire close_in_flight = close_reg && stage_reg[HOLD_STAGES-1:0] != {HOLD_STAGES{1'b0}};
  wire pick_live = pick_valid_reg && mark_live[pick_channel_reg[CH_ADDR_W-1:0]];
  wire close_ready = hold_reg && hold_seen_reg == {FEED_LEAD - 1{1'b1}} &&
      stage_reg[STAGES-2:0] == {STAGES - 1{1'b0}} && !beat_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg      <= 1'b0;
      hold_seen_reg <= {FEED_LEAD - 1{1'b0}};
      close_go_reg  <= 1'b0;
    end else begin
      hold_reg      <= mark_reg != {NCH{1'b0}} || close_go_reg || close_in_flight;
      hold_seen_reg <= {hold_seen_reg[FEED_LEAD-3:0], hold_reg};
      close_go_reg  <= close_ready && pick_live;
    end
  end

  // records
  wire [NCH-1:0] lost_sticky;

  dm_sync_rec #(
      .NCH(NCH)
  ) u_rec (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (stage_reg[14:9]),
      .push_mask     (push_reg),
      .restart       (stage_reg[9] && start_or_gps),
      .channel       (ch_reg),
      .first_index   (first_index_reg),
      .old_count     (st_sym_count),
      .old_index     (st_rec_index),
      .old_number    (st_rec_number),
      .old_epoch     (st_rec_epoch),
      .old_polarity  (st_rec_pol),
      .old_symbols   (st_syms),
      .new_count     (sym_total_reg),
      .new_index     (nx_reg[F_REC_INDEX+:64]),
      .new_number    (nx_reg[F_REC_NUMBER+:32]),
      .new_epoch     (nx_reg[F_REC_EPOCH+:5]),
      .new_polarity  (nx_reg[F_REC_POL]),
      .new_symbols   (nx_reg[F_SYMS+:SYMBOLS*SYMBOL_W]),
      .lost_reason   (reason_reg),
      .lost_errors   (lost_errors_reg),
      .offset        (nx_reg[F_D+:5]),
      .pilot_polarity(nx_reg[F_POL]),
      .data_polarity (nx_reg[F_DATA_POL]),
      .chips         (chips_reg),
      .step_dir      (step_dir_pending_reg),
      .step_back     (step_back_reg),
      .step_before   (nx_reg[F_BEFORE+:32]),
      .step_after    (step_after_reg),
      .lost_sticky   (lost_sticky),
      .m_rec_valid   (m_rec_valid),
      .m_rec_ready   (m_rec_ready),
      .m_rec_data    (m_rec_data),
      .m_rec_last    (m_rec_last)
  );

  // outputs
  genvar channel;
  generate
    for (channel = 0; channel < 32; channel = channel + 1) begin : g_out
      if (channel < NCH) begin : g_present
        assign sync_done[channel] = done_reg[channel];
        assign sync_polarity[channel] = polarity_reg[channel];
        assign sync_status[16*channel+:16] = status_reg[16*channel+:16] |
            {8'd0, lost_sticky[channel], 7'd0};
      end else begin : g_absent
        assign sync_done[channel]          = 1'b0;
        assign sync_polarity[channel]      = 1'b0;
        assign sync_status[16*channel+:16] = 16'd0;
      end
    end
  endgenerate

  assign sync_step_valid   = step_valid_reg;
  assign sync_step_channel = step_channel_reg;
  assign sync_step_dir     = step_dir_reg;
  assign sync_slew_valid   = slew_valid_reg;
  assign sync_slew_channel = slew_channel_reg;
  assign sync_slew_chips   = slew_chips_reg;
  assign sync_irq          = irq_reg;
  assign feed_hold         = hold_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, feed_length[15:0], feed_second, feed_jumps, feed_sums[383:352],
      feed_sums[319:192], feed_sums[127:0], flags_reg[7], flags_reg[5:2], sync_cfg[31:21], sync_cfg[15:9], trk_status};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
