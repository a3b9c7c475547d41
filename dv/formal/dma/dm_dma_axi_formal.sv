module dm_dma_axi_formal #(
    parameter int GROUP = 1
) (
    input       clk,
    input       rst_n,
    input       read_request,
    input       m_axi_awready,
    input       m_axi_wready,
    input       m_axi_bvalid,
    input [1:0] m_axi_bresp
);

  localparam int MAX_OUTSTANDING = 8;
  localparam int UNIT_W = 4;
  localparam int BEAT_W = 7;

  wire        w_room;
  wire        aw_room;
  wire        resp_valid;
  wire [ 1:0] resp_ring;
  wire        resp_gen;
  wire        resp_last;
  wire [ 1:0] resp_code;
  wire        m_axi_awvalid;
  wire [ 3:0] m_axi_awid;
  wire [39:0] m_axi_awaddr;
  wire [ 7:0] m_axi_awlen;
  wire [ 2:0] m_axi_awsize;
  wire [ 1:0] m_axi_awburst;
  wire [ 3:0] m_axi_awcache;
  wire [ 2:0] m_axi_awprot;
  wire        m_axi_wvalid;
  wire [63:0] m_axi_wdata;
  wire [ 7:0] m_axi_wstrb;
  wire        m_axi_wlast;
  wire        m_axi_bready;

  // reader model: one beat pair per read cycle, four pairs per unit, the
  // address one cycle and the two beats two and three cycles after the read
  logic              read_phase;
  logic [       1:0] pair_index;
  logic [UNIT_W-1:0] units_read;
  logic              s1_valid;
  logic              s1_unit_first;
  logic              s1_unit_end;
  logic [UNIT_W-1:0] s1_unit;
  logic [       1:0] pair_state;
  logic              pair_end;
  logic [BEAT_W-1:0] beats_pushed;

  wire read_issue = read_request && read_phase && w_room && (aw_room || pair_index != 2'd0);
  wire unit_issue = read_issue && pair_index == 2'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_phase   <= 1'b0;
      pair_index   <= '0;
      units_read   <= '0;
      s1_valid     <= 1'b0;
      pair_state   <= 2'd0;
      beats_pushed <= '0;
    end else begin
      read_phase <= !read_phase;
      if (read_issue) begin
        pair_index <= pair_index + 1'b1;
        if (pair_index == 2'd3) units_read <= units_read + 1'b1;
      end
      s1_valid <= read_issue;
      if (s1_valid) pair_state <= 2'd1;
      else if (pair_state == 2'd1) pair_state <= 2'd2;
      else pair_state <= 2'd0;
      if (pair_state != 2'd0) beats_pushed <= beats_pushed + 1'b1;
    end
    if (read_issue) begin
      s1_unit_first <= pair_index == 2'd0;
      s1_unit_end   <= pair_index == 2'd3;
      s1_unit       <= units_read;
    end
    if (s1_valid) pair_end <= s1_unit_end;
  end

  dm_dma_axi dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_issue   (read_issue),
      .unit_issue   (unit_issue),
      .w_room       (w_room),
      .aw_room      (aw_room),
      .aw_push      (s1_valid && s1_unit_first),
      .aw_push_addr ({30'd0, s1_unit, 6'd0}),
      .aw_push_ring (s1_unit[1:0]),
      .aw_push_gen  (s1_unit[2]),
      .aw_push_last (s1_unit[3]),
      .w_push       (pair_state != 2'd0),
      .w_push_data  ({57'd0, beats_pushed}),
      .w_push_last  (pair_state == 2'd2 && pair_end),
      .resp_valid   (resp_valid),
      .resp_ring    (resp_ring),
      .resp_gen     (resp_gen),
      .resp_last    (resp_last),
      .resp_code    (resp_code),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (4'd0),
      .m_axi_bresp  (m_axi_bresp)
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
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // memory model: a response only for a burst whose address and data are done
  logic [UNIT_W-1:0] aw_count;
  logic [UNIT_W-1:0] w_bursts;
  logic [UNIT_W-1:0] b_count;
  logic [BEAT_W-1:0] w_count;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= '0;
      w_bursts <= '0;
      b_count  <= '0;
      w_count  <= '0;
    end else begin
      aw_count <= aw_count + UNIT_W'(aw_fire);
      w_bursts <= w_bursts + UNIT_W'(w_fire && m_axi_wlast);
      b_count  <= b_count + UNIT_W'(b_fire);
      w_count  <= w_count + BEAT_W'(w_fire);
    end
  end

  assume_response :
  assume property (@(posedge clk) !m_axi_bvalid || (aw_count != b_count && w_bursts != b_count));

  // reset
  if (GROUP == 1) begin : g_assert_reset_quiet
    assert_reset_quiet :
    assert property (@(posedge clk) rst_n || (!m_axi_awvalid && !m_axi_wvalid && !m_axi_bready));
  end

  if (GROUP == 1) begin : g_assert_bready
    assert_bready :
    assert property (@(posedge clk) !rst_n || m_axi_bready);
  end

  // at most eight bursts between address handshake and response
  if (GROUP == 1) begin : g_assert_outstanding
    assert_outstanding :
    assert property (@(posedge clk) !checking || UNIT_W'(aw_count - b_count) <= MAX_OUTSTANDING);
  end

  // valid held until ready, payload stable
  logic        past_aw_wait;
  logic        past_w_wait;
  logic [39:0] past_awaddr;
  logic [63:0] past_wdata;
  logic        past_wlast;
  always_ff @(posedge clk) begin
    past_aw_wait <= m_axi_awvalid && !m_axi_awready;
    past_w_wait  <= m_axi_wvalid && !m_axi_wready;
    past_awaddr  <= m_axi_awaddr;
    past_wdata   <= m_axi_wdata;
    past_wlast   <= m_axi_wlast;
  end

  // payloads are checked on their tag bits, which the reader model sets; the
  // other bits are written as zero and pass through the same FIFO entries
  if (GROUP == 1) begin : g_assert_aw_hold
    assert_aw_hold :
    assert property (@(posedge clk) !(checking && past_aw_wait) ||
                     (m_axi_awvalid && m_axi_awaddr[9:6] == past_awaddr[9:6]));
  end

  if (GROUP == 1) begin : g_assert_w_hold
    assert_w_hold :
    assert property (@(posedge clk) !(checking && past_w_wait) ||
                     (m_axi_wvalid && m_axi_wdata[6:0] == past_wdata[6:0] && m_axi_wlast == past_wlast));
  end

  if (GROUP == 1) begin : g_assert_aw_fixed
    assert_aw_fixed :
    assert property (@(posedge clk) !checking || !m_axi_awvalid ||
                     (m_axi_awid == 4'd0 && m_axi_awlen == 8'd7 && m_axi_awsize == 3'd3 &&
                      m_axi_awburst == 2'b01));
  end

  if (GROUP == 1) begin : g_assert_w_strobes
    assert_w_strobes :
    assert property (@(posedge clk) !checking || !m_axi_wvalid || m_axi_wstrb == 8'hff);
  end

  // bursts, beats and responses in order, none lost or duplicated
  if (GROUP == 2) begin : g_assert_aw_order
    assert_aw_order :
    assert property (@(posedge clk) !checking || !m_axi_awvalid || m_axi_awaddr[9:6] == aw_count);
  end

  if (GROUP == 2) begin : g_assert_w_order
    assert_w_order :
    assert property (@(posedge clk) !checking || !m_axi_wvalid ||
                     (m_axi_wdata[6:0] == w_count && m_axi_wlast == (w_count[2:0] == 3'd7)));
  end

  if (GROUP == 2) begin : g_assert_resp_order
    assert_resp_order :
    assert property (@(posedge clk) !checking || !resp_valid ||
                     (resp_ring == b_count[1:0] && resp_gen == b_count[2] && resp_last == b_count[3] &&
                      resp_code == m_axi_bresp));
  end

  // induction helpers: the reader pipeline, the credits and every FIFO entry
  // agree with the counts of pushed and taken units and beats
  wire [UNIT_W-1:0] units_issued = units_read + UNIT_W'(pair_index != 2'd0);
  wire [UNIT_W-1:0] units_pushed = units_issued - UNIT_W'(s1_valid && s1_unit_first);
  wire [BEAT_W-1:0] beats_issued = {units_read, pair_index, 1'b0};
  wire [BEAT_W-1:0] beats_waiting = (s1_valid ? BEAT_W'(2) : BEAT_W'(0)) +
                                    (pair_state == 2'd1 ? BEAT_W'(2) : pair_state == 2'd2 ? BEAT_W'(1) : BEAT_W'(0));
  wire [       2:0] aw_entries = dut.u_aw_fifo.count_reg;
  wire [       3:0] w_entries = dut.u_w_fifo.count_reg;
  wire [       3:0] b_entries = dut.u_b_fifo.count_reg;

  function automatic logic [3:0] unit_tag(input logic [UNIT_W-1:0] unit);
    unit_tag = {unit[1:0], unit[2], unit[3]};
  endfunction

  if (GROUP == 1 || GROUP == 2) begin : g_assert_helpers
    assert_pipeline :
    assert property (@(posedge clk) !checking || (pair_state != 2'd3 && !(s1_valid && pair_state == 2'd1) &&
                     (!s1_valid || (s1_unit_first == (pair_index == 2'd1) && s1_unit_end == (pair_index == 2'd0) &&
                                    s1_unit == units_read - UNIT_W'(pair_index == 2'd0))) &&
                     (pair_state != 2'd1 || !beats_pushed[0]) &&
                     (pair_state != 2'd2 || (beats_pushed[0] && pair_end == (beats_pushed[2:0] == 3'd7))) &&
                     (pair_state != 2'd0 || !beats_pushed[0])));

    assert_beats :
    assert property (@(posedge clk) !checking || beats_pushed + beats_waiting == beats_issued);

    assert_counts :
    assert property (@(posedge clk) !checking ||
                     (UNIT_W'(aw_entries) == units_pushed - aw_count && aw_entries <= 3'd4 &&
                      UNIT_W'(dut.aw_space_reg) + (units_issued - aw_count) == UNIT_W'(4) &&
                      BEAT_W'(w_entries) == beats_pushed - w_count && w_entries <= 4'd8 &&
                      BEAT_W'(dut.w_space_reg) + (beats_issued - w_count) == BEAT_W'(8) &&
                      UNIT_W'(b_entries) == aw_count - b_count && b_entries <= 4'd8));

    for (genvar e = 0; e < 8; e++) begin : g_entries
      if (e < 4) begin : g_aw
        assert_aw_entry :
        assert property (@(posedge clk) !checking || e >= aw_entries ||
                         (dut.u_aw_fifo.entries_reg[e*44+:44] ==
                          {30'd0, UNIT_W'(aw_count + e), 6'd0, unit_tag(UNIT_W'(aw_count + e))}));
      end

      assert_w_entry :
      assert property (@(posedge clk) !checking || e >= w_entries ||
                       (dut.u_w_fifo.entries_reg[e*65+:65] ==
                        {BEAT_W'(w_count + e) % 8 == 7, 57'd0, BEAT_W'(w_count + e)}));

      assert_b_entry :
      assert property (@(posedge clk) !checking || e >= b_entries ||
                       dut.u_b_fifo.entries_reg[e*4+:4] == unit_tag(UNIT_W'(b_count + e)));
    end
  end

  if (GROUP == 1) begin : g_assert_resp_all
    assert_resp_all :
    assert property (@(posedge clk) !checking || resp_valid == b_fire);
  end

endmodule
