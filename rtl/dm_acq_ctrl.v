module dm_acq_ctrl #(
    parameter POINTS = 16384,
    parameter DWELLS = 4,
    parameter SOURCE_LATENCY = 8
) (
    input         clk,
    input         rst_n,
    input  [63:0] acq_cmd_index,
    input         capture_start,
    input  [63:0] capture_index,
    input  [ 2:0] capture_dwells,
    input         search_start,
    input  [ 7:0] search_slot_a,
    input  [ 7:0] search_slot_b,
    input         search_two_codes,
    input         search_bpsk,
    input         search_flip,
    input  [31:0] search_centre,
    input  [ 5:0] acq_half_span,
    input  [ 2:0] acq_dwells,
    input         twiddle_ready,
    input         snap_busy,
    input         snap_valid,
    input  [ 2:0] snap_dwells,
    output        capture_go,
    output [63:0] capture_go_index,
    output [ 2:0] capture_go_dwells,
    output        snap_start,
    output [ 2:0] snap_dwell,
    output [31:0] snap_rate,
    output        snap_final,
    input         snap_read_end,
    output        code_load,
    input         code_loaded,
    output        code_start,
    output        code_sel,
    output        mul_start,
    output [ 2:0] mul_dwell,
    output        mul_code,
    output [ 6:0] mul_bin,
    output        mul_pass,
    output        fft_sync,
    input         fft_out_sync,
    output [ 1:0] frame_kind,
    output [ 2:0] frame_dwell,
    output        frame_code,
    output        frame_first,
    output        frame_last,
    output        frame_odd,
    output        frame_fold,
    output        frame_profile_first,
    output [ 7:0] frame_bin,
    input         sink_done,
    input         frame_done,
    output        peak_start,
    output        peak_fold,
    input         peak_done,
    input         result_sent,
    output        refused_capture,
    output        refused_late,
    output [63:0] refused_capture_index,
    output [ 2:0] refused_capture_dwells,
    output        refused_search,
    output        refused_two_codes,
    output        refused_bpsk,
    output        refused_flip,
    output [ 7:0] refused_slot_a,
    output [ 7:0] refused_slot_b,
    output [63:0] refused_index,
    output [31:0] refused_centre,
    output [ 5:0] refused_span,
    output [ 2:0] refused_dwells,
    output        result_valid,
    output [31:0] result_cycles,
    output        run_two_codes,
    output        run_bpsk,
    output        run_flip,
    output [ 7:0] run_slot_a,
    output [ 7:0] run_slot_b,
    output [63:0] run_index,
    output [31:0] run_centre,
    output [ 5:0] run_span,
    output [ 2:0] run_dwells,
    output        capture_busy,
    output        search_busy,
    output        search_done,
    output        cmd_refused,
    output        capture_late,
    output [ 2:0] cmd_in_flight
);

  `include "dm_defs.vh"

  localparam LOG2_POINTS = $clog2(POINTS);
  localparam [LOG2_POINTS-1:0] SLOT_START = {LOG2_POINTS{1'b0}};
  localparam FOUR_MS_DWELL = (POINTS == 16384);
  localparam [2:0] MAX_DWELLS = DWELLS;
  localparam [7:0] SLOT_LIMIT = `DM_E1_SLOTS + `DM_GPS_SLOTS;
  localparam [7:0] FIRST_SHORT_SLOT = `DM_E1_SLOTS;
  localparam [31:0] LEAD = `DM_ACQ_LEAD;

  localparam [1:0] KIND_CODE = 2'd1;
  localparam [1:0] KIND_FORWARD = 2'd2;
  localparam [1:0] KIND_INVERSE = 2'd3;

  localparam [2:0] SEQ_IDLE = 3'd0;
  localparam [2:0] SEQ_LOAD = 3'd1;
  localparam [2:0] SEQ_WAIT_CODE = 3'd2;
  localparam [2:0] SEQ_STREAM = 3'd3;
  localparam [2:0] SEQ_DRAIN = 3'd4;
  localparam [2:0] SEQ_PEAK = 3'd5;
  localparam [2:0] SEQ_REPORT = 3'd6;

  localparam [1:0] STEP_CODE = 2'd0;
  localparam [1:0] STEP_FORWARD = 2'd1;
  localparam [1:0] STEP_GAP = 2'd2;
  localparam [1:0] STEP_INVERSE = 2'd3;

  // a command is decided two cycles after its pulse, the capture's lead
  // coming from two subtractions. Every stage keeps its own operands, so
  // pulses may come in consecutive cycles.
  reg  [ 1:0] capture_valid_reg;
  reg  [ 1:0] search_valid_reg;
  reg  [63:0] cap_index_reg      [0:1];
  reg  [ 2:0] cap_dwells_reg     [0:1];
  reg  [63:0] pulse_index_reg;
  reg  [31:0] lead_low_reg;
  reg         lead_borrow_reg;
  reg  [31:0] lead_high_reg;
  reg  [31:0] lead_high_less_reg;
  reg  [ 7:0] cmd_slot_a_reg     [0:1];
  reg  [ 7:0] cmd_slot_b_reg     [0:1];
  reg         cmd_two_reg        [0:1];
  reg         cmd_bpsk_reg       [0:1];
  reg         cmd_flip_reg       [0:1];
  reg  [31:0] cmd_centre_reg     [0:1];
  reg  [ 5:0] cmd_span_reg       [0:1];
  reg  [ 2:0] cmd_dwells_reg     [0:1];
  reg         cmd_bad_reg;
  wire [32:0] lead_low;
  wire [31:0] lead_high;
  wire        late;

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_valid_reg <= 2'd0;
      search_valid_reg  <= 2'd0;
    end else begin
      capture_valid_reg <= {capture_valid_reg[0], capture_start};
      search_valid_reg  <= {search_valid_reg[0], search_start};
    end
  end

  assign lead_low  = {1'b0, cap_index_reg[0][31:0]} - {1'b0, pulse_index_reg[31:0]};
  assign lead_high = lead_borrow_reg ? lead_high_less_reg : lead_high_reg;
  assign late      = lead_high[31] || ((lead_high == 32'd0) && (lead_low_reg < LEAD));

  function slot_short;
    input [7:0] slot;
    begin
      slot_short = (slot >= FIRST_SHORT_SLOT);
    end
  endfunction

  always @(posedge clk) begin
    if (capture_start) begin
      cap_index_reg[0]  <= capture_index;
      cap_dwells_reg[0] <= capture_dwells;
      pulse_index_reg   <= acq_cmd_index;
    end
    cap_index_reg[1]   <= cap_index_reg[0];
    cap_dwells_reg[1]  <= cap_dwells_reg[0];
    lead_low_reg       <= lead_low[31:0];
    lead_borrow_reg    <= lead_low[32];
    lead_high_reg      <= cap_index_reg[0][63:32] - pulse_index_reg[63:32];
    lead_high_less_reg <= cap_index_reg[0][63:32] - pulse_index_reg[63:32] - 32'd1;
    if (search_start) begin
      cmd_slot_a_reg[0] <= search_slot_a;
      cmd_slot_b_reg[0] <= search_slot_b;
      cmd_two_reg[0]    <= search_two_codes;
      cmd_bpsk_reg[0]   <= search_bpsk;
      cmd_flip_reg[0]   <= search_flip;
      cmd_centre_reg[0] <= search_centre;
      cmd_span_reg[0]   <= acq_half_span;
      cmd_dwells_reg[0] <= acq_dwells;
    end
    cmd_slot_a_reg[1] <= cmd_slot_a_reg[0];
    cmd_slot_b_reg[1] <= cmd_slot_b_reg[0];
    cmd_two_reg[1] <= cmd_two_reg[0];
    cmd_bpsk_reg[1] <= cmd_bpsk_reg[0];
    cmd_flip_reg[1] <= cmd_flip_reg[0];
    cmd_centre_reg[1] <= cmd_centre_reg[0];
    cmd_span_reg[1] <= cmd_span_reg[0];
    cmd_dwells_reg[1] <= cmd_dwells_reg[0];
    cmd_bad_reg <= (cmd_slot_a_reg[0] >= SLOT_LIMIT) || (cmd_two_reg[0] &&
        ((cmd_slot_b_reg[0] >= SLOT_LIMIT) ||
        (slot_short(
        cmd_slot_a_reg[0]
    ) != slot_short(
        cmd_slot_b_reg[0]
    ))));
  end

  // commands from their pulse to their decision, each of which may still
  // need a refusal queue entry
  assign cmd_in_flight = {2'd0, capture_start} + {2'd0, search_start} +
      {2'd0, capture_valid_reg[0]} + {2'd0, capture_valid_reg[1]} + {2'd0, search_valid_reg[0]} +
      {2'd0, search_valid_reg[1]};

  // decision, the search ahead of a capture in the same cycle
  reg         search_busy_reg;
  reg         lock_reg;
  reg  [63:0] snapshot_index_reg;
  reg         capture_go_reg;
  wire        capture_running = snap_busy || capture_go_reg;
  wire        search_decide = search_valid_reg[1];
  wire        capture_decide = capture_valid_reg[1];
  wire        search_refuse;
  wire        search_accept;
  wire        capture_refuse;
  wire        capture_refuse_late;
  wire        capture_accept;
  wire [ 2:0] dwells_wanted;
  wire [ 2:0] dwells_used;

  assign search_refuse = search_decide && (!twiddle_ready || capture_running || search_busy_reg ||
      !snap_valid || cmd_bad_reg);
  assign search_accept = search_decide && !search_refuse;
  assign capture_refuse = capture_decide && (capture_running || lock_reg || search_accept ||
      (cap_dwells_reg[1] == 3'd0) || (cap_dwells_reg[1] > MAX_DWELLS));
  assign capture_refuse_late = capture_decide && !capture_refuse && late;
  assign capture_accept = capture_decide && !capture_refuse && !late;

  assign dwells_wanted = (cmd_dwells_reg[1] == 3'd0) ? 3'd1 : cmd_dwells_reg[1];
  assign dwells_used = (dwells_wanted > snap_dwells) ? snap_dwells : dwells_wanted;

  reg late_pulse_reg;
  reg cmd_refused_reg;
  reg [63:0] go_index_reg;
  reg [2:0] go_dwells_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_go_reg  <= 1'b0;
      late_pulse_reg  <= 1'b0;
      cmd_refused_reg <= 1'b0;
    end else begin
      capture_go_reg  <= capture_accept;
      late_pulse_reg  <= capture_refuse_late;
      cmd_refused_reg <= capture_refuse || capture_refuse_late || search_refuse;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      snapshot_index_reg <= 64'd0;
    end else if (capture_accept) begin
      snapshot_index_reg <= cap_index_reg[1];
    end
  end

  always @(posedge clk) begin
    if (capture_accept) begin
      go_index_reg  <= cap_index_reg[1];
      go_dwells_reg <= cap_dwells_reg[1];
    end
  end

  // search settings
  reg        run_two_reg;
  reg        run_bpsk_reg;
  reg        run_flip_reg;
  reg        run_short_reg;
  reg [ 7:0] run_slot_a_reg;
  reg [ 7:0] run_slot_b_reg;
  reg [63:0] run_index_reg;
  reg [31:0] run_centre_reg;
  reg [ 5:0] run_span_reg;
  reg [ 2:0] run_dwells_reg;

  always @(posedge clk) begin
    if (search_accept) begin
      run_two_reg    <= cmd_two_reg[1];
      run_bpsk_reg   <= cmd_bpsk_reg[1];
      run_short_reg  <= slot_short(cmd_slot_a_reg[1]);
      run_slot_a_reg <= cmd_slot_a_reg[1];
      run_slot_b_reg <= cmd_slot_b_reg[1];
      run_index_reg  <= snapshot_index_reg;
      run_centre_reg <= cmd_centre_reg[1];
      run_span_reg   <= cmd_span_reg[1];
      run_dwells_reg <= dwells_used;
    end
  end

  // sequencer
  reg [2:0] seq_reg;
  reg [LOG2_POINTS-1:0] slot_count_reg;
  reg [1:0] step_reg;
  reg pass_reg;
  reg code_index_reg;
  reg [2:0] dwell_reg;
  reg [1:0] gap_reg;
  reg signed [7:0] bin_reg;
  reg signed [7:0] bin_end_reg;
  reg [2:0] outstanding_reg;
  reg [31:0] cycles_reg;
  reg code_load_reg;
  reg code_start_reg;
  reg code_sel_reg;
  reg snap_start_reg;
  reg [2:0] snap_dwell_reg;
  reg [31:0] snap_rate_reg;
  reg snap_final_reg;
  reg mul_start_reg;
  reg [2:0] mul_dwell_reg;
  reg mul_code_reg;
  reg [6:0] mul_bin_reg;
  reg mul_pass_reg;
  reg peak_start_reg;
  reg result_valid_reg;
  reg search_done_reg;
  reg push_reg;
  reg [18:0] push_entry_reg;

  wire slot_edge = (seq_reg == SEQ_STREAM) && (slot_count_reg == SLOT_START);
  wire final_pass = pass_reg || (run_span_reg == 6'd0);
  wire last_dwell = (dwell_reg == run_dwells_reg - 1'b1);
  wire last_code = (code_index_reg == run_two_reg);
  wire last_bin = (bin_reg == bin_end_reg);
  wire [2:0] gap_slots = (run_dwells_reg >= 3'd3) ? 3'd0 : 3'd3 - run_dwells_reg;
  wire signed [7:0] span_signed = {2'b00, run_span_reg};
  wire signed [7:0] first_bin_pass0 = -span_signed + {7'd0, run_span_reg[0]};
  wire signed [7:0] first_bin_pass1 = -span_signed + {7'd0, !run_span_reg[0]};
  wire signed [7:0] rotation = $signed(bin_reg - {7'd0, pass_reg}) >>> 1;
  wire finished;

  assign finished = (outstanding_reg == 3'd0);
  wire unused_rotation = rotation[7];

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_reg          <= SEQ_IDLE;
      search_busy_reg  <= 1'b0;
      lock_reg         <= 1'b0;
      run_flip_reg     <= 1'b0;
      slot_count_reg   <= {LOG2_POINTS{1'b0}};
      step_reg         <= STEP_CODE;
      pass_reg         <= 1'b0;
      code_index_reg   <= 1'b0;
      dwell_reg        <= 3'd0;
      gap_reg          <= 2'd0;
      code_load_reg    <= 1'b0;
      code_start_reg   <= 1'b0;
      snap_start_reg   <= 1'b0;
      mul_start_reg    <= 1'b0;
      peak_start_reg   <= 1'b0;
      result_valid_reg <= 1'b0;
      search_done_reg  <= 1'b0;
      push_reg         <= 1'b0;
      cycles_reg       <= 32'd0;
    end else begin
      code_load_reg    <= 1'b0;
      code_start_reg   <= 1'b0;
      snap_start_reg   <= 1'b0;
      mul_start_reg    <= 1'b0;
      peak_start_reg   <= 1'b0;
      result_valid_reg <= 1'b0;
      search_done_reg  <= 1'b0;
      push_reg         <= 1'b0;
      if (search_busy_reg) begin
        cycles_reg <= cycles_reg + 1'b1;
      end
      if (seq_reg == SEQ_STREAM) begin
        slot_count_reg <= slot_count_reg + 1'b1;
      end
      // the snapshot is free from the cycle after its last read
      if (snap_read_end) begin
        lock_reg <= 1'b0;
      end

      case (seq_reg)
        SEQ_IDLE: begin
          if (search_accept) begin
            seq_reg         <= SEQ_LOAD;
            search_busy_reg <= 1'b1;
            lock_reg        <= 1'b1;
            run_flip_reg    <= cmd_flip_reg[1];
            code_load_reg   <= 1'b1;
            cycles_reg      <= 32'd3;
          end
        end
        SEQ_LOAD: begin
          seq_reg <= SEQ_WAIT_CODE;
        end
        SEQ_WAIT_CODE: begin
          if (code_loaded) begin
            seq_reg        <= SEQ_STREAM;
            slot_count_reg <= {LOG2_POINTS{1'b0}};
            step_reg       <= STEP_CODE;
            pass_reg       <= 1'b0;
            code_index_reg <= 1'b0;
            dwell_reg      <= 3'd0;
          end
        end
        SEQ_STREAM: begin
          if (slot_edge) begin
            case (step_reg)
              STEP_CODE: begin
                code_start_reg <= 1'b1;
                code_sel_reg   <= code_index_reg;
                push_reg       <= 1'b1;
                push_entry_reg <= {KIND_CODE, 3'd0, code_index_reg, 5'd0, 8'd0};
                if (last_code) begin
                  code_index_reg <= 1'b0;
                  step_reg       <= STEP_FORWARD;
                  dwell_reg      <= 3'd0;
                end else begin
                  code_index_reg <= 1'b1;
                end
              end
              STEP_FORWARD: begin
                snap_start_reg <= 1'b1;
                snap_dwell_reg <= dwell_reg;
                snap_rate_reg  <= run_centre_reg;
                snap_final_reg <= last_dwell;
                push_reg       <= 1'b1;
                push_entry_reg <= {KIND_FORWARD, dwell_reg, 1'b0, 5'd0, 8'd0};
                if (last_dwell) begin
                  dwell_reg   <= 3'd0;
                  bin_reg     <= first_bin_pass0;
                  bin_end_reg <= -first_bin_pass0;
                  if (gap_slots == 3'd0) begin
                    step_reg <= STEP_INVERSE;
                  end else begin
                    step_reg <= STEP_GAP;
                    gap_reg  <= gap_slots[1:0];
                  end
                end else begin
                  dwell_reg <= dwell_reg + 1'b1;
                end
              end
              STEP_GAP: begin
                gap_reg <= gap_reg - 1'b1;
                if (gap_reg == 2'd1) begin
                  step_reg <= STEP_INVERSE;
                end
              end
              default: begin
                mul_start_reg <= 1'b1;
                mul_dwell_reg <= dwell_reg;
                mul_code_reg <= code_index_reg;
                mul_bin_reg <= rotation[6:0];
                mul_pass_reg <= pass_reg;
                push_reg <= 1'b1;
                push_entry_reg <= {
                  KIND_INVERSE,
                  dwell_reg,
                  code_index_reg,
                  (code_index_reg == 1'b0) && (dwell_reg == 3'd0),
                  last_code && last_dwell,
                  FOUR_MS_DWELL && dwell_reg[0],
                  FOUR_MS_DWELL && run_short_reg,
                  !pass_reg && (bin_reg == first_bin_pass0),
                  bin_reg
                };
                if (!last_dwell) begin
                  dwell_reg <= dwell_reg + 1'b1;
                end else begin
                  dwell_reg <= 3'd0;
                  if (!last_code) begin
                    code_index_reg <= 1'b1;
                  end else begin
                    code_index_reg <= 1'b0;
                    if (!last_bin) begin
                      bin_reg <= bin_reg + 8'sd2;
                    end else if (!final_pass) begin
                      pass_reg    <= 1'b1;
                      bin_reg     <= first_bin_pass1;
                      bin_end_reg <= -first_bin_pass1;
                    end else begin
                      seq_reg <= SEQ_DRAIN;
                    end
                  end
                end
              end
            endcase
          end
        end
        SEQ_DRAIN: begin
          if (finished && !push_reg) begin
            seq_reg        <= SEQ_PEAK;
            peak_start_reg <= 1'b1;
          end
        end
        SEQ_PEAK: begin
          if (peak_done) begin
            seq_reg          <= SEQ_REPORT;
            result_valid_reg <= 1'b1;
          end
        end
        default: begin
          if (result_sent) begin
            seq_reg         <= SEQ_IDLE;
            search_busy_reg <= 1'b0;
            run_flip_reg    <= 1'b0;
            search_done_reg <= 1'b1;
          end
        end
      endcase
    end
  end

  // frames in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 3'd0;
    end else begin
      outstanding_reg <= outstanding_reg + {2'd0, push_reg} - {2'd0, sink_done} - {2'd0, frame_done};
    end
  end

  // frame descriptors, in transform order
  reg [18:0] queue_reg[0:3];
  reg [1:0] queue_write_reg;
  reg [1:0] queue_read_reg;
  wire [18:0] head = queue_reg[queue_read_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_write_reg <= 2'd0;
      queue_read_reg  <= 2'd0;
    end else begin
      if (push_reg) begin
        queue_write_reg <= queue_write_reg + 1'b1;
      end
      if (fft_out_sync) begin
        queue_read_reg <= queue_read_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push_reg) begin
      queue_reg[queue_write_reg] <= push_entry_reg;
    end
  end

  dm_acq_pulse_delay #(
      .LENGTH(SOURCE_LATENCY)
  ) u_sync_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (code_start_reg || snap_start_reg || mul_start_reg),
      .dout (fft_sync)
  );

  assign capture_go             = capture_go_reg;
  assign capture_go_index       = go_index_reg;
  assign capture_go_dwells      = go_dwells_reg;
  assign snap_start             = snap_start_reg;
  assign snap_dwell             = snap_dwell_reg;
  assign snap_rate              = snap_rate_reg;
  assign snap_final             = snap_final_reg;
  assign code_load              = code_load_reg;
  assign code_start             = code_start_reg;
  assign code_sel               = code_sel_reg;
  assign mul_start              = mul_start_reg;
  assign mul_dwell              = mul_dwell_reg;
  assign mul_code               = mul_code_reg;
  assign mul_bin                = mul_bin_reg;
  assign mul_pass               = mul_pass_reg;
  assign frame_kind             = head[18:17];
  assign frame_dwell            = head[16:14];
  assign frame_code             = head[13];
  assign frame_first            = head[12];
  assign frame_last             = head[11];
  assign frame_odd              = head[10];
  assign frame_fold             = head[9];
  assign frame_profile_first    = head[8];
  assign frame_bin              = head[7:0];
  assign peak_start             = peak_start_reg;
  assign peak_fold              = FOUR_MS_DWELL && run_short_reg;
  assign refused_capture        = capture_refuse || capture_refuse_late;
  assign refused_late           = capture_refuse_late;
  assign refused_capture_index  = cap_index_reg[1];
  assign refused_capture_dwells = cap_dwells_reg[1];
  assign refused_search         = search_refuse;
  assign refused_two_codes      = cmd_two_reg[1];
  assign refused_bpsk           = cmd_bpsk_reg[1];
  assign refused_flip           = cmd_flip_reg[1];
  assign refused_slot_a         = cmd_slot_a_reg[1];
  assign refused_slot_b         = cmd_slot_b_reg[1];
  assign refused_index          = snapshot_index_reg;
  assign refused_centre         = cmd_centre_reg[1];
  assign refused_span           = cmd_span_reg[1];
  assign refused_dwells         = dwells_used;
  assign result_valid           = result_valid_reg;
  assign result_cycles          = cycles_reg + 32'd2;
  assign run_two_codes          = run_two_reg;
  assign run_bpsk               = run_bpsk_reg;
  assign run_flip               = run_flip_reg;
  assign run_slot_a             = run_slot_a_reg;
  assign run_slot_b             = run_slot_b_reg;
  assign run_index              = run_index_reg;
  assign run_centre             = run_centre_reg;
  assign run_span               = run_span_reg;
  assign run_dwells             = run_dwells_reg;
  assign capture_busy           = capture_running;
  assign search_busy            = search_busy_reg;
  assign search_done            = search_done_reg;
  assign cmd_refused            = cmd_refused_reg;
  assign capture_late           = late_pulse_reg;

endmodule
