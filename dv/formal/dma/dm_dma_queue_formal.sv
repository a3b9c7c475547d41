module dm_dma_queue_formal #(
    parameter int HOLD = 0
) (
    input clk,
    input rst_n,
    input s_valid,
    input take_request,
    input skip_request,
    input read_request
);

  localparam int DEPTH = 8;
  localparam int RECORD_BEATS = 4;
  localparam int RECORD_PAIRS = RECORD_BEATS / 2;
  localparam int ADDR_W = 2;
  localparam int COUNT_W = 4;
  localparam int TAG_W = 2;
  localparam int VISIBLE_CYCLES = 3;

  wire         s_ready;
  wire [ 63:0] s_data;
  wire         s_last;
  wire         drop;
  wire         record_ready;
  wire         take;
  wire         skip;
  wire         read;
  wire [127:0] read_data;
  logic        read_phase;

  dm_dma_queue #(
      .DEPTH       (DEPTH),
      .RECORD_BEATS(RECORD_BEATS),
      .HOLD        (HOLD),
      .ADDR_W      (ADDR_W),
      .COUNT_W     (COUNT_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_phase  (read_phase),
      .s_valid     (s_valid),
      .s_ready     (s_ready),
      .s_data      (s_data),
      .s_last      (s_last),
      .drop        (drop),
      .record_ready(record_ready),
      .take        (take),
      .skip        (skip),
      .read        (read),
      .read_data   (read_data)
  );

  // reset in the first cycle
  logic past_valid = 1'b0;
  logic past_rst_n = 1'b0;
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst_n <= rst_n;
  end

  assume_reset_first :
  assume property (@(posedge clk) past_valid || !rst_n);

  wire checking = past_valid && past_rst_n && rst_n;

  // allocator: takes a whole record when idle, then reads its pairs in read cycles
  logic       reading;
  logic [1:0] pairs_read;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_phase <= 1'b0;
      reading    <= 1'b0;
      pairs_read <= '0;
    end else begin
      read_phase <= !read_phase;
      if (take && !skip) begin
        reading    <= 1'b1;
        pairs_read <= '0;
      end else if (read) begin
        pairs_read <= pairs_read + 1'b1;
        if (pairs_read == RECORD_PAIRS - 1) reading <= 1'b0;
      end
    end
  end

  assign take = take_request && record_ready && !reading;
  assign skip = skip_request;
  assign read = read_request && reading && read_phase;

  // source: records of exactly RECORD_BEATS beats, each beat tagged with its
  // record number among the kept records and its beat number
  wire       beat = s_valid && s_ready;
  logic [1:0] beat_index;
  logic [TAG_W-1:0] kept_count;
  logic [TAG_W-1:0] record_tag;
  logic past_wait;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= '0;
      kept_count <= '0;
    end else if (beat) begin
      beat_index <= beat_index + 1'b1;
      if (beat_index == 2'd0 && !drop) begin
        kept_count <= kept_count + 1'b1;
        record_tag <= kept_count;
      end
    end
    past_wait <= rst_n && s_valid && !s_ready;
  end

  assign s_last = beat_index == RECORD_BEATS - 1;
  assign s_data = {56'd0, 1'b1, 3'((beat_index == 2'd0) ? kept_count : record_tag), 2'b00, beat_index};

  assume_hold :
  assume property (@(posedge clk) !(checking && past_wait) || s_valid);

  // reference accounting of the queue
  logic [TAG_W-1:0] taken_count;
  logic [TAG_W-1:0] read_tag;
  logic [5:0] reserved;
  logic [TAG_W:0] whole;
  logic       read_check;
  logic [1:0] read_pair;
  logic [2:0] hidden_age;
  wire        record_start = beat && beat_index == 2'd0;
  logic       drop_record;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_record <= 1'b0;
    end else if (record_start) begin
      drop_record <= drop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_count <= '0;
      reserved    <= '0;
      whole       <= '0;
      read_check  <= 1'b0;
      hidden_age  <= '0;
    end else begin
      if (take) begin
        taken_count <= taken_count + 1'b1;
        read_tag    <= taken_count;
      end
      reserved <= reserved + ((record_start && !drop) ? 6'(RECORD_BEATS) : 6'd0) -
                  (read ? 6'd2 : 6'd0) - ((take && skip) ? 6'(RECORD_BEATS) : 6'd0);
      whole <= whole + (TAG_W + 1)'(beat && s_last && !(beat_index == 2'd0 ? drop : drop_record)) -
               (TAG_W + 1)'(take);
      read_check <= read;
      read_pair  <= pairs_read;
      hidden_age <= (whole != '0 && !record_ready) ? hidden_age + 1'b1 : 3'd0;
    end
  end

  // a record is dropped exactly when its first beat finds no room for it
  assert_drop_rule :
  assert property (@(posedge clk) !checking ||
                   drop == (record_start && reserved > 6'(DEPTH - RECORD_BEATS)));

  assert_drop_start :
  assert property (@(posedge clk) !checking || !drop || record_start);

  assert_no_overflow :
  assert property (@(posedge clk) !checking || reserved <= 6'(DEPTH));

  // only whole records are offered, and each becomes visible within a bound
  assert_whole :
  assert property (@(posedge clk) !checking || !record_ready || whole != '0);

  assert_visible :
  assert property (@(posedge clk) !checking || hidden_age < VISIBLE_CYCLES);

  // records leave in the order they came, each pair once
  assert_read_order :
  assert property (@(posedge clk) !checking || !read_check ||
                   (read_data[7] && read_data[6:4] == 3'(read_tag) &&
                    read_data[1:0] == {read_pair[0], 1'b0} && read_data[71] &&
                    read_data[70:68] == 3'(read_tag) && read_data[65:64] == {read_pair[0], 1'b1}));

  // ready: held high inside a record, and only low at a start without room
  assert_ready :
  assert property (@(posedge clk) !checking ||
                   s_ready == (HOLD == 0 || beat_index != 2'd0 ||
                               reserved <= 6'(DEPTH - RECORD_BEATS)));

endmodule
