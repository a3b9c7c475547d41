`include "dm_defs.vh"

module dm_sync_fsm #(
    parameter WIDTH = 394
) (
    input clk,
    input rst_n,
    input decide,
    input close,

    input [WIDTH-1:0] st_reg,
    input [      7:0] flags_reg,
    input [      4:0] epoch_reg,
    input [      7:0] slews_reg,
    input [     63:0] first_index_reg,
    input             sign,
    input             phase_lock_reg,
    input             slew_sent_bit_reg,
    input             slew_free_reg,
    input             data_invert_reg,
    input [      4:0] loss_limit_reg,
    input             done_now,
    input             polarity_now,

    input [24:0] hist_new_reg,
    input [ 4:0] fill_new_reg,
    input        cont_reg,
    input        slewed_reg,
    input        expected_reg,
    input [ 7:0] symbol_reg,
    input [31:0] acc_new_reg,
    input        fell_reg,
    input        unique_reg,
    input        found_half_reg,
    input        found_pol_reg,
    input [ 4:0] found_d_reg,
    input [ 4:0] errors_reg,

    output reg [WIDTH-1:0] nx_reg,
    output reg             done_next_reg,
    output reg             polarity_next_reg,
    output reg             want_slew_reg,
    output reg             clear_sent_reg,
    output reg             irq_pending_reg,
    output reg [      5:0] push_reg,
    output reg [      1:0] reason_reg,
    output reg [      4:0] lost_errors_reg,
    output reg [     31:0] step_after_reg,
    output reg             step_back_reg,
    output reg             step_pending_reg,
    output reg             step_dir_pending_reg,
    output reg [      4:0] sym_total_reg
);

  `include "dm_sync_state.vh"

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

  // push slots
  localparam SLOT_BEFORE = 0;
  localparam SLOT_AFTER = 1;
  localparam SLOT_LOST = 2;
  localparam SLOT_GAINED = 3;
  localparam SLOT_POLARITY = 4;
  localparam SLOT_STEP = 5;

  localparam CHIPS = 25;
  localparam CONFIRM_DUMPS = 5'd25;
  localparam SLEW_TIMEOUT = 5'd8;
  localparam POWER_DUMPS = 5'd8;
  localparam SETTLE_DUMPS = 5'd2;

  wire [2:0] st_state = st_reg[F_STATE+:3];
  wire [24:0] st_hist = st_reg[F_HIST+:25];
  wire [4:0] st_d = st_reg[F_D+:5];
  wire st_half = st_reg[F_HALF];
  wire st_pol = st_reg[F_POL];
  wire [4:0] st_count = st_reg[F_COUNT+:5];
  wire [31:0] st_acc = st_reg[F_ACC+:32];
  wire st_data_pol = st_reg[F_DATA_POL];
  wire [2:0] st_steps = st_reg[F_STEPS+:3];
  wire [4:0] st_sym_count = st_reg[F_SYM_COUNT+:5];
  wire [SYMBOLS*SYMBOL_W-1:0] st_syms = st_reg[F_SYMS+:SYMBOLS*SYMBOL_W];
  wire [31:0] st_number = st_reg[F_NUMBER+:32];

  // state machine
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
  wire partial = flags_reg[`DM_DUMP_PARTIAL];

  // The first dump that shows the slew is checked even when a jump at the same
  // boundary made it partial.
  wire check_dump = partial && !flags_reg[`DM_DUMP_GPS] && st_state == ST_SLEW &&
      slew_sent_bit_reg && slewed_reg;
  wire keep = phase_lock_reg && cont_reg;
  wire               confirms = unique_reg && found_d_reg == st_d && found_half_reg == st_half &&
      (st_half || found_pol_reg == st_pol);

  always @* begin
    nx               = st_reg;
    done_next        = done_now;
    polarity_next    = polarity_now;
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

    if (close) begin
      // close beat: queue the open record and leave the rest as it is
      push_next[SLOT_BEFORE] = st_sym_count != 5'd0;
      nx[F_SYM_COUNT+:5]     = 5'd0;
    end else if (start_or_gps) begin
      // restart keeps only the symbol number
      push_next[SLOT_BEFORE] = st_sym_count != 5'd0;
      nx                     = {STATE_W{1'b0}};
      nx[F_NUMBER+:32]       = st_number;
      done_next              = 1'b0;
      polarity_next          = 1'b0;
    end else if (full_e1 || check_dump) begin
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
              nx[F_HIST+:25]           = partial ? st_hist : {sign, st_hist[24:1]};
              nx[F_FILL+:5]            = partial ? 5'd0 : 5'd1;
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
  always @(posedge clk) begin
    if (decide) begin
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
    end else if (decide) begin
      push_reg <= push_next;
    end
  end

  // symbol count of the record closed after the symbol
  always @(posedge clk) begin
    if (decide) begin
      sym_total_reg <= sym_total;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_flags = &{1'b0, flags_reg[7], flags_reg[5:2]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
