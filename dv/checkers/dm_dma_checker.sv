module dm_dma_checker (
    input        clk,
    input        rst_n,
    input        m_axi_awvalid,
    input        m_axi_awready,
    input [ 3:0] m_axi_awid,
    input [39:0] m_axi_awaddr,
    input [ 7:0] m_axi_awlen,
    input [ 2:0] m_axi_awsize,
    input [ 1:0] m_axi_awburst,
    input [ 3:0] m_axi_awcache,
    input [ 2:0] m_axi_awprot,
    input        m_axi_wvalid,
    input        m_axi_wready,
    input [63:0] m_axi_wdata,
    input [ 7:0] m_axi_wstrb,
    input        m_axi_wlast,
    input        m_axi_bvalid,
    input        m_axi_bready,
    input [ 3:0] m_axi_bid,
    input [ 1:0] m_axi_bresp,
    input [ 3:0] alloc,
    input [ 3:0] alloc_drop,
    input [ 5:0] queue_drop,
    input [ 3:0] ring_halted
);

  localparam int MAX_OUTSTANDING = 8;

  logic [2:0] w_beat;
  int         outstanding;
  int         w_bursts_ahead;

  wire        aw_fire = m_axi_awvalid && m_axi_awready;
  wire        w_fire = m_axi_wvalid && m_axi_wready;
  wire        b_fire = m_axi_bvalid && m_axi_bready;

  // burst bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat         <= '0;
      outstanding    <= 0;
      w_bursts_ahead <= 0;
    end else begin
      if (w_fire) w_beat <= w_beat + 1'b1;
      outstanding    <= outstanding + int'(aw_fire) - int'(b_fire);
      w_bursts_ahead <= w_bursts_ahead + int'(w_fire && m_axi_wlast) - int'(b_fire);
    end
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  // address channel
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
   rst_n && m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr) &&
      $stable(m_axi_awid) && $stable(m_axi_awlen) && $stable(m_axi_awsize) &&
      $stable(m_axi_awburst) && $stable(m_axi_awcache) && $stable(m_axi_awprot));

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axi_awvalid |-> m_axi_awid == 4'd0 && m_axi_awlen == 8'd7 && m_axi_awsize == 3'd3 &&
      m_axi_awburst == 2'b01);

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axi_awvalid |-> m_axi_awaddr[5:0] == 6'd0 &&
      ({1'b0, m_axi_awaddr[11:0]} + 13'd63) < 13'd4096);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> outstanding <= MAX_OUTSTANDING);

  // data channel
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
   rst_n && m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) &&
      $stable(m_axi_wlast) && $stable(m_axi_wstrb));

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && m_axi_wvalid |-> m_axi_wstrb == 8'hff);

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axi_wvalid |-> m_axi_wlast == (w_beat == 3'd7));

  // responses, one per burst whose address and data are both done
  a_b_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_axi_bvalid |-> outstanding > 0 && w_bursts_ahead > 0 && m_axi_bid == 4'd0);

  // cover points
  localparam int EPOCH_CYCLES = 1024;

  logic [10:0] since_meas_alloc;

  always_ff @(posedge clk) begin
    if (!rst_n || alloc[0]) since_meas_alloc <= 11'd0;
    else if (since_meas_alloc != 11'(EPOCH_CYCLES)) since_meas_alloc <= since_meas_alloc + 11'd1;
  end

  c_meas_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    alloc_drop[0] && since_meas_alloc < 11'(EPOCH_CYCLES));

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_drop != 4'd0);

  c_queue_drop :
  cover property (@(posedge clk) disable iff (!rst_n) queue_drop != 6'd0);

  c_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && m_axi_bresp == 2'b10);

  c_ring_halted :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(ring_halted != 4'd0));

  c_outstanding_full :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == MAX_OUTSTANDING);

  c_aw_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready);

  c_w_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready);

  c_reset_mid_burst :
  cover property (@(posedge clk) rst_n && (outstanding != 0 || m_axi_wvalid) ##1 !rst_n);

endmodule

module dm_dma_queue_checker #(
    parameter int DEPTH        = 64,
    parameter int RECORD_BEATS = 8,
    parameter int HOLD         = 0,
    parameter int COUNT_W      = 7
) (
    input               clk,
    input               rst_n,
    input               read_phase,
    input               s_valid,
    input               s_ready,
    input               s_last,
    input               in_record_reg,
    input [COUNT_W-1:0] used_reg,
    input [COUNT_W-1:0] records_reg,
    input               pend_valid_reg,
    input               pair_done,
    input               write_now,
    input               take,
    input               skip,
    input               read,
    input               drop
);

  int beat;

  always_ff @(posedge clk) begin
    if (!rst_n) beat <= 0;
    else if (s_valid && s_ready) beat <= s_last ? 0 : beat + 1;
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> int'(used_reg) <= DEPTH);

  a_pair_kept :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pair_done |-> !pend_valid_reg || write_now);

  a_read_phase :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && read |-> read_phase);

  a_take_record :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && take |-> records_reg != '0 && !read);

  a_skip_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && take && skip |-> int'(used_reg) >= RECORD_BEATS);

  a_ready_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && (in_record_reg || HOLD == 0) |-> s_ready);

  // source contract
  a_record_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && s_valid && s_ready |-> s_last == (beat == RECORD_BEATS - 1));

  // formal rules, also proved in dv/formal/dma

  // beats stored, held or reserved by kept records
  int reserved;
  wire record_start = s_valid && s_ready && beat == 0;
  always_ff @(posedge clk) begin
    if (!rst_n) reserved <= 0;
    else
      reserved <= reserved + ((record_start && !drop) ? RECORD_BEATS : 0) - (read ? 2 : 0) -
          ((take && skip) ? RECORD_BEATS : 0);
  end

  // a record is dropped exactly when its first beat finds no room for it
  a_drop_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    drop == (record_start && reserved > DEPTH - RECORD_BEATS));

  a_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) reserved >= 0 && reserved <= DEPTH);

endmodule

module dm_dma_ring_checker (
    input        clk,
    input        rst_n,
    input [ 4:0] ring_size,
    input [31:0] ring_cons,
    input        alloc,
    input        publish,
    input [31:0] alloc_reg,
    input [31:0] prod_reg,
    input [ 4:0] inflight_reg,
    input        ring_enable,
    input        halted_reg,
    input        can_alloc,
    input        alloc_drop,
    input [ 2:0] queue_drop,
    input        fail_now,
    input        lost,
    input        drop_flag,
    input [31:0] drops_reg
);

  logic [31:0] cons_before;
  logic [31:0] cons_used;
  logic [32:0] ring_slots;

  always_ff @(posedge clk) begin
    cons_before <= ring_cons;
    cons_used   <= cons_before;
  end

  assign ring_slots = 33'd1 << (ring_size > 5'd16 ? 5'd16 : ring_size);

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && alloc && $past(rst_n, 2) |-> {1'b0, alloc_reg - cons_used} < ring_slots);

  a_prod_behind :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && publish |-> prod_reg != alloc_reg);

  a_prod_order :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> alloc_reg - prod_reg <= 32'h0001_0000);

  a_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> inflight_reg < 5'd20);

  // formal rules, also proved in dv/formal/dma

  // the allocation rule on the indices and size of two cycles before
  logic [31:0] alloc_before;
  logic [31:0] alloc_used;
  logic [ 4:0] size_before;
  logic [ 4:0] size_used;
  logic [32:0] slots_used;
  always_ff @(posedge clk) begin
    alloc_before <= alloc_reg;
    alloc_used   <= alloc_before;
    size_before  <= ring_size;
    size_used    <= size_before;
  end

  assign slots_used = 33'd1 << (size_used > 5'd16 ? 5'd16 : size_used);

  a_can_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n, 2) && $past(rst_n) |->
    can_alloc == (ring_enable && !halted_reg && {1'b0, alloc_used - cons_used} < slots_used));

  // every loss counted two cycles later and flagged on the next record
  logic [31:0] drops_model;
  logic [ 2:0] losses_before;
  logic        pending_model;
  wire  [ 2:0] losses = 3'(queue_drop[0]) + 3'(queue_drop[1]) + 3'(queue_drop[2]) +
      3'(alloc_drop) + 3'(lost);
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drops_model   <= '0;
      losses_before <= '0;
      pending_model <= 1'b0;
    end else begin
      losses_before <= losses;
      drops_model   <= drops_model + 32'(losses_before);
      pending_model <= (pending_model && !alloc) || (|queue_drop) || alloc_drop || fail_now;
    end
  end

  a_drops :
  assert property (@(posedge clk) disable iff (!rst_n) drops_reg == drops_model);

  a_drop_flag :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> drop_flag == pending_model);

  // P advances by one on each publishing response and on nothing else
  a_publish :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |->
    prod_reg == $past(prod_reg) + 32'($past(publish)));

endmodule
