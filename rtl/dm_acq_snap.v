module dm_acq_snap #(
    parameter POINTS = 16384,
    parameter DWELLS = 4,
    parameter DELAY  = 0
) (
    input         clk,
    input         rst_n,
    input         sample_valid,
    input  [ 5:0] sample_i,
    input  [ 5:0] sample_q,
    input  [63:0] sample_index,
    input         capture_go,
    input  [63:0] capture_index,
    input  [ 2:0] capture_dwells,
    output        capture_busy,
    output        capture_done,
    output        snapshot_valid,
    output [ 2:0] snapshot_dwells,
    input         read_start,
    input  [ 2:0] read_dwell,
    input  [31:0] read_rate,
    input         read_final,
    output        read_valid,
    output [15:0] read_re,
    output [15:0] read_im,
    output [15:0] read_turned_re,
    output [15:0] read_turned_im,
    output        read_end
);

  localparam LOG2_POINTS = $clog2(POINTS);
  localparam DEPTH = DWELLS * POINTS;
  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam [31:0] STAGGER = 32'd337500;
  localparam [LOG2_POINTS-1:0] LAST_SAMPLE = {LOG2_POINTS{1'b1}};
  localparam [31:0] HALF_BIN_RATE = 32'd1 << (31 - LOG2_POINTS);

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_WAIT = 2'd1;
  localparam [1:0] STATE_RUN = 2'd2;

  // sample capture and start compare, split over two cycles
  reg                    strobe_reg       [1:3];
  reg  [            5:0] in_i_reg;
  reg  [            5:0] in_q_reg;
  reg  [           63:0] index_reg;
  reg                    borrow_reg;
  reg                    reached_reg;
  reg                    fresh_reg;
  wire                   target_write;
  wire [           32:0] low_diff;
  wire [           31:0] high_diff;

  reg  [            1:0] state_reg;
  reg  [           63:0] target_reg;
  reg                    target_carry_reg;
  reg  [            2:0] dwell_reg;
  reg  [            2:0] dwells_reg;
  reg  [LOG2_POINTS-1:0] count_reg;
  reg                    done_reg;
  reg                    valid_reg;
  reg  [            2:0] valid_dwells_reg;
  wire                   step;
  wire                   dwell_end;
  wire [           32:0] target_low_next;

  wire                   resamp_valid;
  wire [            5:0] resamp_i;
  wire [            5:0] resamp_q;

  reg                    ram_write;
  reg  [ ADDR_WIDTH-1:0] ram_addr;
  wire [           11:0] ram_rdata;
  wire [ ADDR_WIDTH+2:0] write_addr_wide;
  wire [ ADDR_WIDTH+2:0] read_addr_wide;

  always @(posedge clk) begin
    if (!rst_n) begin
      strobe_reg[1] <= 1'b0;
      strobe_reg[2] <= 1'b0;
      strobe_reg[3] <= 1'b0;
    end else begin
      strobe_reg[1] <= sample_valid;
      strobe_reg[2] <= strobe_reg[1];
      strobe_reg[3] <= strobe_reg[2];
    end
  end

  assign low_diff  = {1'b0, index_reg[31:0]} - {1'b0, target_reg[31:0]};
  assign high_diff = index_reg[63:32] - target_reg[63:32] - {31'd0, borrow_reg};

  always @(posedge clk) begin
    if (sample_valid) begin
      in_i_reg  <= sample_i;
      in_q_reg  <= sample_q;
      index_reg <= sample_index;
    end
    if (strobe_reg[1]) begin
      borrow_reg <= low_diff[32];
    end
  end

  // a compare counts only if the target stayed the same over its two cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg   <= 1'b0;
      reached_reg <= 1'b0;
    end else if (target_write) begin
      fresh_reg   <= 1'b0;
      reached_reg <= 1'b0;
    end else begin
      if (strobe_reg[1]) begin
        fresh_reg <= 1'b1;
      end
      if (strobe_reg[2]) begin
        reached_reg <= fresh_reg && !high_diff[31];
      end
    end
  end

  wire unused_diff = ^{low_diff[31:0], high_diff[30:0]};

  // dwell sequencing
  assign step            = strobe_reg[3] && ((state_reg == STATE_RUN) ||
                           ((state_reg == STATE_WAIT) && reached_reg));
  assign dwell_end = resamp_valid && (count_reg == LAST_SAMPLE);
  assign target_low_next = {1'b0, target_reg[31:0]} + {1'b0, STAGGER};
  assign target_write    = ((state_reg == STATE_IDLE) && capture_go) || target_carry_reg ||
      ((state_reg == STATE_RUN) && dwell_end && (dwell_reg + 1'b1 != dwells_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= STATE_IDLE;
      dwell_reg        <= 3'd0;
      dwells_reg       <= 3'd0;
      count_reg        <= {LOG2_POINTS{1'b0}};
      done_reg         <= 1'b0;
      valid_reg        <= 1'b0;
      valid_dwells_reg <= 3'd0;
      target_carry_reg <= 1'b0;
    end else begin
      done_reg         <= 1'b0;
      target_carry_reg <= 1'b0;
      if (target_carry_reg) begin
        target_reg[63:32] <= target_reg[63:32] + 1'b1;
      end
      case (state_reg)
        STATE_IDLE: begin
          if (capture_go) begin
            state_reg <= STATE_WAIT;
            target_reg <= capture_index;
            dwell_reg <= 3'd0;
            dwells_reg <= capture_dwells;
            valid_reg <= 1'b0;
            valid_dwells_reg <= 3'd0;
          end
        end
        STATE_WAIT: begin
          if (step) begin
            state_reg <= STATE_RUN;
            count_reg <= {LOG2_POINTS{1'b0}};
          end
        end
        default: begin
          if (resamp_valid) begin
            count_reg <= count_reg + 1'b1;
          end
          if (dwell_end) begin
            if (dwell_reg + 1'b1 == dwells_reg) begin
              state_reg        <= STATE_IDLE;
              done_reg         <= 1'b1;
              valid_reg        <= 1'b1;
              valid_dwells_reg <= dwells_reg;
            end else begin
              state_reg        <= STATE_WAIT;
              dwell_reg        <= dwell_reg + 1'b1;
              target_reg[31:0] <= target_low_next[31:0];
              target_carry_reg <= target_low_next[32];
            end
          end
        end
      endcase
    end
  end

  dm_acq_resamp u_resamp (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (step),
      .restart  (state_reg == STATE_WAIT),
      .in_i     (in_i_reg),
      .in_q     (in_q_reg),
      .out_valid(resamp_valid),
      .out_i    (resamp_i),
      .out_q    (resamp_q)
  );

  // snapshot read with the two prerotations, half a bin apart
  reg                    read_active_reg;
  reg  [LOG2_POINTS-1:0] read_count_reg;
  reg  [            2:0] read_dwell_reg;
  reg                    read_final_reg;
  reg  [           31:0] rate_reg;
  reg  [           31:0] turned_rate_reg;
  reg  [           31:0] phase_reg;
  reg  [           31:0] turned_phase_reg;
  reg                    read_pipe_reg    [1:5];
  reg                    out_valid_reg;
  wire                   read_go;

  dm_acq_pulse_delay #(
      .LENGTH(DELAY)
  ) u_start_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (read_start),
      .dout (read_go)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      read_active_reg <= 1'b0;
      read_count_reg  <= {LOG2_POINTS{1'b0}};
      read_pipe_reg[1] <= 1'b0;
      read_pipe_reg[2] <= 1'b0;
      read_pipe_reg[3] <= 1'b0;
      read_pipe_reg[4] <= 1'b0;
      read_pipe_reg[5] <= 1'b0;
      out_valid_reg    <= 1'b0;
    end else begin
      if (read_go) begin
        read_active_reg <= 1'b1;
        read_count_reg  <= {LOG2_POINTS{1'b0}};
      end else if (read_active_reg) begin
        read_count_reg <= read_count_reg + 1'b1;
        if (read_count_reg == LAST_SAMPLE) begin
          read_active_reg <= 1'b0;
        end
      end
      read_pipe_reg[1] <= read_active_reg;
      read_pipe_reg[2] <= read_pipe_reg[1];
      read_pipe_reg[3] <= read_pipe_reg[2];
      read_pipe_reg[4] <= read_pipe_reg[3];
      read_pipe_reg[5] <= read_pipe_reg[4];
      out_valid_reg    <= read_pipe_reg[5];
    end
  end

  always @(posedge clk) begin
    if (read_go) begin
      read_dwell_reg   <= read_dwell;
      read_final_reg   <= read_final;
      rate_reg         <= read_rate;
      turned_rate_reg  <= read_rate + HALF_BIN_RATE;
      phase_reg        <= 32'd0;
      turned_phase_reg <= 32'd0;
    end else if (read_active_reg) begin
      phase_reg        <= phase_reg + rate_reg;
      turned_phase_reg <= turned_phase_reg + turned_rate_reg;
    end
  end

  dm_acq_rotate #(
      .DATA_DELAY(2),
      .SHIFT     (2)
  ) u_rotate (
      .clk   (clk),
      .angle (phase_reg[31:22]),
      .x     (ram_rdata[11:6]),
      .y     (ram_rdata[5:0]),
      .out_re(read_re),
      .out_im(read_im)
  );

  dm_acq_rotate #(
      .DATA_DELAY(2),
      .SHIFT     (2)
  ) u_rotate_turned (
      .clk   (clk),
      .angle (turned_phase_reg[31:22]),
      .x     (ram_rdata[11:6]),
      .y     (ram_rdata[5:0]),
      .out_re(read_turned_re),
      .out_im(read_turned_im)
  );

  // single port: capture writes and search reads never overlap
  assign write_addr_wide = ({{ADDR_WIDTH{1'b0}}, dwell_reg} << LOG2_POINTS) +
      {{(ADDR_WIDTH + 3 - LOG2_POINTS) {1'b0}}, count_reg};
  assign read_addr_wide  = ({{ADDR_WIDTH{1'b0}}, read_dwell_reg} << LOG2_POINTS) +
      {{(ADDR_WIDTH + 3 - LOG2_POINTS) {1'b0}}, read_count_reg};
  wire unused_addr = ^{write_addr_wide[ADDR_WIDTH+2:ADDR_WIDTH],
                       read_addr_wide[ADDR_WIDTH+2:ADDR_WIDTH]};

  always @(*) begin
    ram_write = resamp_valid;
    ram_addr  = resamp_valid ? write_addr_wide[ADDR_WIDTH-1:0] : read_addr_wide[ADDR_WIDTH-1:0];
  end

  dm_ram_sp #(
      .WIDTH     (12),
      .DEPTH     (DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (ram_write || read_active_reg),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata({resamp_i, resamp_q}),
      .rdata(ram_rdata)
  );

  assign capture_busy    = (state_reg != STATE_IDLE);
  assign capture_done    = done_reg;
  assign snapshot_valid  = valid_reg;
  assign snapshot_dwells = valid_dwells_reg;
  assign read_valid      = out_valid_reg;
  assign read_end        = read_active_reg && read_final_reg && (read_count_reg == LAST_SAMPLE);

endmodule
