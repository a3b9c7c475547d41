`include "dm_ifm_defs.vh"

module dm_regs #(
    parameter ENGINES    = 4,
    parameter FFT_POINTS = 16384,
    parameter DWELLS     = 4
) (
    input clk,
    input rst_n,

    input         s_axil_awvalid,
    output        s_axil_awready,
    input  [16:0] s_axil_awaddr,
    input  [ 2:0] s_axil_awprot,
    input         s_axil_wvalid,
    output        s_axil_wready,
    input  [31:0] s_axil_wdata,
    input  [ 3:0] s_axil_wstrb,
    output        s_axil_bvalid,
    input         s_axil_bready,
    output [ 1:0] s_axil_bresp,
    input         s_axil_arvalid,
    output        s_axil_arready,
    input  [16:0] s_axil_araddr,
    input  [ 2:0] s_axil_arprot,
    output        s_axil_rvalid,
    input         s_axil_rready,
    output [31:0] s_axil_rdata,
    output [ 1:0] s_axil_rresp,

    input        sample_valid,
    input [63:0] sample_index,

    output [ 2:0] fe_phase,
    output        fe_realign,
    output        fe_dc_enable,
    output        fe_dc_freeze,
    output [ 4:0] fe_dc_shift,
    output [ 4:0] fe_agc_window,
    output [ 3:0] fe_agc_threshold,
    output [21:0] fe_agc_target,
    output [21:0] fe_agc_hysteresis,
    output [ 5:0] fe_agc_gain_min,
    output [ 5:0] fe_agc_gain_max,
    output        fe_agc_freeze,
    output        fe_agc_manual,
    output [ 5:0] fe_agc_manual_gain,
    input         fe_aligned,
    input  [ 2:0] fe_change_position,
    input  [21:0] fe_agc_count,
    input  [ 5:0] fe_dc_i,
    input  [ 5:0] fe_dc_q,
    input  [ 5:0] fe_agc_gain,
    input         fe_aligned_event,
    input         fe_agc_window_event,

    output [   `DM_IFM_CFG_W-1:0] cfg_pending,
    output                        cfg_pending_valid,
    input                         cfg_taken,
    output [                 1:0] notch_restart,
    input  [`DM_IFM_STATUS_W-1:0] ifm_status,
    input                         ifm_irq,

    output        cm_valid,
    input         cm_ready,
    output        cm_write,
    output [13:0] cm_addr,
    output [31:0] cm_wdata,
    input         cm_rvalid,
    input  [31:0] cm_rdata,

    output        cmd_valid,
    output [ 4:0] cmd_channel,
    output [ 2:0] cmd_op,
    output [63:0] cmd_index,
    output [63:0] cmd_start_index,
    output [64:0] cmd_code_phase,
    output [31:0] cmd_carr_phase,
    output [31:0] cmd_code_rate,
    output [31:0] cmd_carr_rate,
    output [63:0] cmd_slew,
    output [63:0] cmd_mode,

    input  [32*ENGINES-1:0] ch_state,
    input  [64*ENGINES-1:0] ch_late_count,
    input  [   ENGINES-1:0] mode_applied_valid,
    input  [ 5*ENGINES-1:0] mode_applied_channel,
    input  [   ENGINES-1:0] start_late_valid,
    input  [ 5*ENGINES-1:0] start_late_channel,
    input  [   ENGINES-1:0] run_valid,
    input  [ 5*ENGINES-1:0] run_channel,
    input  [   ENGINES-1:0] ev_valid,
    input  [ 5*ENGINES-1:0] ev_channel,
    input  [ 8*ENGINES-1:0] ev_code,
    input  [         511:0] trk_status,
    input  [   ENGINES-1:0] trk_dump_overrun,
    input  [   ENGINES-1:0] trk_evt_overrun,
    output [       10239:0] ch_loop_cfg,
    output [         511:0] ch_bj_cfg,
    output [          31:0] ch_bj_enable,
    output [          63:0] ch_pilot_replica,
    output [          63:0] ch_sec_sel,
    output [          99:0] sec_code,

    input  [511:0] bj_status,
    input  [511:0] sync_status,
    input          bj_irq_jump,
    input          bj_irq_fail,
    input          sync_irq,
    output [ 31:0] sync_cfg,
    input          sync_slew_valid,
    output         sync_slew_ready,
    input  [  4:0] sync_slew_channel,
    input  [ 31:0] sync_slew_chips,
    input  [ 31:0] trk_stale,

    output        meas_start,
    output        meas_stop,
    output [63:0] meas_origin,
    output [63:0] meas_index,
    output        global_pending,
    output [31:0] global_period,
    input         global_applied,
    input         meas_running,
    input         meas_busy,
    input         meas_epoch,
    input  [31:0] meas_epoch_number,
    input  [15:0] meas_dropped_count,
    input         meas_late,
    input         meas_dropped,

    output [ 1:0] pps_mode,
    output [95:0] pps_time,
    output        pps_arm,
    output [31:0] pps_period,
    output [31:0] pps_period_frac,
    output [31:0] pps_width,
    input         pps_armed,
    input         pps_fired,
    input         pps_skipped,
    input  [31:0] pps_qerr,
    input         tm_valid,
    input  [95:0] tm_time,
    input  [ 7:0] tm_missed,

    output        capture_start,
    output [63:0] capture_index,
    output [ 2:0] capture_dwells,
    output        search_start,
    output [ 7:0] search_slot_a,
    output [ 7:0] search_slot_b,
    output        search_two_codes,
    output        search_bpsk,
    output        search_flip,
    output [31:0] search_centre,
    output [63:0] acq_cmd_index,
    output [ 5:0] acq_half_span,
    output [ 2:0] acq_dwells,
    input         twiddle_ready,
    input         capture_busy,
    input         search_busy,
    input         capture_done,
    input         search_done,
    input         cmd_refused,
    input         capture_late,
    input         acq_cmd_hold,

    output [111:0] ring_base,
    output [ 19:0] ring_size,
    output [  3:0] ring_enable,
    output [  3:0] ring_restart,
    output [127:0] ring_cons,
    output [ 63:0] coal_count,
    output [127:0] coal_time,
    output [  3:0] coal_clear,
    input  [127:0] ring_prod,
    input  [127:0] ring_alloc,
    input  [127:0] ring_drops,
    input  [  3:0] ring_halted,
    input  [  3:0] ring_stopped,
    input  [127:0] ring_fail,
    input  [  7:0] ring_resp,
    input  [  3:0] irq_coal_set,
    input  [  3:0] irq_halt_set,

    output irq
);

  // register bus
  wire reg_wr_valid;
  wire [14:0] reg_wr_addr;
  wire [31:0] reg_wr_data;
  wire [63:0] reg_wr_index;
  wire reg_rd_valid;
  wire [14:0] reg_rd_addr;

  wire glob_wr_hit;
  wire [31:0] glob_rd_data;
  wire glob_rd_hit;
  wire time_wr_hit;
  wire time_wr_error;
  wire [31:0] time_rd_data;
  wire time_rd_hit;
  wire acq_wr_hit;
  wire acq_wr_error;
  wire acq_wr_wait;
  wire [31:0] acq_rd_data;
  wire acq_rd_hit;
  wire fe_wr_hit;
  wire [31:0] fe_rd_data;
  wire fe_rd_hit;
  wire ifm_wr_hit;
  wire [31:0] ifm_rd_data;
  wire ifm_rd_hit;
  wire ring_wr_hit;
  wire [31:0] ring_rd_data;
  wire ring_rd_hit;
  wire chan_wr_hit;
  wire chan_wr_error;
  wire [31:0] chan_rd_data;
  wire chan_rd_hit;
  wire overrun_wr_hit;
  wire [31:0] overrun_rd_data;
  wire overrun_rd_hit;
  wire start_late_any;
  wire trk_overrun_any;
  wire global_apply;

  wire        wr_hit_any = glob_wr_hit | time_wr_hit | acq_wr_hit | fe_wr_hit | ring_wr_hit
      | chan_wr_hit | overrun_wr_hit | ifm_wr_hit;
  wire wr_error_any = time_wr_error | acq_wr_error | chan_wr_error;
  wire [31:0] rd_data_any = glob_rd_data | time_rd_data | acq_rd_data | fe_rd_data | ring_rd_data
      | chan_rd_data | overrun_rd_data | ifm_rd_data;
  wire        rd_hit_any = glob_rd_hit | time_rd_hit | acq_rd_hit | fe_rd_hit | ring_rd_hit
      | chan_rd_hit | overrun_rd_hit | ifm_rd_hit;

  dm_regs_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .sample_index  (sample_index),
      .cm_valid      (cm_valid),
      .cm_ready      (cm_ready),
      .cm_write      (cm_write),
      .cm_addr       (cm_addr),
      .cm_wdata      (cm_wdata),
      .cm_rvalid     (cm_rvalid),
      .cm_rdata      (cm_rdata),
      .reg_wr_valid  (reg_wr_valid),
      .reg_wr_addr   (reg_wr_addr),
      .reg_wr_data   (reg_wr_data),
      .reg_wr_index  (reg_wr_index),
      .reg_wr_hit    (wr_hit_any),
      .reg_wr_error  (wr_error_any),
      .reg_wr_wait   (acq_wr_wait),
      .reg_rd_valid  (reg_rd_valid),
      .reg_rd_addr   (reg_rd_addr),
      .reg_rd_data   (rd_data_any),
      .reg_rd_hit    (rd_hit_any)
  );

  dm_regs_glob #(
      .ENGINES   (ENGINES),
      .FFT_POINTS(FFT_POINTS),
      .DWELLS    (DWELLS)
  ) u_glob (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_wr_valid   (reg_wr_valid),
      .reg_wr_addr    (reg_wr_addr),
      .reg_wr_data    (reg_wr_data),
      .reg_wr_hit     (glob_wr_hit),
      .reg_rd_valid   (reg_rd_valid),
      .reg_rd_addr    (reg_rd_addr),
      .reg_rd_data    (glob_rd_data),
      .reg_rd_hit     (glob_rd_hit),
      .sample_index   (sample_index),
      .sec_code       (sec_code),
      .sync_cfg       (sync_cfg),
      .irq_coal_set   (irq_coal_set),
      .irq_halt_set   (irq_halt_set),
      .search_done    (search_done),
      .capture_done   (capture_done),
      .cmd_refused    (cmd_refused),
      .capture_late   (capture_late),
      .meas_late      (meas_late),
      .start_late_any (start_late_any),
      .pps_fired      (pps_fired),
      .pps_skipped    (pps_skipped),
      .tm_valid       (tm_valid),
      .meas_dropped   (meas_dropped),
      .trk_overrun_any(trk_overrun_any),
      .bj_irq_jump    (bj_irq_jump),
      .bj_irq_fail    (bj_irq_fail),
      .sync_irq       (sync_irq),
      .ifm_irq        (ifm_irq),
      .coal_clear     (coal_clear),
      .irq            (irq)
  );

  dm_regs_time u_time (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_wr_valid      (reg_wr_valid),
      .reg_wr_addr       (reg_wr_addr),
      .reg_wr_data       (reg_wr_data),
      .reg_wr_index      (reg_wr_index),
      .reg_wr_hit        (time_wr_hit),
      .reg_wr_error      (time_wr_error),
      .reg_rd_valid      (reg_rd_valid),
      .reg_rd_addr       (reg_rd_addr),
      .reg_rd_data       (time_rd_data),
      .reg_rd_hit        (time_rd_hit),
      .meas_start        (meas_start),
      .meas_stop         (meas_stop),
      .meas_origin       (meas_origin),
      .meas_index        (meas_index),
      .global_pending    (global_pending),
      .global_period     (global_period),
      .global_apply      (global_apply),
      .global_applied    (global_applied),
      .meas_running      (meas_running),
      .meas_busy         (meas_busy),
      .meas_epoch        (meas_epoch),
      .meas_epoch_number (meas_epoch_number),
      .meas_dropped_count(meas_dropped_count),
      .meas_late         (meas_late),
      .meas_dropped      (meas_dropped),
      .pps_mode          (pps_mode),
      .pps_time          (pps_time),
      .pps_arm           (pps_arm),
      .pps_period        (pps_period),
      .pps_period_frac   (pps_period_frac),
      .pps_width         (pps_width),
      .pps_armed         (pps_armed),
      .pps_fired         (pps_fired),
      .pps_skipped       (pps_skipped),
      .pps_qerr          (pps_qerr),
      .tm_valid          (tm_valid),
      .tm_time           (tm_time),
      .tm_missed         (tm_missed)
  );

  dm_regs_acq u_acq (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_wr_valid    (reg_wr_valid),
      .reg_wr_addr     (reg_wr_addr),
      .reg_wr_data     (reg_wr_data),
      .reg_wr_index    (reg_wr_index),
      .reg_wr_hit      (acq_wr_hit),
      .reg_wr_error    (acq_wr_error),
      .reg_wr_wait     (acq_wr_wait),
      .reg_rd_valid    (reg_rd_valid),
      .reg_rd_addr     (reg_rd_addr),
      .reg_rd_data     (acq_rd_data),
      .reg_rd_hit      (acq_rd_hit),
      .global_apply    (global_apply),
      .global_applied  (global_applied),
      .capture_start   (capture_start),
      .capture_index   (capture_index),
      .capture_dwells  (capture_dwells),
      .search_start    (search_start),
      .search_slot_a   (search_slot_a),
      .search_slot_b   (search_slot_b),
      .search_two_codes(search_two_codes),
      .search_bpsk     (search_bpsk),
      .search_flip     (search_flip),
      .search_centre   (search_centre),
      .acq_cmd_index   (acq_cmd_index),
      .acq_half_span   (acq_half_span),
      .acq_dwells      (acq_dwells),
      .twiddle_ready   (twiddle_ready),
      .capture_busy    (capture_busy),
      .search_busy     (search_busy),
      .capture_done    (capture_done),
      .search_done     (search_done),
      .cmd_refused     (cmd_refused),
      .capture_late    (capture_late),
      .acq_cmd_hold    (acq_cmd_hold)
  );

  dm_regs_overrun #(
      .ENGINES(ENGINES)
  ) u_overrun (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_wr_addr     (reg_wr_addr),
      .reg_wr_hit      (overrun_wr_hit),
      .reg_rd_valid    (reg_rd_valid),
      .reg_rd_addr     (reg_rd_addr),
      .reg_rd_data     (overrun_rd_data),
      .reg_rd_hit      (overrun_rd_hit),
      .trk_dump_overrun(trk_dump_overrun),
      .trk_evt_overrun (trk_evt_overrun),
      .overrun_counted (trk_overrun_any)
  );

  dm_regs_fe u_fe (
      .clk                (clk),
      .rst_n              (rst_n),
      .reg_wr_valid       (reg_wr_valid),
      .reg_wr_addr        (reg_wr_addr),
      .reg_wr_data        (reg_wr_data),
      .reg_wr_hit         (fe_wr_hit),
      .reg_rd_valid       (reg_rd_valid),
      .reg_rd_addr        (reg_rd_addr),
      .reg_rd_data        (fe_rd_data),
      .reg_rd_hit         (fe_rd_hit),
      .fe_phase           (fe_phase),
      .fe_realign         (fe_realign),
      .fe_dc_enable       (fe_dc_enable),
      .fe_dc_freeze       (fe_dc_freeze),
      .fe_dc_shift        (fe_dc_shift),
      .fe_agc_window      (fe_agc_window),
      .fe_agc_threshold   (fe_agc_threshold),
      .fe_agc_target      (fe_agc_target),
      .fe_agc_hysteresis  (fe_agc_hysteresis),
      .fe_agc_gain_min    (fe_agc_gain_min),
      .fe_agc_gain_max    (fe_agc_gain_max),
      .fe_agc_freeze      (fe_agc_freeze),
      .fe_agc_manual      (fe_agc_manual),
      .fe_agc_manual_gain (fe_agc_manual_gain),
      .fe_aligned         (fe_aligned),
      .fe_change_position (fe_change_position),
      .fe_agc_count       (fe_agc_count),
      .fe_dc_i            (fe_dc_i),
      .fe_dc_q            (fe_dc_q),
      .fe_agc_gain        (fe_agc_gain),
      .fe_aligned_event   (fe_aligned_event),
      .fe_agc_window_event(fe_agc_window_event)
  );

  dm_regs_ifm u_ifm (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_wr_valid     (reg_wr_valid),
      .reg_wr_addr      (reg_wr_addr),
      .reg_wr_data      (reg_wr_data),
      .reg_wr_hit       (ifm_wr_hit),
      .reg_rd_valid     (reg_rd_valid),
      .reg_rd_addr      (reg_rd_addr),
      .reg_rd_data      (ifm_rd_data),
      .reg_rd_hit       (ifm_rd_hit),
      .cfg_pending      (cfg_pending),
      .cfg_pending_valid(cfg_pending_valid),
      .cfg_taken        (cfg_taken),
      .notch_restart    (notch_restart),
      .ifm_status       (ifm_status)
  );

  dm_regs_ring u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_wr_valid(reg_wr_valid),
      .reg_wr_addr (reg_wr_addr),
      .reg_wr_data (reg_wr_data),
      .reg_wr_hit  (ring_wr_hit),
      .reg_rd_valid(reg_rd_valid),
      .reg_rd_addr (reg_rd_addr),
      .reg_rd_data (ring_rd_data),
      .reg_rd_hit  (ring_rd_hit),
      .ring_base   (ring_base),
      .ring_size   (ring_size),
      .ring_enable (ring_enable),
      .ring_restart(ring_restart),
      .ring_cons   (ring_cons),
      .coal_count  (coal_count),
      .coal_time   (coal_time),
      .ring_prod   (ring_prod),
      .ring_alloc  (ring_alloc),
      .ring_drops  (ring_drops),
      .ring_halted (ring_halted),
      .ring_stopped(ring_stopped),
      .ring_fail   (ring_fail),
      .ring_resp   (ring_resp)
  );

  dm_regs_chan #(
      .ENGINES(ENGINES)
  ) u_chan (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_wr_valid        (reg_wr_valid),
      .reg_wr_addr         (reg_wr_addr),
      .reg_wr_data         (reg_wr_data),
      .reg_wr_index        (reg_wr_index),
      .reg_wr_hit          (chan_wr_hit),
      .reg_wr_error        (chan_wr_error),
      .reg_rd_valid        (reg_rd_valid),
      .reg_rd_addr         (reg_rd_addr),
      .reg_rd_data         (chan_rd_data),
      .reg_rd_hit          (chan_rd_hit),
      .cmd_valid           (cmd_valid),
      .cmd_channel         (cmd_channel),
      .cmd_op              (cmd_op),
      .cmd_index           (cmd_index),
      .cmd_start_index     (cmd_start_index),
      .cmd_code_phase      (cmd_code_phase),
      .cmd_carr_phase      (cmd_carr_phase),
      .cmd_code_rate       (cmd_code_rate),
      .cmd_carr_rate       (cmd_carr_rate),
      .cmd_slew            (cmd_slew),
      .cmd_mode            (cmd_mode),
      .sample_valid        (sample_valid),
      .sample_index        (sample_index),
      .sync_slew_valid     (sync_slew_valid),
      .sync_slew_ready     (sync_slew_ready),
      .sync_slew_channel   (sync_slew_channel),
      .sync_slew_chips     (sync_slew_chips),
      .trk_stale           (trk_stale),
      .ch_state            (ch_state),
      .ch_late_count       (ch_late_count),
      .mode_applied_valid  (mode_applied_valid),
      .mode_applied_channel(mode_applied_channel),
      .start_late_valid    (start_late_valid),
      .start_late_channel  (start_late_channel),
      .run_valid           (run_valid),
      .run_channel         (run_channel),
      .ev_valid            (ev_valid),
      .ev_channel          (ev_channel),
      .ev_code             (ev_code),
      .trk_status          (trk_status),
      .bj_status           (bj_status),
      .sync_status         (sync_status),
      .ch_loop_cfg         (ch_loop_cfg),
      .ch_bj_cfg           (ch_bj_cfg),
      .ch_bj_enable        (ch_bj_enable),
      .ch_pilot_replica    (ch_pilot_replica),
      .ch_sec_sel          (ch_sec_sel),
      .start_late_any      (start_late_any)
  );

endmodule
