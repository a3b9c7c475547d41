`include "dm_defs.vh"

module dm_sync #(
    parameter ENGINES = 4
) (
    input          clk,
    input          rst_n,
    input          feed_valid,
    input  [  4:0] feed_channel,
    input  [  7:0] feed_flags,
    input  [383:0] feed_sums,
    input  [ 63:0] feed_first_index,
    input  [ 17:0] feed_length,
    input  [  4:0] feed_epoch,
    input  [ 15:0] feed_second,
    input  [  7:0] feed_jumps,
    input  [  7:0] feed_slews,
    input  [511:0] trk_status,
    input  [ 63:0] ch_sec_sel,
    input  [ 99:0] sec_code,
    input  [ 31:0] sync_cfg,
    output [ 31:0] sync_done,
    output [ 31:0] sync_polarity,
    output         sync_step_valid,
    output [  4:0] sync_step_channel,
    output         sync_step_dir,
    output         sync_slew_valid,
    input          sync_slew_ready,
    output [  4:0] sync_slew_channel,
    output [ 31:0] sync_slew_chips,
    output [511:0] sync_status,
    output         sync_irq,
    output         m_rec_valid,
    input          m_rec_ready,
    output [ 63:0] m_rec_data,
    output         m_rec_last
);

  localparam NCH = 8 * ENGINES;
  localparam CH_ADDR_W = (ENGINES == 1) ? 3 : 5;
  localparam CHIPS = 25;
  localparam SYMBOLS = 16;
  localparam SYMBOL_W = 8;
  localparam STAGES = 15;
  localparam PHASE_LOCK_BIT = 11;
  localparam CONFIRM_DUMPS = 5'd25;
  localparam SLEW_TIMEOUT = 5'd8;
  localparam POWER_DUMPS = 5'd8;
  localparam SETTLE_DUMPS = 5'd2;
  localparam DEFAULT_LOSS = 5'd8;

  // channel states
  localparam [2:0] ST_SEARCH = 3'd0;
  localparam [2:0] ST_CONFIRM = 3'd1;
  localparam [2:0] ST_SLEW = 3'd2;
  localparam [2:0] ST_SYNCED = 3'd3;
  localparam [2:0] ST_STEP_MEASURE = 3'd4;
  localparam [2:0] ST_STEP_SETTLE = 3'd5;
  localparam [2:0] ST_STEP_AFTER = 3'd6;
  localparam [2:0] ST_STEP_BACK = 3'd7;

  // loss reasons
  localparam [1:0] LOSS_ERRORS = 2'd1;
  localparam [1:0] LOSS_PHASE = 2'd2;
  localparam [1:0] LOSS_SLEW = 2'd3;

  // SYNC_CFG fields
  localparam CFG_STEP_OFF = 0;
  localparam CFG_MAX_ERRORS_LSB = 1;
  localparam CFG_LOSS_LSB = 4;
  localparam CFG_DATA_INVERT = 8;
  localparam CFG_SHIFT_LSB = 16;

  // state fields, in the order of the state RAM words
  localparam F_HIST = 0;
  localparam F_FILL = F_HIST + 25;
  localparam F_LAST_EPOCH = F_FILL + 5;
  localparam F_LAST_VALID = F_LAST_EPOCH + 5;
  localparam F_LAST_SLEWS = F_LAST_VALID + 1;
  localparam F_D = F_LAST_SLEWS + 8;
  localparam F_HALF = F_D + 5;
  localparam F_POL = F_HALF + 1;
  localparam F_DATA_POL = F_POL + 1;
  localparam F_STATE = F_DATA_POL + 1;
  localparam F_COUNT = F_STATE + 3;
  localparam F_STEPS = F_COUNT + 5;
  localparam F_REC_POL = F_STEPS + 3;
  localparam F_ACC = F_REC_POL + 1;
  localparam F_BEFORE = F_ACC + 32;
  localparam F_REC_INDEX = F_BEFORE + 32;
  localparam F_SYMS = F_REC_INDEX + 64;
  localparam F_NUMBER = F_SYMS + SYMBOLS * SYMBOL_W;
  localparam F_SYM_COUNT = F_NUMBER + 32;
  localparam F_REC_EPOCH = F_SYM_COUNT + 5;
  localparam F_REC_NUMBER = F_REC_EPOCH + 5;
  localparam STATE_W = F_REC_NUMBER + 32;

  // state RAM words
  // The last word holds NUMBER, SYM_COUNT and REC_EPOCH. REC_NUMBER is not
  // stored because it equals NUMBER - SYM_COUNT while a record is open.
  localparam WORD_W = 64;
  localparam WORDS = 6;
  localparam LAST_WORD_W = F_REC_NUMBER - (WORDS - 1) * WORD_W;
  localparam WORD_ADDR_W = 3;
  localparam STATE_ADDR_W = WORD_ADDR_W + CH_ADDR_W;

  // push slots
  localparam SLOT_BEFORE = 0;
  localparam SLOT_AFTER = 1;
  localparam SLOT_LOST = 2;
  localparam SLOT_GAINED = 3;
  localparam SLOT_POLARITY = 4;
  localparam SLOT_STEP = 5;
  localparam SLOTS = 6;

  // pipeline stages, stage k high in cycle k + 1 after the beat
  reg [STAGES-1:0] stage_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= {STAGES{1'b0}};
    end else begin
      stage_reg <= {stage_reg[STAGES-2:0], feed_valid};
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
  reg  [       7:0] flags_reg;
  reg  [      31:0] pilot_i_reg;
  reg  [      31:0] pilot_q_reg;
  reg  [      31:0] data_i_reg;
  reg  [      63:0] first_index_reg;
  reg  [       4:0] epoch_reg;
  reg  [       7:0] slews_reg;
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

  wire [       1:0] feed_sec_sel = ch_sec_sel[2*feed_channel+:2];
  wire [       3:0] feed_loss = sync_cfg[CFG_LOSS_LSB+:4];

  always @(posedge clk) begin
    if (feed_valid) begin
      ch_reg            <= feed_channel;
      flags_reg         <= feed_flags;
      pilot_i_reg       <= feed_sums[4*32+:32];
      pilot_q_reg       <= feed_sums[5*32+:32];
      data_i_reg        <= feed_sums[10*32+:32];
      first_index_reg   <= feed_first_index;
      epoch_reg         <= feed_epoch;
      slews_reg         <= feed_slews;
      phase_lock_reg    <= trk_status[16*feed_channel+PHASE_LOCK_BIT];
      code_reg          <= sec_code[CHIPS*feed_sec_sel+:CHIPS];
      init_bit_reg      <= init_reg[feed_channel[CH_ADDR_W-1:0]];
      slew_sent_bit_reg <= slew_sent_reg[feed_channel[CH_ADDR_W-1:0]];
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
  wire [WORDS-1:0] read_word = {stage_reg[WORDS-2:0], feed_valid};
  wire [WORDS-1:0] write_word = stage_reg[9+:WORDS];
  wire ram_write = |write_word;
  wire [CH_ADDR_W-1:0] ch_index = ch_reg[CH_ADDR_W-1:0];
  wire [CH_ADDR_W-1:0] ram_channel = feed_valid ? feed_channel[CH_ADDR_W-1:0] : ch_index;
  reg [WORD_ADDR_W-1:0] ram_word;
  reg [WORD_W-1:0] ram_wdata;
  wire [WORD_W-1:0] ram_rdata;
  reg [STATE_W-1:0] nx_reg;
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

  wire [                 2:0] st_state = st_reg[F_STATE+:3];
  wire [                24:0] st_hist = st_reg[F_HIST+:25];
  wire [                 4:0] st_fill = st_reg[F_FILL+:5];
  wire [                 4:0] st_last_epoch = st_reg[F_LAST_EPOCH+:5];
  wire                        st_last_valid = st_reg[F_LAST_VALID];
  wire [                 7:0] st_last_slews = st_reg[F_LAST_SLEWS+:8];
  wire [                 4:0] st_d = st_reg[F_D+:5];
  wire                        st_half = st_reg[F_HALF];
  wire                        st_pol = st_reg[F_POL];
  wire [                 4:0] st_count = st_reg[F_COUNT+:5];
  wire [                31:0] st_before = st_reg[F_BEFORE+:32];
  wire [                31:0] st_acc = st_reg[F_ACC+:32];
  wire                        st_data_pol = st_reg[F_DATA_POL];
  wire [                 2:0] st_steps = st_reg[F_STEPS+:3];
  wire [                 4:0] st_sym_count = st_reg[F_SYM_COUNT+:5];
  wire [                63:0] st_rec_index = st_reg[F_REC_INDEX+:64];
  wire [                31:0] st_rec_number = st_reg[F_REC_NUMBER+:32];
  wire [                 4:0] st_rec_epoch = st_reg[F_REC_EPOCH+:5];
  wire                        st_rec_pol = st_reg[F_REC_POL];
  wire [SYMBOLS*SYMBOL_W-1:0] st_syms = st_reg[F_SYMS+:SYMBOLS*SYMBOL_W];
  wire [                31:0] st_number = st_reg[F_NUMBER+:32];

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
      .stage       (stage_reg[4:0]),
      .pilot_i     (pilot_i_reg),
      .pilot_q     (pilot_q_reg),
      .data_i      (data_i_reg),
      .epoch       (epoch_reg),
      .slews       (slews_reg),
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
  wire sign = pilot_i_reg[31];
  reg [STATE_W-1:0] nx;
  reg done_next;
  reg polarity_next;
  reg want_slew;
  reg clear_sent;
  reg step_next;
  reg step_dir_next;
  reg irq_next;
  reg [SLOTS-1:0] push_next;
  reg [1:0] reason_next;
  reg [4:0] lost_errors_next;
  reg [31:0] step_after_next;
  reg step_back_next;
  reg [4:0] sym_index;
  reg [4:0] sym_total;
  reg [SYMBOLS*SYMBOL_W-1:0] syms_base;
  reg lost;
  reg [4:0] count_inc;
  integer k;

  wire start_or_gps = flags_reg[`DM_DUMP_START] || flags_reg[`DM_DUMP_GPS];
  wire full_e1 = !flags_reg[`DM_DUMP_PARTIAL] && !flags_reg[`DM_DUMP_GPS];
  wire keep = phase_lock_reg && cont_reg;
  wire               confirms = unique_reg && found_d_reg == st_d && found_half_reg == st_half &&
      (st_half || found_pol_reg == st_pol);

  always @* begin
    nx               = st_reg;
    done_next        = done_reg[ch_reg[CH_ADDR_W-1:0]];
    polarity_next    = polarity_reg[ch_reg[CH_ADDR_W-1:0]];
    want_slew        = 1'b0;
    clear_sent       = 1'b0;
    step_next        = 1'b0;
    step_dir_next    = 1'b0;
    irq_next         = 1'b0;
    push_next        = {SLOTS{1'b0}};
    reason_next      = 2'd0;
    lost_errors_next = 5'd0;
    step_after_next  = 32'd0;
    step_back_next   = 1'b0;
    sym_index        = 5'd0;
    sym_total        = 5'd0;
    syms_base        = {SYMBOLS * SYMBOL_W{1'b0}};
    lost             = 1'b0;
    count_inc        = st_count + 5'd1;

    if (start_or_gps) begin
      // restart keeps only the symbol number
      push_next[SLOT_BEFORE] = st_sym_count != 5'd0;
      nx                     = {STATE_W{1'b0}};
      nx[F_NUMBER+:32]       = st_number;
      done_next              = 1'b0;
      polarity_next          = 1'b0;
    end else if (full_e1) begin
      nx[F_LAST_EPOCH+:5] = epoch_reg;
      nx[F_LAST_VALID]    = 1'b1;
      nx[F_LAST_SLEWS+:8] = slews_reg;

      case (st_state)
        ST_SEARCH, ST_CONFIRM: begin
          nx[F_HIST+:25] = hist_new_reg;
          nx[F_FILL+:5]  = fill_new_reg;
          if (!keep) begin
            nx[F_STATE+:3] = ST_SEARCH;
          end else if (fill_new_reg == CHIPS) begin
            if (st_state == ST_CONFIRM && count_inc != CONFIRM_DUMPS) begin
              nx[F_COUNT+:5] = count_inc;
            end else if (st_state == ST_CONFIRM && confirms) begin
              nx[F_COUNT+:5] = 5'd0;
              nx[F_ACC+:32]  = 32'd0;
              if (st_half) begin
                nx[F_STATE+:3] = ST_STEP_MEASURE;
              end else begin
                nx[F_STATE+:3] = ST_SLEW;
                clear_sent     = 1'b1;
                want_slew      = slew_free_reg;
              end
            end else if (unique_reg) begin
              nx[F_STATE+:3] = ST_CONFIRM;
              nx[F_D+:5]     = found_d_reg;
              nx[F_HALF]     = found_half_reg;
              nx[F_POL]      = found_pol_reg;
              nx[F_COUNT+:5] = 5'd0;
            end else begin
              nx[F_STATE+:3] = ST_SEARCH;
            end
          end
        end

        ST_SLEW: begin
          if (!slew_sent_bit_reg) begin
            want_slew = slew_free_reg;
          end else if (slewed_reg) begin
            if (expected_reg) begin
              nx[F_STATE+:3]           = ST_SYNCED;
              nx[F_HIST+:25]           = {sign, st_hist[24:1]};
              nx[F_FILL+:5]            = 5'd1;
              nx[F_DATA_POL]           = st_pol ^ data_invert_reg;
              nx[F_SYM_COUNT+:5]       = 5'd0;
              done_next                = 1'b1;
              polarity_next            = st_pol;
              push_next[SLOT_GAINED]   = 1'b1;
              push_next[SLOT_POLARITY] = 1'b1;
              irq_next                 = 1'b1;
            end else begin
              nx[F_STATE+:3] = ST_SEARCH;
              nx[F_FILL+:5]  = 5'd0;
            end
          end else if (count_inc == SLEW_TIMEOUT) begin
            nx[F_STATE+:3] = ST_SEARCH;
            nx[F_FILL+:5]  = 5'd0;
            nx[F_COUNT+:5] = 5'd0;
          end else begin
            nx[F_COUNT+:5] = count_inc;
          end
        end

        ST_SYNCED: begin
          // symbol first, closing a record that would not be consecutive
          if (st_sym_count != 5'd0 && !cont_reg) begin
            push_next[SLOT_BEFORE] = 1'b1;
            sym_index = 5'd0;
          end else begin
            sym_index = st_sym_count;
            if (st_sym_count != 5'd0) begin
              syms_base = st_syms;
            end
          end
          if (sym_index == 5'd0) begin
            nx[F_REC_INDEX+:64]  = first_index_reg;
            nx[F_REC_NUMBER+:32] = st_number;
            nx[F_REC_EPOCH+:5]   = epoch_reg;
            nx[F_REC_POL]        = st_data_pol;
          end
          for (k = 0; k < SYMBOLS; k = k + 1) begin
            if (sym_index == k[4:0]) begin
              syms_base[k*SYMBOL_W+:SYMBOL_W] = symbol_reg;
            end
          end
          nx[F_SYMS+:SYMBOLS*SYMBOL_W] = syms_base;
          sym_total = sym_index + 5'd1;
          nx[F_SYM_COUNT+:5] = sym_total;
          nx[F_NUMBER+:32] = st_number + 32'd1;

          nx[F_HIST+:25] = hist_new_reg;
          nx[F_FILL+:5] = fill_new_reg;

          // loss checks in order
          if (!phase_lock_reg) begin
            lost        = 1'b1;
            reason_next = LOSS_PHASE;
          end else if (slewed_reg && !cont_reg) begin
            lost        = 1'b1;
            reason_next = LOSS_SLEW;
          end else if (fill_new_reg == CHIPS && errors_reg >= loss_limit_reg) begin
            lost             = 1'b1;
            reason_next      = LOSS_ERRORS;
            lost_errors_next = errors_reg;
          end

          if (lost) begin
            nx[F_STATE+:3]        = ST_SEARCH;
            nx[F_DATA_POL]        = 1'b0;
            nx[F_SYM_COUNT+:5]    = 5'd0;
            done_next             = 1'b0;
            polarity_next         = 1'b0;
            push_next[SLOT_AFTER] = 1'b1;
            push_next[SLOT_LOST]  = 1'b1;
            irq_next              = 1'b1;
          end else if (sym_total == SYMBOLS) begin
            nx[F_SYM_COUNT+:5]    = 5'd0;
            push_next[SLOT_AFTER] = 1'b1;
          end
        end

        ST_STEP_MEASURE: begin
          nx[F_ACC+:32] = acc_new_reg;
          if (count_inc == POWER_DUMPS) begin
            nx[F_BEFORE+:32]     = acc_new_reg;
            nx[F_STATE+:3]       = ST_STEP_SETTLE;
            nx[F_COUNT+:5]       = 5'd0;
            nx[F_STEPS+:3]       = st_steps + 3'd1;
            step_next            = 1'b1;
            push_next[SLOT_STEP] = 1'b1;
            irq_next             = 1'b1;
          end else begin
            nx[F_COUNT+:5] = count_inc;
          end
        end

        ST_STEP_SETTLE: begin
          if (count_inc == SETTLE_DUMPS) begin
            nx[F_STATE+:3] = ST_STEP_AFTER;
            nx[F_COUNT+:5] = 5'd0;
            nx[F_ACC+:32]  = 32'd0;
          end else begin
            nx[F_COUNT+:5] = count_inc;
          end
        end

        ST_STEP_AFTER: begin
          nx[F_ACC+:32] = acc_new_reg;
          if (count_inc == POWER_DUMPS) begin
            nx[F_COUNT+:5] = 5'd0;
            if (fell_reg) begin
              nx[F_STATE+:3]       = ST_STEP_BACK;
              nx[F_STEPS+:3]       = st_steps + 3'd1;
              step_next            = 1'b1;
              step_dir_next        = 1'b1;
              step_back_next       = 1'b1;
              step_after_next      = acc_new_reg;
              push_next[SLOT_STEP] = 1'b1;
              irq_next             = 1'b1;
            end else begin
              nx[F_STATE+:3] = ST_SEARCH;
              nx[F_FILL+:5]  = 5'd0;
            end
          end else begin
            nx[F_COUNT+:5] = count_inc;
          end
        end

        default: begin
          nx[F_STATE+:3]       = ST_SEARCH;
          nx[F_FILL+:5]        = 5'd0;
          nx[F_STEPS+:3]       = st_steps + 3'd1;
          step_next            = 1'b1;
          step_dir_next        = 1'b1;
          step_back_next       = 1'b1;
          step_after_next      = st_acc;
          push_next[SLOT_STEP] = 1'b1;
          irq_next             = 1'b1;
        end
      endcase
    end
  end

  // beat results
  reg             done_next_reg;
  reg             polarity_next_reg;
  reg             want_slew_reg;
  reg             clear_sent_reg;
  reg             irq_pending_reg;
  reg [SLOTS-1:0] push_reg;
  reg [      1:0] reason_reg;
  reg [      4:0] lost_errors_reg;
  reg [     31:0] step_after_reg;
  reg             step_back_reg;
  reg             step_pending_reg;
  reg             step_dir_pending_reg;

  always @(posedge clk) begin
    if (stage_reg[8]) begin
      nx_reg               <= nx;
      done_next_reg        <= done_next;
      polarity_next_reg    <= polarity_next;
      want_slew_reg        <= want_slew;
      clear_sent_reg       <= clear_sent;
      irq_pending_reg      <= irq_next;
      reason_reg           <= reason_next;
      lost_errors_reg      <= lost_errors_next;
      step_after_reg       <= step_after_next;
      step_back_reg        <= step_back_next;
      step_pending_reg     <= step_next;
      step_dir_pending_reg <= step_dir_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      push_reg <= {SLOTS{1'b0}};
    end else if (stage_reg[8]) begin
      push_reg <= push_next;
    end
  end

  // symbol count of the record closed after the symbol
  reg [4:0] sym_total_reg;

  always @(posedge clk) begin
    if (stage_reg[8]) begin
      sym_total_reg <= sym_total;
    end
  end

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
    end else if (stage_reg[9]) begin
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

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, feed_length, feed_second, feed_jumps, feed_sums[383:352],
      feed_sums[319:192], feed_sums[127:0], flags_reg[7], flags_reg[5:2], sync_cfg[31:21], sync_cfg[15:9], trk_status};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
