module dm_dma_queue #(
    parameter DEPTH        = 64,
    parameter RECORD_BEATS = 8,
    parameter HOLD         = 0,
    parameter ADDR_W       = 5,
    parameter COUNT_W      = 7
) (
    input          clk,
    input          rst_n,
    input          read_phase,
    input          s_valid,
    output         s_ready,
    input  [ 63:0] s_data,
    input          s_last,
    output         drop,
    output         record_ready,
    input          take,
    input          skip,
    input          read,
    output [127:0] read_data
);

  localparam RECORD_PAIRS = RECORD_BEATS / 2;
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH;
  localparam [COUNT_W-1:0] RECORD_COUNT = RECORD_BEATS;
  localparam [COUNT_W-1:0] ROOM_LIMIT = DEPTH_COUNT - RECORD_COUNT;
  localparam [ADDR_W-1:0] RECORD_STEP = RECORD_PAIRS;
  localparam [COUNT_W-1:0] PAIR_COUNT = 2;

  reg                in_record_reg;
  reg                discard_reg;
  reg                low_valid_reg;
  reg  [       63:0] low_reg;
  reg                pend_valid_reg;
  reg  [      127:0] pend_reg;
  reg                pend_last_reg;
  reg  [ ADDR_W-1:0] wr_addr_reg;
  reg  [ ADDR_W-1:0] rd_addr_reg;
  reg  [COUNT_W-1:0] used_reg;
  reg  [COUNT_W-1:0] records_reg;

  wire               room;
  wire               beat;
  wire               start_keep;
  wire               keep;
  wire               pair_done;
  wire               write_now;
  wire               commit;
  reg  [COUNT_W-1:0] used_next;
  reg  [COUNT_W-1:0] records_next;

  // input side
  assign room = used_reg <= ROOM_LIMIT;
  assign s_ready = rst_n && (HOLD == 0 || in_record_reg || room);
  assign beat = s_valid && s_ready;
  assign start_keep = beat && !in_record_reg && room;
  assign drop = beat && !in_record_reg && !room;
  assign keep = beat && (in_record_reg ? !discard_reg : room);
  assign pair_done = keep && low_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_record_reg <= 1'b0;
      discard_reg   <= 1'b0;
      low_valid_reg <= 1'b0;
    end else begin
      if (beat) begin
        in_record_reg <= !s_last;
      end
      if (beat && !in_record_reg) begin
        discard_reg <= !room;
      end
      if (keep) begin
        low_valid_reg <= !low_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (keep && !low_valid_reg) begin
      low_reg <= s_data;
    end
    if (pair_done) begin
      pend_reg      <= {s_data, low_reg};
      pend_last_reg <= s_last;
    end
  end

  // pair holding register, written in the next write cycle
  assign write_now = !read_phase && pend_valid_reg;
  assign commit = write_now && pend_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= 1'b0;
      wr_addr_reg    <= {ADDR_W{1'b0}};
    end else begin
      pend_valid_reg <= (pend_valid_reg && !write_now) || pair_done;
      if (write_now) begin
        wr_addr_reg <= wr_addr_reg + 1'b1;
      end
    end
  end

  // storage
  dm_ram_sp #(
      .WIDTH     (128),
      .DEPTH     (DEPTH / 2),
      .ADDR_WIDTH(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (read_phase ? read : write_now),
      .we   (!read_phase),
      .addr (read_phase ? rd_addr_reg : wr_addr_reg),
      .wdata(pend_reg),
      .rdata(read_data)
  );

  // space and record accounting
  always @(*) begin
    used_next = used_reg;
    if (start_keep) begin
      used_next = used_next + RECORD_COUNT;
    end
    if (read) begin
      used_next = used_next - PAIR_COUNT;
    end
    if (take && skip) begin
      used_next = used_next - RECORD_COUNT;
    end
  end

  always @(*) begin
    records_next = records_reg;
    if (commit && !take) begin
      records_next = records_reg + 1'b1;
    end else if (take && !commit) begin
      records_next = records_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_addr_reg <= {ADDR_W{1'b0}};
      used_reg    <= {COUNT_W{1'b0}};
      records_reg <= {COUNT_W{1'b0}};
    end else begin
      used_reg    <= used_next;
      records_reg <= records_next;
      if (read) begin
        rd_addr_reg <= rd_addr_reg + 1'b1;
      end else if (take && skip) begin
        rd_addr_reg <= rd_addr_reg + RECORD_STEP;
      end
    end
  end

  assign record_ready = records_reg != {COUNT_W{1'b0}};

endmodule
