module dm_regs_page (
    input clk,
    input rst_n,

    input        wr_en,
    input [ 4:0] wr_offset,
    input [31:0] wr_data,
    input        start_accepted,
    input        apply,

    input      [ 4:0] rd_offset,
    output reg [31:0] rd_data,

    input [ 3:0] engine_state,
    input [15:0] trk_status,
    input [ 7:0] late_count,
    input        mode_applied,
    input        start_late,
    input        update_late,
    input        run_refused,
    input [15:0] bj_status,
    input [15:0] sync_status,

    output [ 63:0] start_index,
    output [ 64:0] code_phase,
    output [ 31:0] carr_phase,
    output [ 31:0] code_rate,
    output [ 31:0] carr_rate,
    output [ 63:0] slew,
    output [ 63:0] mode,
    output [319:0] loop_cfg,
    output [ 15:0] bj_cfg,
    output         bj_enable,
    output [  1:0] pilot_replica,
    output [  1:0] sec_sel
);

  `include "dm_defs.vh"

  // page offsets in words
  localparam [4:0] OFF_STATUS = 5'd1;
  localparam [4:0] OFF_MODE = 5'd2;
  localparam [4:0] OFF_SPACING = 5'd3;
  localparam [4:0] OFF_BJ = 5'd4;
  localparam [4:0] OFF_LOOP_FIRST = 5'd5;
  localparam [4:0] OFF_START_LO = 5'd15;
  localparam [4:0] OFF_START_HI = 5'd16;
  localparam [4:0] OFF_START_FRAC = 5'd17;
  localparam [4:0] OFF_START_POS = 5'd18;
  localparam [4:0] OFF_START_SEC = 5'd19;
  localparam [4:0] OFF_START_CARR = 5'd20;
  localparam [4:0] OFF_CODE_RATE = 5'd21;
  localparam [4:0] OFF_CARR_RATE = 5'd22;
  localparam [4:0] OFF_SLEW_FRAC = 5'd23;
  localparam [4:0] OFF_SLEW_CHIPS = 5'd24;
  localparam [4:0] OFF_CNO = 5'd25;
  localparam [4:0] OFF_TRK = 5'd26;
  localparam [4:0] OFF_LATE = 5'd27;
  localparam [4:0] OFF_BJ_STATUS = 5'd28;
  localparam [4:0] OFF_SYNC_STATUS = 5'd29;

  localparam LOOP_WORDS = 10;
  localparam MODE_W = 25;
  localparam POS_W = `DM_CHIP_W + `DM_CODE_COUNT_W;
  localparam LATE_W = 8;

  // an earlier MODE can still apply in the engine just after a new one is
  // sent, and a new MODE cannot apply within 25 cycles of its command, so a
  // pulse inside this window belongs to the replaced MODE and takes the
  // replaced set, which is held until the window closes
  localparam GUARD_CYCLES = 16;
  localparam GUARD_W = 5;

  // CH_MODE fields
  localparam MODE_PILOT_LSB = 0;
  localparam MODE_ENGINE_MSB = 19;
  localparam MODE_SEC_LSB = 20;
  localparam MODE_BJ_ENABLE = 24;
  localparam [MODE_W-1:0] MODE_MASK = 25'h13fffff;

  // CH_STATUS fields
  localparam STATUS_CODE_LOCK = 4;
  localparam STATUS_PHASE_LOCK = 5;
  localparam STATUS_APPLY_PENDING = 6;
  localparam STATUS_START_LATE = 8;
  localparam STATUS_UPDATE_LATE = 9;
  localparam STATUS_RUN_REFUSED = 10;
  localparam TRK_CN0_W = 10;
  localparam TRK_CODE_LOCK = 10;
  localparam TRK_PHASE_LOCK = 11;

  // reserved bits of the loop words are not stored
  function [31:0] loop_mask;
    input integer index;
    begin
      case (index)
        0: loop_mask = 32'h0fff077f;
        1, 2, 3, 4, 5, 6: loop_mask = 32'h001fffff;
        default: loop_mask = 32'hffffffff;
      endcase
    end
  endfunction

  // shadow set
  reg [MODE_W-1:0] mode_reg;
  reg [31:0] spacing_reg;
  reg [15:0] bj_reg;
  reg [31:0] loop_reg[0:LOOP_WORDS-1];
  reg [63:0] start_index_reg;
  reg [31:0] start_frac_reg;
  reg [POS_W-1:0] start_pos_reg;
  reg [`DM_SECOND_W-1:0] start_sec_reg;
  reg [31:0] start_carr_reg;
  reg [31:0] code_rate_reg;
  reg [31:0] carr_rate_reg;
  reg [31:0] slew_frac_reg;
  reg [31:0] slew_chips_reg;

  // pending and active loop sets
  reg [31:0] pend_loop_reg[0:LOOP_WORDS-1];
  reg [15:0] pend_bj_reg;
  reg pend_bj_enable_reg;
  reg [1:0] pend_pilot_reg;
  reg [1:0] pend_sec_reg;
  reg apply_pending_reg;
  reg apply_pending_next;
  reg [31:0] act_loop_reg[0:LOOP_WORDS-1];
  reg [15:0] act_bj_reg;
  reg act_bj_enable_reg;
  reg [1:0] act_pilot_reg;
  reg [1:0] act_sec_reg;

  // replaced set inside the guard window
  wire [32*LOOP_WORDS-1:0] held_loop;
  reg [15:0] held_bj_reg;
  reg held_bj_enable_reg;
  reg [1:0] held_pilot_reg;
  reg [1:0] held_sec_reg;
  reg held_reg;
  reg held_next;

  reg [GUARD_W-1:0] guard_reg;
  reg [GUARD_W-1:0] guard_next;

  // status
  reg start_late_reg;
  reg update_late_reg;
  reg run_refused_reg;

  wire status_write = wr_en && wr_offset == OFF_STATUS;
  wire clear_start_late = status_write & wr_data[STATUS_START_LATE];
  wire clear_update_late = status_write & wr_data[STATUS_UPDATE_LATE];
  wire clear_run_refused = status_write & wr_data[STATUS_RUN_REFUSED];
  wire guarded = guard_reg != {GUARD_W{1'b0}};
  wire take_pending = mode_applied & apply_pending_reg & ~guarded & ~start_accepted;
  wire take_held = mode_applied & held_reg & ~start_accepted;
  wire hold_replaced = apply & ~guarded;

  always @* begin
    apply_pending_next = apply_pending_reg;
    if (take_pending || start_accepted) begin
      apply_pending_next = 1'b0;
    end
    if (apply) begin
      apply_pending_next = 1'b1;
    end

    guard_next = guard_reg;
    if (guarded) begin
      guard_next = guard_reg - 1'b1;
    end
    if (start_accepted) begin
      guard_next = {GUARD_W{1'b0}};
    end
    if (apply) begin
      guard_next = GUARD_CYCLES;
    end

    // an APPLY inside the window keeps the set from before the first one,
    // because a MODE replaced within 25 cycles of its command never applies
    held_next = held_reg;
    if (take_held || guard_next == {GUARD_W{1'b0}}) begin
      held_next = 1'b0;
    end
    if (hold_replaced) begin
      held_next = apply_pending_reg & ~take_pending & ~start_accepted;
    end
  end

  // shadow writes
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg <= {MODE_W{1'b0}};
      spacing_reg <= 32'd0;
      bj_reg <= 16'd0;
      start_index_reg <= 64'd0;
      start_frac_reg <= 32'd0;
      start_pos_reg <= {POS_W{1'b0}};
      start_sec_reg <= {`DM_SECOND_W{1'b0}};
      start_carr_reg <= 32'd0;
      code_rate_reg <= 32'd0;
      carr_rate_reg <= 32'd0;
      slew_frac_reg <= 32'd0;
      slew_chips_reg <= 32'd0;
    end else if (wr_en) begin
      case (wr_offset)
        OFF_MODE: mode_reg <= wr_data[MODE_W-1:0] & MODE_MASK;
        OFF_SPACING: spacing_reg <= wr_data;
        OFF_BJ: bj_reg <= wr_data[15:0];
        OFF_START_LO: start_index_reg[31:0] <= wr_data;
        OFF_START_HI: start_index_reg[63:32] <= wr_data;
        OFF_START_FRAC: start_frac_reg <= wr_data;
        OFF_START_POS: start_pos_reg <= wr_data[POS_W-1:0];
        OFF_START_SEC: start_sec_reg <= wr_data[`DM_SECOND_W-1:0];
        OFF_START_CARR: start_carr_reg <= wr_data;
        OFF_CODE_RATE: code_rate_reg <= wr_data;
        OFF_CARR_RATE: carr_rate_reg <= wr_data;
        OFF_SLEW_FRAC: slew_frac_reg <= wr_data;
        OFF_SLEW_CHIPS: slew_chips_reg <= wr_data;
        default: ;
      endcase
    end
  end

  // loop words through their three sets
  genvar word;
  genvar position;
  generate
    for (word = 0; word < LOOP_WORDS; word = word + 1) begin : g_loop
      localparam [4:0] OFFSET = OFF_LOOP_FIRST + word;
      localparam [31:0] MASK = loop_mask(word);

      always @(posedge clk) begin
        if (!rst_n) begin
          loop_reg[word] <= 32'd0;
        end else if (wr_en && wr_offset == OFFSET) begin
          loop_reg[word] <= wr_data & MASK;
        end
      end

      always @(posedge clk) begin
        if (apply) begin
          pend_loop_reg[word] <= loop_reg[word];
        end
      end

      // held copy keeps only the stored bits
      for (position = 0; position < 32; position = position + 1) begin : g_bit
        if (MASK[position]) begin : g_kept
          reg held_bit_reg;

          always @(posedge clk) begin
            if (hold_replaced) begin
              held_bit_reg <= pend_loop_reg[word][position];
            end
          end

          assign held_loop[32*word+position] = held_bit_reg;
        end else begin : g_reserved
          assign held_loop[32*word+position] = 1'b0;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          act_loop_reg[word] <= 32'd0;
        end else if (start_accepted) begin
          act_loop_reg[word] <= loop_reg[word];
        end else if (take_pending) begin
          act_loop_reg[word] <= pend_loop_reg[word];
        end else if (take_held) begin
          act_loop_reg[word] <= held_loop[32*word+:32];
        end
      end

      assign loop_cfg[32*word+:32] = act_loop_reg[word];
    end
  endgenerate

  // other loop-side fields
  always @(posedge clk) begin
    if (apply) begin
      pend_bj_reg <= bj_reg;
      pend_bj_enable_reg <= mode_reg[MODE_BJ_ENABLE];
      pend_pilot_reg <= mode_reg[MODE_PILOT_LSB+:2];
      pend_sec_reg <= mode_reg[MODE_SEC_LSB+:2];
    end
  end

  always @(posedge clk) begin
    if (hold_replaced) begin
      held_bj_reg <= pend_bj_reg;
      held_bj_enable_reg <= pend_bj_enable_reg;
      held_pilot_reg <= pend_pilot_reg;
      held_sec_reg <= pend_sec_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      act_bj_reg <= 16'd0;
      act_bj_enable_reg <= 1'b0;
      act_pilot_reg <= 2'd0;
      act_sec_reg <= 2'd0;
    end else if (start_accepted) begin
      act_bj_reg <= bj_reg;
      act_bj_enable_reg <= mode_reg[MODE_BJ_ENABLE];
      act_pilot_reg <= mode_reg[MODE_PILOT_LSB+:2];
      act_sec_reg <= mode_reg[MODE_SEC_LSB+:2];
    end else if (take_pending) begin
      act_bj_reg <= pend_bj_reg;
      act_bj_enable_reg <= pend_bj_enable_reg;
      act_pilot_reg <= pend_pilot_reg;
      act_sec_reg <= pend_sec_reg;
    end else if (take_held) begin
      act_bj_reg <= held_bj_reg;
      act_bj_enable_reg <= held_bj_enable_reg;
      act_pilot_reg <= held_pilot_reg;
      act_sec_reg <= held_sec_reg;
    end
  end

  // status
  always @(posedge clk) begin
    if (!rst_n) begin
      apply_pending_reg <= 1'b0;
      held_reg <= 1'b0;
      guard_reg <= {GUARD_W{1'b0}};
      start_late_reg <= 1'b0;
      update_late_reg <= 1'b0;
      run_refused_reg <= 1'b0;
    end else begin
      apply_pending_reg <= apply_pending_next;
      held_reg <= held_next;
      guard_reg <= guard_next;
      start_late_reg <= (start_late_reg & ~clear_start_late) | start_late;
      update_late_reg <= (update_late_reg & ~clear_update_late) | update_late;
      run_refused_reg <= (run_refused_reg & ~clear_run_refused) | run_refused;
    end
  end

  // read mux
  localparam integer LOOP_FIRST = 5;
  integer loop_word;

  always @* begin
    rd_data = 32'd0;
    case (rd_offset)
      OFF_STATUS: begin
        rd_data[3:0] = engine_state;
        rd_data[STATUS_CODE_LOCK] = trk_status[TRK_CODE_LOCK];
        rd_data[STATUS_PHASE_LOCK] = trk_status[TRK_PHASE_LOCK];
        rd_data[STATUS_APPLY_PENDING] = apply_pending_reg;
        rd_data[STATUS_START_LATE] = start_late_reg;
        rd_data[STATUS_UPDATE_LATE] = update_late_reg;
        rd_data[STATUS_RUN_REFUSED] = run_refused_reg;
      end
      OFF_MODE: rd_data[MODE_W-1:0] = mode_reg;
      OFF_SPACING: rd_data = spacing_reg;
      OFF_BJ: rd_data[15:0] = bj_reg;
      OFF_START_LO: rd_data = start_index_reg[31:0];
      OFF_START_HI: rd_data = start_index_reg[63:32];
      OFF_START_FRAC: rd_data = start_frac_reg;
      OFF_START_POS: rd_data[POS_W-1:0] = start_pos_reg;
      OFF_START_SEC: rd_data[`DM_SECOND_W-1:0] = start_sec_reg;
      OFF_START_CARR: rd_data = start_carr_reg;
      OFF_CODE_RATE: rd_data = code_rate_reg;
      OFF_CARR_RATE: rd_data = carr_rate_reg;
      OFF_SLEW_FRAC: rd_data = slew_frac_reg;
      OFF_SLEW_CHIPS: rd_data = slew_chips_reg;
      OFF_CNO: rd_data[TRK_CN0_W-1:0] = trk_status[TRK_CN0_W-1:0];
      OFF_TRK: rd_data[15:0] = trk_status;
      OFF_LATE: rd_data[LATE_W-1:0] = late_count;
      OFF_BJ_STATUS: rd_data[15:0] = bj_status;
      OFF_SYNC_STATUS: rd_data[15:0] = sync_status;
      default: begin
        for (loop_word = 0; loop_word < LOOP_WORDS; loop_word = loop_word + 1) begin
          if ({27'd0, rd_offset} == LOOP_FIRST + loop_word) begin
            rd_data = loop_reg[loop_word];
          end
        end
      end
    endcase
  end

  // command operands
  assign start_index = start_index_reg;
  assign code_phase = {start_sec_reg, start_pos_reg, start_frac_reg};
  assign carr_phase = start_carr_reg;
  assign code_rate = code_rate_reg;
  assign carr_rate = carr_rate_reg;
  assign slew = {slew_chips_reg, slew_frac_reg};
  assign mode = {12'd0, spacing_reg, mode_reg[MODE_ENGINE_MSB:0]};

  assign bj_cfg = act_bj_reg;
  assign bj_enable = act_bj_enable_reg;
  assign pilot_replica = act_pilot_reg;
  assign sec_sel = act_sec_reg;

endmodule
