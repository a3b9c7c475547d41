module dm_rec_mux_formal #(
    parameter int SOURCES   = 3,
    parameter int MAX_BEATS = 4
) (
    input                  clk,
    input                  rst_n,
    input [   SOURCES-1:0] s_valid,
    input [   SOURCES-1:0] s_last,
    input                  m_ready
);

  localparam int SEQ_W = 3;
  localparam int WAIT_BOUND = (SOURCES - 1) * MAX_BEATS;

  wire [   SOURCES-1:0] s_ready;
  wire [64*SOURCES-1:0] s_data;
  wire               m_valid;
  wire [       63:0] m_data;
  wire               m_last;

  dm_rec_mux #(
      .SOURCES(SOURCES)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .s_last (s_last),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .m_last (m_last)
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

  wire               checking = past_valid && past_rst_n && rst_n;
  wire [SOURCES-1:0] accepted = s_valid & s_ready;
  wire               out_fire = m_valid && m_ready;

  // beat tags: source index in [7:4], beat sequence in [2:0], last in [3]
  logic [SOURCES-1:0][SEQ_W-1:0] in_seq;
  logic [SOURCES-1:0][SEQ_W-1:0] out_seq;
  logic [SOURCES-1:0][2:0] in_beat;
  logic [SOURCES-1:0][SOURCES-1:0] past_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_seq  <= '0;
      out_seq <= '0;
      in_beat <= '0;
    end else begin
      for (int i = 0; i < SOURCES; i++) begin
        if (accepted[i]) begin
          in_seq[i]  <= in_seq[i] + 1'b1;
          in_beat[i] <= s_last[i] ? 3'd0 : in_beat[i] + 3'd1;
        end
      end
      if (out_fire) begin
        out_seq[m_data[7:4]] <= out_seq[m_data[7:4]] + 1'b1;
      end
    end
  end

  // source contract
  logic [SOURCES-1:0] past_waiting;
  logic [SOURCES-1:0] past_last;
  always_ff @(posedge clk) begin
    past_waiting <= s_valid & ~s_ready & {SOURCES{rst_n}};
    past_last    <= s_last;
  end

  for (genvar i = 0; i < SOURCES; i++) begin : g_source
    assign s_data[64*i+:64] = {56'd0, 4'(i), s_last[i], in_seq[i]};

    assume_length :
    assume property (@(posedge clk) !s_valid[i] || s_last[i] || in_beat[i] < MAX_BEATS - 1);

    assume_hold :
    assume property (@(posedge clk) !(checking && past_waiting[i]) ||
                     (s_valid[i] && s_last[i] == past_last[i]));
  end

  // output records: whole, in order, nothing lost or duplicated
  logic             out_open;
  logic [3:0]       out_source;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_open <= 1'b0;
      out_source <= '0;
    end else if (out_fire) begin
      out_open   <= !m_last;
      out_source <= m_data[7:4];
    end
  end

  assert_reset_quiet :
  assert property (@(posedge clk) rst_n || (!m_valid && s_ready == '0));

  assert_one_ready :
  assert property (@(posedge clk) !rst_n || (s_ready & (s_ready - 1'b1)) == '0);

  assert_out_source :
  assert property (@(posedge clk) !checking || !m_valid || m_data[7:4] < SOURCES);

  assert_out_whole :
  assert property (@(posedge clk) !checking || !m_valid || !out_open || m_data[7:4] == out_source);

  assert_out_order :
  assert property (@(posedge clk) !checking || !m_valid || m_data[2:0] == out_seq[m_data[7:4]]);

  assert_out_last :
  assert property (@(posedge clk) !checking || !m_valid || m_last == m_data[3]);

  // output held until taken
  logic past_out_wait;
  logic [63:0] past_m_data;
  logic past_m_last;
  always_ff @(posedge clk) begin
    past_out_wait <= m_valid && !m_ready;
    past_m_data   <= m_data;
    past_m_last   <= m_last;
  end

  assert_out_hold :
  assert property (@(posedge clk) !(checking && past_out_wait) ||
                   (m_valid && m_data == past_m_data && m_last == past_m_last));

  // beats in flight never exceed the two-beat buffer
  logic [2:0] held;
  always_ff @(posedge clk) begin
    if (!rst_n) held <= '0;
    else held <= held + 3'(|accepted) - 3'(out_fire);
  end

  assert_buffer :
  assert property (@(posedge clk) !checking || (held <= 3'd2 && m_valid == (held != 3'd0)));

  // no bubble: a waiting beat is taken whenever the buffer has room
  logic in_open;
  logic [3:0] in_owner;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_open  <= 1'b0;
      in_owner <= '0;
    end else begin
      for (int i = 0; i < SOURCES; i++) begin
        if (accepted[i]) begin
          in_open  <= !s_last[i];
          in_owner <= 4'(i);
        end
      end
    end
  end

  assert_no_bubble :
  assert property (@(posedge clk) !checking || held == 3'd2 ||
                   !(in_open ? s_valid[in_owner] : |s_valid) || |accepted);

  assert_no_interleave :
  assert property (@(posedge clk) !checking || !in_open ||
                   (accepted & ~(SOURCES'(1) << in_owner)) == '0);

  // fairness: a source waiting at a record start is served before the other
  // sources pass more than WAIT_BOUND beats
  for (genvar i = 0; i < SOURCES; i++) begin : g_fair
    logic [4:0] others;
    wire waiting = s_valid[i] && !(in_open && in_owner == i);
    always_ff @(posedge clk) begin
      if (!rst_n || !waiting || accepted[i]) others <= '0;
      else if (|accepted) others <= others + 5'd1;
    end

    assert_fair :
    assert property (@(posedge clk) !checking || others <= WAIT_BOUND);
  end

endmodule
