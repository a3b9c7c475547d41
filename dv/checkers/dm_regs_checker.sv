`include "dm_ifm_defs.vh"

module dm_regs_checker #(
    parameter int ENGINES = 4
) (
    input                     clk,
    input                     rst_n,
    input                     s_axil_awvalid,
    input                     s_axil_awready,
    input [             16:0] s_axil_awaddr,
    input                     s_axil_wvalid,
    input                     s_axil_wready,
    input                     s_axil_bvalid,
    input                     s_axil_bready,
    input [              1:0] s_axil_bresp,
    input                     s_axil_arvalid,
    input                     s_axil_arready,
    input [             16:0] s_axil_araddr,
    input                     s_axil_rvalid,
    input                     s_axil_rready,
    input [             31:0] s_axil_rdata,
    input [              1:0] s_axil_rresp,
    input                     cm_valid,
    input                     cm_ready,
    input                     cm_write,
    input [             13:0] cm_addr,
    input [             31:0] cm_wdata,
    input                     cm_rvalid,
    input                     irq,
    input                     sample_valid,
    input [             63:0] sample_index,
    input                     cmd_valid,
    input [              4:0] cmd_channel,
    input [              2:0] cmd_op,
    input [             63:0] cmd_index,
    input [             63:0] cmd_slew,
    input                     capture_start,
    input                     search_start,
    input                     acq_cmd_hold,
    input                     sync_slew_valid,
    input                     sync_slew_ready,
    input [              4:0] sync_slew_channel,
    input [             31:0] sync_slew_chips,
    input [             31:0] trk_stale,
    input [   32*ENGINES-1:0] ch_state,
    input                     reg_wr_valid,
    input [      ENGINES-1:0] run_valid,
    input [    5*ENGINES-1:0] run_channel,
    input [      ENGINES-1:0] start_late_valid,
    input [    5*ENGINES-1:0] start_late_channel,
    input [      ENGINES-1:0] ev_valid,
    input [    5*ENGINES-1:0] ev_channel,
    input [    8*ENGINES-1:0] ev_code,
    input [      ENGINES-1:0] mode_applied_valid,
    input [    5*ENGINES-1:0] mode_applied_channel,
    input [          10239:0] ch_loop_cfg,
    input [            511:0] ch_bj_cfg,
    input [             31:0] ch_bj_enable,
    input [             63:0] ch_pilot_replica,
    input [             63:0] ch_sec_sel,
    input                     global_apply,
    input                     global_pending,
    input                     global_applied,
    input [              1:0] pps_mode,
    input                     ifm_apply,
    input                     cfg_pending_valid,
    input [`DM_IFM_CFG_W-1:0] cfg_pending,
    input                     cfg_taken,
    input [              1:0] notch_restart
);

  localparam int CODE_WORDS = 13824;
  localparam int REGISTER_READ_CYCLES = 3;
  localparam int REGISTER_WRITE_CYCLES = 2;
  localparam int CHANNELS = 8 * ENGINES;
  localparam logic [2:0] OP_START = 3'd1;
  localparam logic [2:0] OP_STOP = 3'd2;
  localparam logic [2:0] OP_SLEW = 3'd3;
  localparam logic [7:0] EVT_RUN_REFUSED = 8'h16;
  localparam int REFUSALS_W = 8;
  localparam logic [16:0] ADDR_ACQ_CMD = 17'h10400;

  // a sync slew goes out in cycle t0(c) + 9 of a sample c with no firmware command
  localparam int WINDOW_LAST = 9;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;
  wire cm_read_fire = cm_valid && cm_ready && !cm_write;

  int aw_count;
  int w_count;
  int b_count;
  int ar_count;
  int r_count;
  int cm_reads;
  logic aw_waiting;
  logic w_waiting;
  logic [16:0] aw_addr_held;

  // the cycle in which both halves of a write have been accepted
  wire write_paired = (aw_waiting || aw_fire) && (w_waiting || w_fire);
  wire [16:0] paired_addr = aw_fire ? s_axil_awaddr : aw_addr_held;
  wire paired_acq_cmd = write_paired && paired_addr[16:2] == ADDR_ACQ_CMD[16:2];

  // an ACQ_CMD write in its execute stage
  logic acq_cmd_executing;
  always_ff @(posedge clk) begin
    if (!rst_n) acq_cmd_executing <= 1'b0;
    else if (paired_acq_cmd) acq_cmd_executing <= 1'b1;
    else if (!acq_cmd_hold) acq_cmd_executing <= 1'b0;
  end

  // request and response bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count   <= 0;
      w_count    <= 0;
      b_count    <= 0;
      ar_count   <= 0;
      r_count    <= 0;
      cm_reads   <= 0;
      aw_waiting <= 1'b0;
      w_waiting  <= 1'b0;
    end else begin
      aw_count <= aw_count + int'(aw_fire);
      w_count <= w_count + int'(w_fire);
      b_count <= b_count + int'(b_fire);
      ar_count <= ar_count + int'(ar_fire);
      r_count <= r_count + int'(r_fire);
      cm_reads <= cm_reads + int'(cm_read_fire) - int'(cm_rvalid);
      aw_waiting <= (aw_waiting || aw_fire) && !write_paired;
      w_waiting <= (w_waiting || w_fire) && !write_paired;
      if (aw_fire) aw_addr_held <= s_axil_awaddr;
    end
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid && !cm_valid && !irq);

  a_first_cycle :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // response channels hold until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10});

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10});

  // one response per request
  a_b_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> b_count < aw_count && b_count < w_count);

  a_r_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> r_count < ar_count);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_count - b_count <= 1 && w_count - b_count <= 1);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count - r_count <= 1);

  // register accesses answer at a fixed latency
  a_register_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_fire && s_axil_araddr[16] |-> ##REGISTER_READ_CYCLES s_axil_rvalid);

  a_register_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_paired && paired_addr[16] && !paired_acq_cmd |-> ##REGISTER_WRITE_CYCLES s_axil_bvalid);

  // ACQ_CMD waits in its execute stage while acq_cmd_hold is high
  a_acq_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    acq_cmd_executing && acq_cmd_hold |=> !s_axil_bvalid && !capture_start && !search_start);

  // rst_n as sampled is part of the antecedents below, because a one-cycle
  // reset ends at the edge that starts an attempt on the reset cycle's values
  a_acq_cmd_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && acq_cmd_executing && !acq_cmd_hold |=> s_axil_bvalid);

  a_acq_cmd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    acq_cmd_hold |=> !capture_start && !search_start);

  c_acq_cmd_held :
  cover property (@(posedge clk) disable iff (!rst_n) acq_cmd_executing && acq_cmd_hold);

  // code memory port
  a_cm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cm_valid && !cm_ready |=> cm_valid && $stable(
      cm_write
  ) && $stable(
      cm_addr
  ) && (!cm_write || $stable(
      cm_wdata
  )));

  a_cm_range :
  assert property (@(posedge clk) disable iff (!rst_n) cm_valid |-> cm_addr < CODE_WORDS);

  a_cm_response :
  assert property (@(posedge clk) disable iff (!rst_n) cm_rvalid |-> cm_reads > 0);

  // sync slew
  a_sync_slew_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && sync_slew_valid && !sync_slew_ready |=> sync_slew_valid && $stable(
      sync_slew_channel
  ) && $stable(
      sync_slew_chips
  ));

  a_sync_slew_window :
  assert property (@(posedge clk) disable iff (!rst_n) sync_slew_ready |-> $past(
      sample_valid, WINDOW_LAST
  ) && $past(
      rst_n, WINDOW_LAST
  ));

  // requests voided by a stale channel
  wire void_now = trk_stale[sync_slew_channel];

  a_sync_slew_alone :
  assert property (@(posedge clk) disable iff (!rst_n) sync_slew_ready && !$past(
      void_now
  ) |-> !$past(
      cmd_valid, 1
  ) && !$past(
      cmd_valid, 2
  ) && !$past(
      cmd_valid, 3
  ) && !$past(
      cmd_valid, 4
  ) && !$past(
      cmd_valid, 5
  ) && !$past(
      cmd_valid, 6
  ) && !$past(
      cmd_valid, 7
  ));

  wire slew_pending_now = int'(sync_slew_channel) < CHANNELS &&
      ch_state[4*(int'(sync_slew_channel)%CHANNELS)+2];

  // a firmware write in the take cycle may still put its own command on the bus
  a_sync_slew_void :
  assert property (@(posedge clk) disable iff (!rst_n) sync_slew_ready && $past(
      void_now
  ) |-> !cmd_valid || $past(
      reg_wr_valid
  ));

  a_sync_slew_pending :
  assert property (@(posedge clk) disable iff (!rst_n) sync_slew_ready && !$past(
      void_now
  ) |-> !$past(
      slew_pending_now
  ));

  a_sync_slew_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    sync_slew_ready && sync_slew_valid && int'(sync_slew_channel) < CHANNELS && !$past(
      void_now
  ) |-> cmd_valid && cmd_op == OP_SLEW && cmd_channel == sync_slew_channel &&
      cmd_slew == {sync_slew_chips, 32'd0} && cmd_index == $past(
      sample_index, WINDOW_LAST
  ));

  a_sync_slew_absent :
  assert property (@(posedge clk) disable iff (!rst_n)
    sync_slew_ready && int'(sync_slew_channel) >= CHANNELS |-> !cmd_valid);

  // START reports and the active loop fields

  // shadow values are read one cycle after a report, so writes must be spaced
  a_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) reg_wr_valid |=> !reg_wr_valid ##1 !reg_wr_valid);

  genvar channel;
  generate
    for (channel = 0; channel < CHANNELS; channel++) begin : g_active
      localparam int ENGINE = channel / 8;
      wire [340:0] active = {
        ch_loop_cfg[320*channel+:320],
        ch_bj_cfg[16*channel+:16],
        ch_bj_enable[channel],
        ch_pilot_replica[2*channel+:2],
        ch_sec_sel[2*channel+:2]
      };
      wire start_here = cmd_valid && cmd_op == OP_START && cmd_channel == 5'(channel);
      wire stop_here = cmd_valid && cmd_op == OP_STOP && cmd_channel == 5'(channel);
      wire refused_here = ev_valid[ENGINE] && ev_channel[5*ENGINE+:5] == 5'(channel) &&
          ev_code[8*ENGINE+:8] == EVT_RUN_REFUSED;
      wire run_here = run_valid[ENGINE] && run_channel[5*ENGINE+:5] == 5'(channel);
      wire late_here = start_late_valid[ENGINE] && start_late_channel[5*ENGINE+:5] == 5'(channel);
      wire applied_here = mode_applied_valid[ENGINE] &&
          mode_applied_channel[5*ENGINE+:5] == 5'(channel);

      // values of the previous cycle
      logic [340:0] active_last;
      logic start_last;
      logic stop_last;
      logic [REFUSALS_W-1:0] refusals;
      logic accepted_last;
      logic applied_last;
      logic running_last;

      always_ff @(posedge clk) begin
        active_last   <= active;
        start_last    <= start_here;
        stop_last     <= stop_here;
        accepted_last <= start_last && run_here;
        applied_last  <= applied_here;
        running_last  <= rst_n;
      end

      // The engine answers a START or STOP in the next cycle with run_valid
      // when accepted, or start_late_valid when a START is late. A command
      // refused for its run tag has neither, and owes one event 0x16.
      wire tag_refused = running_last && (start_last || stop_last) && !run_here && !late_here;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          refusals <= '0;
        end else begin
          refusals <= refusals + REFUSALS_W'(tag_refused) - REFUSALS_W'(refused_here);
        end
      end

      a_start_report :
      assert property (@(posedge clk) disable iff (!rst_n)
        running_last && start_last |-> !(run_here && late_here));

      a_stop_report :
      assert property (@(posedge clk) disable iff (!rst_n) running_last && stop_last |-> !late_here);

      // every event 0x16 of the channel answers a refused command
      a_run_refused :
      assert property (@(posedge clk) disable iff (!rst_n) refused_here |-> refusals != '0);

      // the active set changes only after an accepted START or a mode_applied,
      // so a refused START leaves it as it was
      a_active_source :
      assert property (@(posedge clk) disable iff (!rst_n)
        running_last && active != active_last |-> accepted_last || applied_last);

      c_start_refused :
      cover property (@(posedge clk) disable iff (!rst_n) start_last && late_here);

      // replaced set of the page
      wire page_pending = u_chan.g_page[channel].u_page.apply_pending_reg;
      wire page_held = u_chan.g_page[channel].u_page.held_reg;
      wire page_take_held = u_chan.g_page[channel].u_page.take_held;
      wire [4:0] page_guard = u_chan.g_page[channel].u_page.guard_reg;
      wire [20:0] page_held_fields = {
        u_chan.g_page[channel].u_page.held_bj_reg,
        u_chan.g_page[channel].u_page.held_bj_enable_reg,
        u_chan.g_page[channel].u_page.held_pilot_reg,
        u_chan.g_page[channel].u_page.held_sec_reg
      };

      a_held_window :
      assert property (@(posedge clk) disable iff (!rst_n) page_held |-> page_guard != 5'd0 && page_pending);

      // the previous values are kept here, because the coverage build
      // misreads $rose and $past of these hierarchical terms
      reg page_held_last;
      reg [4:0] page_guard_last;

      always @(posedge clk) begin
        page_held_last <= page_held;
        page_guard_last <= page_guard;
      end

      a_held_rise :
      assert property (@(posedge clk) disable iff (!rst_n)
        page_held && !page_held_last |-> page_guard == 5'd16 && page_guard_last == 5'd0);

      // an APPLY inside the window keeps the set from before the first one
      a_held_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
        page_held && $past(page_held) |-> $stable(page_held_fields));

      // the replaced set is taken once and the new set stays pending
      a_held_taken :
      assert property (@(posedge clk) disable iff (!rst_n) rst_n && page_take_held |=> !page_held && page_pending);

      c_held_taken :
      cover property (@(posedge clk) disable iff (!rst_n) page_take_held);
    end
  endgenerate

  // formal rules, also proved in dv/formal/regs

  // each apply of the global set is taken exactly once: the pending flag
  // rises only with an apply and falls after the take unless another apply
  // came in the take cycle or in the pulse cycle
  a_global_raise :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      global_pending
  ) |-> $past(
      global_apply
  ));

  a_global_once :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && global_applied |=> global_pending == ($past(
      global_apply, 2
  ) || $past(
      global_apply
  )));

  a_global_mode :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      pps_mode
  ) |-> $past(
      global_applied
  ));

  c_sync_slew :
  cover property (@(posedge clk) disable iff (!rst_n) sync_slew_valid && sync_slew_ready);

  c_sync_slew_void :
  cover property (@(posedge clk) disable iff (!rst_n) sync_slew_ready && $past(void_now));

  c_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && write_paired);

  // cover points
  c_first_cycle_write :
  cover property (@(posedge clk) $rose(rst_n) && s_axil_awvalid);

  c_first_cycle_read :
  cover property (@(posedge clk) $rose(rst_n) && s_axil_arvalid);

  c_reset_mid_write :
  cover property (@(posedge clk) rst_n && (aw_waiting || w_waiting || aw_count != b_count) ##1 !rst_n);

  c_reset_mid_read :
  cover property (@(posedge clk) rst_n && ar_count != r_count ##1 !rst_n);

  c_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && s_axil_bresp == 2'b10);

  c_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && s_axil_rresp == 2'b10);

  c_code_write :
  cover property (@(posedge clk) disable iff (!rst_n) cm_valid && cm_ready && cm_write);

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

  // mitigation settings: the pending set changes only with an APPLY, is taken
  // only while valid, and leaves only by a take
  a_ifm_pending_write :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $changed(cfg_pending) |-> $past(ifm_apply));

  a_ifm_taken_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_taken |-> $past(cfg_pending_valid));

  a_ifm_pending_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      cfg_pending_valid
  ) |-> $past(
      cfg_taken
  ));

  a_ifm_restart_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) notch_restart != 2'd0 |=> notch_restart == 2'd0);

  c_ifm_apply :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_taken);

  c_ifm_replace :
  cover property (@(posedge clk) disable iff (!rst_n) ifm_apply && cfg_pending_valid);

  c_ifm_apply_at_take :
  cover property (@(posedge clk) disable iff (!rst_n) ifm_apply && cfg_taken);

  c_ifm_restart :
  cover property (@(posedge clk) disable iff (!rst_n) notch_restart != 2'd0);

endmodule
