module dm_acq_rec (
    input         clk,
    input         rst_n,
    input         capture_refused,
    input         capture_late,
    input  [63:0] capture_index,
    input  [ 2:0] capture_dwells,
    input         search_refused,
    input         search_two_codes,
    input         search_bpsk,
    input         search_flip,
    input  [ 7:0] search_slot_a,
    input  [ 7:0] search_slot_b,
    input  [63:0] search_index,
    input  [31:0] search_centre,
    input  [ 5:0] search_span,
    input  [ 2:0] search_dwells,
    input         result_valid,
    input         run_two_codes,
    input         run_bpsk,
    input         run_flip,
    input  [ 7:0] run_slot_a,
    input  [ 7:0] run_slot_b,
    input  [63:0] run_index,
    input  [31:0] run_centre,
    input  [ 5:0] run_span,
    input  [ 2:0] run_dwells,
    input  [31:0] result_peak_value,
    input  [15:0] result_peak_delay,
    input  [ 7:0] result_peak_bin,
    input  [31:0] result_second_value,
    input  [15:0] result_second_delay,
    input  [ 7:0] result_second_bin,
    input  [31:0] result_mean,
    input  [31:0] result_cycles,
    input  [ 2:0] cmd_in_flight,
    output        cmd_hold,
    output        result_sent,
    output        m_rec_valid,
    input         m_rec_ready,
    output [63:0] m_rec_data,
    output        m_rec_last
);

  `include "dm_defs.vh"

  localparam [15:0] STAGGER_MS = 16'd6;
  localparam DEPTH = 4;
  localparam [3:0] DEPTH_LIMIT = DEPTH;
  localparam [3:0] BURST = 4'd2;

  // refused commands wait in a small queue and go ahead of a search result
  reg         capture_q_reg [0:DEPTH-1];
  reg         late_q_reg    [0:DEPTH-1];
  reg         two_q_reg     [0:DEPTH-1];
  reg         bpsk_q_reg    [0:DEPTH-1];
  reg         flip_q_reg    [0:DEPTH-1];
  reg  [ 7:0] slot_a_q_reg  [0:DEPTH-1];
  reg  [ 7:0] slot_b_q_reg  [0:DEPTH-1];
  reg  [63:0] index_q_reg   [0:DEPTH-1];
  reg  [31:0] centre_q_reg  [0:DEPTH-1];
  reg  [ 5:0] span_q_reg    [0:DEPTH-1];
  reg  [ 2:0] dwells_q_reg  [0:DEPTH-1];
  reg  [ 1:0] write_ptr_reg;
  reg  [ 1:0] read_ptr_reg;
  reg  [ 2:0] count_reg;
  wire        push_search;
  wire        push_capture;
  wire [ 1:0] capture_slot;
  wire        pop;

  assign push_search  = search_refused && (count_reg < DEPTH);
  assign push_capture = capture_refused && ((count_reg + {2'd0, push_search}) < DEPTH);
  assign capture_slot = write_ptr_reg + {1'b0, push_search};

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= 2'd0;
      read_ptr_reg  <= 2'd0;
      count_reg     <= 3'd0;
    end else begin
      write_ptr_reg <= write_ptr_reg + {1'b0, push_search} + {1'b0, push_capture};
      if (pop) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {2'd0, push_search} + {2'd0, push_capture} - {2'd0, pop};
    end
  end

  always @(posedge clk) begin
    if (push_search) begin
      capture_q_reg[write_ptr_reg] <= 1'b0;
      late_q_reg[write_ptr_reg]    <= 1'b0;
      two_q_reg[write_ptr_reg]     <= search_two_codes;
      bpsk_q_reg[write_ptr_reg]    <= search_bpsk;
      flip_q_reg[write_ptr_reg]    <= search_flip;
      slot_a_q_reg[write_ptr_reg]  <= search_slot_a;
      slot_b_q_reg[write_ptr_reg]  <= search_slot_b;
      index_q_reg[write_ptr_reg]   <= search_index;
      centre_q_reg[write_ptr_reg]  <= search_centre;
      span_q_reg[write_ptr_reg]    <= search_span;
      dwells_q_reg[write_ptr_reg]  <= search_dwells;
    end
    if (push_capture) begin
      capture_q_reg[capture_slot] <= 1'b1;
      late_q_reg[capture_slot]    <= capture_late;
      two_q_reg[capture_slot]     <= 1'b0;
      bpsk_q_reg[capture_slot]    <= 1'b0;
      flip_q_reg[capture_slot]    <= 1'b0;
      slot_a_q_reg[capture_slot]  <= 8'd0;
      slot_b_q_reg[capture_slot]  <= 8'd0;
      index_q_reg[capture_slot]   <= capture_index;
      centre_q_reg[capture_slot]  <= 32'd0;
      span_q_reg[capture_slot]    <= 6'd0;
      dwells_q_reg[capture_slot]  <= capture_dwells;
    end
  end

  // command hold
  // The hold is a register and its source reacts one cycle late, so up to
  // two more cycles of commands can arrive after the count below. Each cycle
  // can bring a capture and a search, so two entries are kept per cycle.
  reg        hold_reg;
  wire [3:0] reserved;
  wire [3:0] unseen;

  assign reserved = {1'b0, count_reg} - {3'd0, pop} + {1'b0, cmd_in_flight};
  assign unseen   = hold_reg ? BURST : BURST + BURST;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= 1'b0;
    end else begin
      hold_reg <= (reserved + unseen) > DEPTH_LIMIT;
    end
  end

  // search result
  reg        result_pending_reg;
  reg        result_two_reg;
  reg        result_bpsk_reg;
  reg        result_flip_reg;
  reg [ 7:0] result_slot_a_reg;
  reg [ 7:0] result_slot_b_reg;
  reg [63:0] result_index_reg;
  reg [31:0] result_centre_reg;
  reg [ 5:0] result_span_reg;
  reg [ 2:0] result_dwells_reg;
  reg [31:0] result_peak_value_reg;
  reg [15:0] result_peak_delay_reg;
  reg [ 7:0] result_peak_bin_reg;
  reg [31:0] result_second_value_reg;
  reg [15:0] result_second_delay_reg;
  reg [ 7:0] result_second_bin_reg;
  reg [31:0] result_mean_reg;
  reg [31:0] result_cycles_reg;

  always @(posedge clk) begin
    if (result_valid) begin
      result_two_reg          <= run_two_codes;
      result_bpsk_reg         <= run_bpsk;
      result_flip_reg         <= run_flip;
      result_slot_a_reg       <= run_slot_a;
      result_slot_b_reg       <= run_slot_b;
      result_index_reg        <= run_index;
      result_centre_reg       <= run_centre;
      result_span_reg         <= run_span;
      result_dwells_reg       <= run_dwells;
      result_peak_value_reg   <= result_peak_value;
      result_peak_delay_reg   <= result_peak_delay;
      result_peak_bin_reg     <= result_peak_bin;
      result_second_value_reg <= result_second_value;
      result_second_delay_reg <= result_second_delay;
      result_second_bin_reg   <= result_second_bin;
      result_mean_reg         <= result_mean;
      result_cycles_reg       <= result_cycles;
    end
  end

  // beats, shifted out of an eight-word register
  reg            busy_reg;
  reg            last_reg;
  reg            sending_result_reg;
  reg            sent_reg;
  reg     [ 2:0] beat_reg;
  reg     [63:0] word_reg           [0:7];
  wire           start_refusal;
  wire           start_result;
  wire           accepted;
  reg     [15:0] flags;
  integer        i;

  assign start_refusal = !busy_reg && (count_reg != 3'd0);
  assign start_result  = !busy_reg && (count_reg == 3'd0) && result_pending_reg;
  assign pop           = start_refusal;
  assign accepted      = busy_reg && m_rec_ready;

  always @(*) begin
    flags = 16'd0;
    flags[3:0] = `DM_REC_ACQ;
    if (start_refusal) begin
      flags[`DM_ACQ_FLAG_REFUSED]   = 1'b1;
      flags[`DM_ACQ_FLAG_LATE]      = late_q_reg[read_ptr_reg];
      flags[`DM_ACQ_FLAG_TWO_CODES] = two_q_reg[read_ptr_reg];
      flags[`DM_ACQ_FLAG_BPSK]      = bpsk_q_reg[read_ptr_reg];
      flags[`DM_ACQ_FLAG_CAPTURE]   = capture_q_reg[read_ptr_reg];
      flags[`DM_ACQ_FLAG_FLIP]      = flip_q_reg[read_ptr_reg];
    end else begin
      flags[`DM_ACQ_FLAG_TWO_CODES] = result_two_reg;
      flags[`DM_ACQ_FLAG_BPSK]      = result_bpsk_reg;
      flags[`DM_ACQ_FLAG_FLIP]      = result_flip_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg           <= 1'b0;
      last_reg           <= 1'b0;
      sending_result_reg <= 1'b0;
      sent_reg           <= 1'b0;
      beat_reg           <= 3'd0;
      result_pending_reg <= 1'b0;
    end else begin
      if (result_valid) begin
        result_pending_reg <= 1'b1;
      end else if (start_result) begin
        result_pending_reg <= 1'b0;
      end
      sent_reg <= accepted && last_reg && sending_result_reg;
      if (start_refusal || start_result) begin
        sending_result_reg <= start_result;
        busy_reg <= 1'b1;
        last_reg <= 1'b0;
        beat_reg <= 3'd0;
      end else if (accepted) begin
        beat_reg <= beat_reg + 1'b1;
        last_reg <= (beat_reg == 3'd6);
        if (beat_reg == 3'd7) begin
          busy_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start_refusal) begin
      word_reg[0] <= {32'd0, slot_b_q_reg[read_ptr_reg], slot_a_q_reg[read_ptr_reg], flags};
      word_reg[1] <= index_q_reg[read_ptr_reg];
      word_reg[2] <= 64'd0;
      word_reg[3] <= 64'd0;
      word_reg[4] <= 64'd0;
      word_reg[5] <= {
        STAGGER_MS,
        5'd0,
        dwells_q_reg[read_ptr_reg],
        2'd0,
        span_q_reg[read_ptr_reg],
        centre_q_reg[read_ptr_reg]
      };
      word_reg[6] <= 64'd0;
      word_reg[7] <= 64'd0;
    end else if (start_result) begin
      word_reg[0] <= {32'd0, result_slot_b_reg, result_slot_a_reg, flags};
      word_reg[1] <= result_index_reg;
      word_reg[2] <= {result_second_value_reg, result_peak_value_reg};
      word_reg[3] <= {
        {8{result_second_bin_reg[7]}},
        result_second_bin_reg,
        result_second_delay_reg,
        {8{result_peak_bin_reg[7]}},
        result_peak_bin_reg,
        result_peak_delay_reg
      };
      word_reg[4] <= {result_cycles_reg, result_mean_reg};
      word_reg[5] <= {
        STAGGER_MS, 5'd0, result_dwells_reg, 2'd0, result_span_reg, result_centre_reg
      };
      word_reg[6] <= 64'd0;
      word_reg[7] <= 64'd0;
    end else if (accepted) begin
      for (i = 0; i < 7; i = i + 1) begin
        word_reg[i] <= word_reg[i+1];
      end
    end
  end

  assign cmd_hold    = hold_reg;
  assign result_sent = sent_reg;
  assign m_rec_valid = busy_reg;
  assign m_rec_data  = word_reg[0];
  assign m_rec_last  = last_reg;

endmodule
