`include "dm_ifm_defs.vh"

module dm_top #(
    parameter ENGINES    = 4,
    parameter FFT_POINTS = 16384,
    parameter DWELLS     = 4
) (
    input         clk,
    input         rst_n,
    input  [ 3:0] fe_i,
    input  [ 3:0] fe_q,
    output [ 5:0] fe_agc_gain,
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
    output        m_axi_awvalid,
    input         m_axi_awready,
    output [ 3:0] m_axi_awid,
    output [39:0] m_axi_awaddr,
    output [ 7:0] m_axi_awlen,
    output [ 2:0] m_axi_awsize,
    output [ 1:0] m_axi_awburst,
    output [ 3:0] m_axi_awcache,
    output [ 2:0] m_axi_awprot,
    output        m_axi_wvalid,
    input         m_axi_wready,
    output [63:0] m_axi_wdata,
    output [ 7:0] m_axi_wstrb,
    output        m_axi_wlast,
    input         m_axi_bvalid,
    output        m_axi_bready,
    input  [ 3:0] m_axi_bid,
    input  [ 1:0] m_axi_bresp,
    input         time_mark,
    output        pps,
    output        irq
);

  `include "dm_defs.vh"

  localparam CHANNELS = 8 * ENGINES;

  wire                        core_rst_n;

  // capture bus of dm_fe
  wire                        fe_sample_valid;
  wire [                 5:0] fe_sample_i;
  wire [                 5:0] fe_sample_q;
  wire [                63:0] fe_sample_index;
  wire [                 2:0] fe_slot;
  wire                        fe_exclude;

  // sample bus
  wire                        sample_valid;
  wire [                 5:0] sample_i;
  wire [                 5:0] sample_q;
  wire [                63:0] sample_index;
  wire [                 2:0] slot;

  // front end configuration and status
  wire [                 2:0] fe_phase;
  wire                        fe_realign;
  wire                        fe_dc_enable;
  wire                        fe_dc_freeze;
  wire [                 4:0] fe_dc_shift;
  wire [                 4:0] fe_agc_window;
  wire [                 3:0] fe_agc_threshold;
  wire [                21:0] fe_agc_target;
  wire [                21:0] fe_agc_hysteresis;
  wire [                 5:0] fe_agc_gain_min;
  wire [                 5:0] fe_agc_gain_max;
  wire                        fe_agc_freeze;
  wire                        fe_agc_manual;
  wire [                 5:0] fe_agc_manual_gain;
  wire                        fe_aligned;
  wire [                 2:0] fe_change_position;
  wire [                21:0] fe_agc_count;
  wire [                 5:0] fe_dc_i;
  wire [                 5:0] fe_dc_q;
  wire                        fe_aligned_event;
  wire                        fe_agc_window_event;

  // interference mitigation
  wire [   `DM_IFM_CFG_W-1:0] cfg_pending;
  wire                        cfg_pending_valid;
  wire                        cfg_taken;
  wire [                 1:0] notch_restart;
  wire [                63:0] epoch_index;
  wire                        epoch_armed;
  wire                        latch_epoch;
  wire [                 6:0] ifm_rec_flags;
  wire [               383:0] ifm_rec_words;
  wire                        ifm_evt_valid;
  wire                        ifm_evt_ready;
  wire [                63:0] ifm_evt_data;
  wire                        ifm_evt_last;
  wire                        ifm_irq;
  wire [`DM_IFM_STATUS_W-1:0] ifm_status;

  // code memory
  wire [         ENGINES-1:0] code_eng_valid;
  wire [         ENGINES-1:0] code_eng_ready;
  wire [      14*ENGINES-1:0] code_eng_addr;
  wire [         ENGINES-1:0] code_eng_rvalid;
  wire [      32*ENGINES-1:0] code_eng_rdata;
  wire                        code_acq_valid;
  wire                        code_acq_ready;
  wire [                13:0] code_acq_addr;
  wire                        code_acq_rvalid;
  wire [                31:0] code_acq_rdata;
  wire                        cm_valid;
  wire                        cm_ready;
  wire                        cm_write;
  wire [                13:0] cm_addr;
  wire [                31:0] cm_wdata;
  wire                        cm_rvalid;
  wire [                31:0] cm_rdata;

  // engine commands
  wire                        cmd_valid;
  wire [                 4:0] cmd_channel;
  wire [                 2:0] cmd_op;
  wire [                63:0] cmd_index;
  wire [                63:0] cmd_start_index;
  wire [                64:0] cmd_code_phase;
  wire [                31:0] cmd_carr_phase;
  wire [                31:0] cmd_code_rate;
  wire [                31:0] cmd_carr_rate;
  wire [                63:0] cmd_slew;
  wire [                63:0] cmd_mode;

  // engine status and events
  wire [      32*ENGINES-1:0] ch_state;
  wire [      64*ENGINES-1:0] ch_late_count;
  wire [         ENGINES-1:0] mode_applied_valid;
  wire [       5*ENGINES-1:0] mode_applied_channel;
  wire [         ENGINES-1:0] start_late_valid;
  wire [       5*ENGINES-1:0] start_late_channel;
  wire [         ENGINES-1:0] run_valid;
  wire [       5*ENGINES-1:0] run_channel;
  wire [       4*ENGINES-1:0] run_tag;
  wire [         ENGINES-1:0] ev_valid;
  wire [       5*ENGINES-1:0] ev_channel;
  wire [       8*ENGINES-1:0] ev_code;
  wire [      64*ENGINES-1:0] ev_index;

  // dumps and updates
  wire [         ENGINES-1:0] dump_valid;
  wire [       5*ENGINES-1:0] dump_channel;
  wire [     384*ENGINES-1:0] dump_sums;
  wire [      64*ENGINES-1:0] dump_first_index;
  wire [      18*ENGINES-1:0] dump_length;
  wire [      44*ENGINES-1:0] dump_code_phase;
  wire [       5*ENGINES-1:0] dump_epoch;
  wire [      16*ENGINES-1:0] dump_second;
  wire [       8*ENGINES-1:0] dump_jumps;
  wire [       8*ENGINES-1:0] dump_slews;
  wire [      32*ENGINES-1:0] dump_code_rate;
  wire [      32*ENGINES-1:0] dump_carr_rate;
  wire [       8*ENGINES-1:0] dump_flags;
  wire [       4*ENGINES-1:0] dump_run;
  wire [         ENGINES-1:0] upd_valid;
  wire [       5*ENGINES-1:0] upd_channel;
  wire [      32*ENGINES-1:0] upd_code_rate;
  wire [      32*ENGINES-1:0] upd_carr_rate;
  wire [       2*ENGINES-1:0] upd_jump;
  wire [      64*ENGINES-1:0] upd_not_before;

  // measurement latch
  wire                        latch_now;
  wire [         ENGINES-1:0] latch_valid;
  wire [       5*ENGINES-1:0] latch_channel;
  wire [      64*ENGINES-1:0] latch_sample_index;
  wire [     256*ENGINES-1:0] latch_data;

  // loop configuration and status
  wire [          32*320-1:0] ch_loop_cfg;
  wire [           32*16-1:0] ch_bj_cfg;
  wire [                31:0] ch_bj_enable;
  wire [                63:0] ch_pilot_replica;
  wire [                63:0] ch_sec_sel;
  wire [                99:0] sec_code;
  wire [           32*16-1:0] trk_status;
  wire [         ENGINES-1:0] trk_dump_overrun;
  wire [         ENGINES-1:0] trk_evt_overrun;

  // measurement epochs
  wire                        meas_start;
  wire                        meas_stop;
  wire [                63:0] meas_origin;
  wire [                63:0] meas_index;
  wire                        global_pending;
  wire [                31:0] global_period;
  wire                        global_applied;
  wire                        meas_running;
  wire                        meas_busy;
  wire                        meas_epoch;
  wire [                31:0] meas_epoch_number;
  wire [                15:0] meas_dropped_count;
  wire                        meas_late;
  wire                        meas_dropped;

  // pps and time mark
  wire [                 1:0] pps_mode;
  wire [                95:0] pps_time;
  wire                        pps_arm;
  wire [                31:0] pps_period;
  wire [                31:0] pps_width;
  wire [                31:0] pps_period_frac;
  wire                        time_mark_sync;

  // acquisition
  wire                        capture_start;
  wire [                63:0] capture_index;
  wire [                 2:0] capture_dwells;
  wire                        search_start;
  wire [                 7:0] search_slot_a;
  wire [                 7:0] search_slot_b;
  wire                        search_two_codes;
  wire                        search_bpsk;
  wire                        search_flip;
  wire [                31:0] search_centre;
  wire [                63:0] acq_cmd_index;
  wire [                 5:0] acq_half_span;
  wire [                 2:0] acq_dwells;
  wire                        twiddle_ready;
  wire                        capture_busy;
  wire                        search_busy;
  wire                        capture_done;
  wire                        search_done;
  wire                        cmd_refused;
  wire                        capture_late;
  wire                        acq_cmd_hold;

  // records
  wire                        meas_rec_valid;
  wire                        meas_rec_ready;
  wire [                63:0] meas_rec_data;
  wire                        meas_rec_last;
  wire                        time_evt_valid;
  wire                        time_evt_ready;
  wire [                63:0] time_evt_data;
  wire                        time_evt_last;

  // dump feed
  wire                        feed_valid;
  wire [                 4:0] feed_channel;
  wire [                 7:0] feed_flags;
  wire [               383:0] feed_sums;
  wire [                63:0] feed_first_index;
  wire [                17:0] feed_length;
  wire [                 4:0] feed_epoch;
  wire [                15:0] feed_second;
  wire [                 7:0] feed_jumps;
  wire [                 7:0] feed_slews;
  wire                        feed_hold;

  // bump-jump
  wire                        bj_valid;
  wire [                 4:0] bj_channel;
  wire [                 1:0] bj_dir;
  wire [                31:0] bj_verified;
  wire [           32*16-1:0] bj_status;
  wire                        bj_irq_jump;
  wire                        bj_irq_fail;
  wire                        bj_evt_valid;
  wire                        bj_evt_ready;
  wire [                63:0] bj_evt_data;
  wire                        bj_evt_last;

  // secondary-code sync
  wire [                31:0] sync_done;
  wire [                31:0] sync_polarity;
  wire                        sync_step_valid;
  wire [                 4:0] sync_step_channel;
  wire                        sync_step_dir;
  wire [           32*16-1:0] sync_status;
  wire                        sync_irq;
  wire [                31:0] sync_cfg;
  wire                        sync_slew_valid;
  wire                        sync_slew_ready;
  wire [                 4:0] sync_slew_channel;
  wire [                31:0] sync_slew_chips;
  wire [                31:0] trk_stale;
  wire                        sync_rec_valid;
  wire                        sync_rec_ready;
  wire [                63:0] sync_rec_data;
  wire                        sync_rec_last;

  // channel events to the dma
  wire                        chan_evt_valid;
  wire                        chan_evt_ready;
  wire [                63:0] chan_evt_data;
  wire                        chan_evt_last;

  // pps and time-mark status
  wire                        pps_armed;
  wire                        pps_fired;
  wire                        pps_skipped;
  wire [                31:0] pps_qerr;
  wire                        tm_valid;
  wire [                95:0] tm_time;
  wire [                 7:0] tm_missed;

  wire                        dump_rec_valid;
  wire                        dump_rec_ready;
  wire [                63:0] dump_rec_data;
  wire                        dump_rec_last;
  wire                        trk_evt_valid;
  wire                        trk_evt_ready;
  wire [                63:0] trk_evt_data;
  wire                        trk_evt_last;
  wire                        acq_rec_valid;
  wire                        acq_rec_ready;
  wire [                63:0] acq_rec_data;
  wire                        acq_rec_last;

  // rings
  wire [               111:0] ring_base;
  wire [                19:0] ring_size;
  wire [                 3:0] ring_enable;
  wire [                 3:0] ring_restart;
  wire [               127:0] ring_cons;
  wire [                63:0] coal_count;
  wire [               127:0] coal_time;
  wire [                 3:0] coal_clear;
  wire [               127:0] ring_prod;
  wire [               127:0] ring_alloc;
  wire [               127:0] ring_drops;
  wire [                 3:0] ring_halted;
  wire [                 3:0] ring_stopped;
  wire [               127:0] ring_fail;
  wire [                 7:0] ring_resp;
  wire [                 3:0] irq_coal_set;
  wire [                 3:0] irq_halt_set;

  dm_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_n      (core_rst_n)
  );

  dm_fe u_fe (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .fe_i               (fe_i),
      .fe_q               (fe_q),
      .fe_agc_gain        (fe_agc_gain),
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
      .fe_exclude         (fe_exclude),
      .sample_valid       (fe_sample_valid),
      .sample_i           (fe_sample_i),
      .sample_q           (fe_sample_q),
      .sample_index       (fe_sample_index),
      .slot               (fe_slot),
      .fe_aligned         (fe_aligned),
      .fe_change_position (fe_change_position),
      .fe_agc_count       (fe_agc_count),
      .fe_dc_i            (fe_dc_i),
      .fe_dc_q            (fe_dc_q),
      .fe_aligned_event   (fe_aligned_event),
      .fe_agc_window_event(fe_agc_window_event)
  );

  dm_ifm u_ifm (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .fe_sample_valid    (fe_sample_valid),
      .fe_sample_i        (fe_sample_i),
      .fe_sample_q        (fe_sample_q),
      .fe_sample_index    (fe_sample_index),
      .fe_slot            (fe_slot),
      .fe_realign         (fe_realign),
      .fe_exclude         (fe_exclude),
      .fe_agc_window_event(fe_agc_window_event),
      .fe_agc_window      (fe_agc_window),
      .fe_agc_gain        (fe_agc_gain),
      .fe_agc_count       (fe_agc_count),
      .fe_dc_i            (fe_dc_i),
      .fe_dc_q            (fe_dc_q),
      .cfg_pending        (cfg_pending),
      .cfg_pending_valid  (cfg_pending_valid),
      .cfg_taken          (cfg_taken),
      .epoch_index        (epoch_index),
      .epoch_armed        (epoch_armed),
      .notch_restart      (notch_restart),
      .sample_valid       (sample_valid),
      .sample_i           (sample_i),
      .sample_q           (sample_q),
      .sample_index       (sample_index),
      .slot               (slot),
      .latch_epoch        (latch_epoch),
      .rec_flags          (ifm_rec_flags),
      .rec_words          (ifm_rec_words),
      .m_evt_valid        (ifm_evt_valid),
      .m_evt_ready        (ifm_evt_ready),
      .m_evt_data         (ifm_evt_data),
      .m_evt_last         (ifm_evt_last),
      .irq_event          (ifm_irq),
      .status             (ifm_status)
  );

  dm_codemem #(
      .ENGINES(ENGINES)
  ) u_codemem (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .s_eng_valid (code_eng_valid),
      .s_eng_ready (code_eng_ready),
      .s_eng_addr  (code_eng_addr),
      .s_eng_rvalid(code_eng_rvalid),
      .s_eng_rdata (code_eng_rdata),
      .s_acq_valid (code_acq_valid),
      .s_acq_ready (code_acq_ready),
      .s_acq_addr  (code_acq_addr),
      .s_acq_rvalid(code_acq_rvalid),
      .s_acq_rdata (code_acq_rdata),
      .cm_valid    (cm_valid),
      .cm_ready    (cm_ready),
      .cm_write    (cm_write),
      .cm_addr     (cm_addr),
      .cm_wdata    (cm_wdata),
      .cm_rvalid   (cm_rvalid),
      .cm_rdata    (cm_rdata)
  );

  // engines
  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
      wire         nco_valid;
      wire [  2:0] nco_channel;
      wire         nco_integrate;
      wire         nco_restart;
      wire         nco_dump;
      wire [  5:0] nco_i;
      wire [  5:0] nco_q;
      wire [  5:0] nco_carr_index;
      wire [ 11:0] nco_levels;
      wire [238:0] nco_header;

      dm_nco #(
          .ENGINE(engine)
      ) u_nco (
          .clk                 (clk),
          .rst_n               (core_rst_n),
          .sample_valid        (sample_valid),
          .sample_i            (sample_i),
          .sample_q            (sample_q),
          .sample_index        (sample_index),
          .slot                (slot),
          .latch_now           (latch_now),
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
          .upd_valid           (upd_valid[engine]),
          .upd_channel         (upd_channel[5*engine+:5]),
          .upd_code_rate       (upd_code_rate[32*engine+:32]),
          .upd_carr_rate       (upd_carr_rate[32*engine+:32]),
          .upd_jump            (upd_jump[2*engine+:2]),
          .upd_not_before      (upd_not_before[64*engine+:64]),
          .m_code_valid        (code_eng_valid[engine]),
          .m_code_ready        (code_eng_ready[engine]),
          .m_code_addr         (code_eng_addr[14*engine+:14]),
          .m_code_rvalid       (code_eng_rvalid[engine]),
          .m_code_rdata        (code_eng_rdata[32*engine+:32]),
          .ch_state            (ch_state[32*engine+:32]),
          .ch_late_count       (ch_late_count[64*engine+:64]),
          .mode_applied_valid  (mode_applied_valid[engine]),
          .mode_applied_channel(mode_applied_channel[5*engine+:5]),
          .start_late_valid    (start_late_valid[engine]),
          .start_late_channel  (start_late_channel[5*engine+:5]),
          .run_valid           (run_valid[engine]),
          .run_channel         (run_channel[5*engine+:5]),
          .run_tag             (run_tag[4*engine+:4]),
          .ev_valid            (ev_valid[engine]),
          .ev_channel          (ev_channel[5*engine+:5]),
          .ev_code             (ev_code[8*engine+:8]),
          .ev_index            (ev_index[64*engine+:64]),
          .latch_valid         (latch_valid[engine]),
          .latch_channel       (latch_channel[5*engine+:5]),
          .latch_sample_index  (latch_sample_index[64*engine+:64]),
          .latch_data          (latch_data[256*engine+:256]),
          .nco_valid           (nco_valid),
          .nco_channel         (nco_channel),
          .nco_integrate       (nco_integrate),
          .nco_restart         (nco_restart),
          .nco_dump            (nco_dump),
          .nco_i               (nco_i),
          .nco_q               (nco_q),
          .nco_carr_index      (nco_carr_index),
          .nco_levels          (nco_levels),
          .nco_header          (nco_header)
      );

      dm_corr #(
          .ENGINE(engine)
      ) u_corr (
          .clk             (clk),
          .rst_n           (core_rst_n),
          .nco_valid       (nco_valid),
          .nco_channel     (nco_channel),
          .nco_integrate   (nco_integrate),
          .nco_restart     (nco_restart),
          .nco_dump        (nco_dump),
          .nco_i           (nco_i),
          .nco_q           (nco_q),
          .nco_carr_index  (nco_carr_index),
          .nco_levels      (nco_levels),
          .nco_header      (nco_header),
          .dump_valid      (dump_valid[engine]),
          .dump_channel    (dump_channel[5*engine+:5]),
          .dump_sums       (dump_sums[384*engine+:384]),
          .dump_first_index(dump_first_index[64*engine+:64]),
          .dump_length     (dump_length[18*engine+:18]),
          .dump_code_phase (dump_code_phase[44*engine+:44]),
          .dump_epoch      (dump_epoch[5*engine+:5]),
          .dump_second     (dump_second[16*engine+:16]),
          .dump_jumps      (dump_jumps[8*engine+:8]),
          .dump_slews      (dump_slews[8*engine+:8]),
          .dump_code_rate  (dump_code_rate[32*engine+:32]),
          .dump_carr_rate  (dump_carr_rate[32*engine+:32]),
          .dump_flags      (dump_flags[8*engine+:8]),
          .dump_run        (dump_run[4*engine+:4])
      );
    end
  endgenerate

  dm_trk #(
      .ENGINES(ENGINES)
  ) u_trk (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .dump_valid       (dump_valid),
      .dump_channel     (dump_channel),
      .dump_sums        (dump_sums),
      .dump_first_index (dump_first_index),
      .dump_length      (dump_length),
      .dump_code_phase  (dump_code_phase),
      .dump_epoch       (dump_epoch),
      .dump_second      (dump_second),
      .dump_jumps       (dump_jumps),
      .dump_slews       (dump_slews),
      .dump_code_rate   (dump_code_rate),
      .dump_carr_rate   (dump_carr_rate),
      .dump_flags       (dump_flags),
      .dump_run         (dump_run),
      .upd_valid        (upd_valid),
      .upd_channel      (upd_channel),
      .upd_code_rate    (upd_code_rate),
      .upd_carr_rate    (upd_carr_rate),
      .upd_jump         (upd_jump),
      .upd_not_before   (upd_not_before),
      .ch_loop_cfg      (ch_loop_cfg),
      .ch_bj_cfg        (ch_bj_cfg),
      .bj_valid         (bj_valid),
      .bj_channel       (bj_channel),
      .bj_dir           (bj_dir),
      .bj_verified      (bj_verified),
      .sync_done        (sync_done),
      .sync_polarity    (sync_polarity),
      .sync_step_valid  (sync_step_valid),
      .sync_step_channel(sync_step_channel),
      .sync_step_dir    (sync_step_dir),
      .restart_valid    (run_valid),
      .restart_channel  (run_channel),
      .restart_run      (run_tag),
      .sec_codes        (sec_code),
      .ch_sec_sel       (ch_sec_sel),
      .ev_valid         (ev_valid),
      .ev_channel       (ev_channel),
      .ev_code          (ev_code),
      .ev_index         (ev_index),
      .m_rec_valid      (dump_rec_valid),
      .m_rec_ready      (dump_rec_ready),
      .m_rec_data       (dump_rec_data),
      .m_rec_last       (dump_rec_last),
      .m_evt_valid      (trk_evt_valid),
      .m_evt_ready      (trk_evt_ready),
      .m_evt_data       (trk_evt_data),
      .m_evt_last       (trk_evt_last),
      .trk_status       (trk_status),
      .trk_dump_overrun (trk_dump_overrun),
      .trk_evt_overrun  (trk_evt_overrun),
      .trk_stale        (trk_stale),
      .feed_valid       (feed_valid),
      .feed_channel     (feed_channel),
      .feed_flags       (feed_flags),
      .feed_sums        (feed_sums),
      .feed_first_index (feed_first_index),
      .feed_length      (feed_length),
      .feed_epoch       (feed_epoch),
      .feed_second      (feed_second),
      .feed_jumps       (feed_jumps),
      .feed_slews       (feed_slews),
      .feed_hold        (feed_hold)
  );

  dm_bj #(
      .ENGINES(ENGINES)
  ) u_bj (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .feed_valid      (feed_valid),
      .feed_channel    (feed_channel),
      .feed_flags      (feed_flags),
      .feed_sums       (feed_sums),
      .feed_first_index(feed_first_index),
      .feed_length     (feed_length),
      .feed_epoch      (feed_epoch),
      .feed_second     (feed_second),
      .feed_jumps      (feed_jumps),
      .feed_slews      (feed_slews),
      .ch_bj_cfg       (ch_bj_cfg),
      .ch_bj_enable    (ch_bj_enable),
      .ch_pilot_replica(ch_pilot_replica),
      .trk_status      (trk_status),
      .bj_valid        (bj_valid),
      .bj_channel      (bj_channel),
      .bj_dir          (bj_dir),
      .bj_verified     (bj_verified),
      .bj_status       (bj_status),
      .bj_irq_jump     (bj_irq_jump),
      .bj_irq_fail     (bj_irq_fail),
      .m_evt_valid     (bj_evt_valid),
      .m_evt_ready     (bj_evt_ready),
      .m_evt_data      (bj_evt_data),
      .m_evt_last      (bj_evt_last)
  );

  dm_sync #(
      .ENGINES(ENGINES)
  ) u_sync (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .feed_valid       (feed_valid),
      .feed_channel     (feed_channel),
      .feed_flags       (feed_flags),
      .feed_sums        (feed_sums),
      .feed_first_index (feed_first_index),
      .feed_length      (feed_length),
      .feed_epoch       (feed_epoch),
      .feed_second      (feed_second),
      .feed_jumps       (feed_jumps),
      .feed_slews       (feed_slews),
      .trk_status       (trk_status),
      .ch_sec_sel       (ch_sec_sel),
      .sec_code         (sec_code),
      .sync_cfg         (sync_cfg),
      .run_valid        (run_valid),
      .run_channel      (run_channel),
      .feed_hold        (feed_hold),
      .sync_done        (sync_done),
      .sync_polarity    (sync_polarity),
      .sync_step_valid  (sync_step_valid),
      .sync_step_channel(sync_step_channel),
      .sync_step_dir    (sync_step_dir),
      .sync_slew_valid  (sync_slew_valid),
      .sync_slew_ready  (sync_slew_ready),
      .sync_slew_channel(sync_slew_channel),
      .sync_slew_chips  (sync_slew_chips),
      .sync_status      (sync_status),
      .sync_irq         (sync_irq),
      .m_rec_valid      (sync_rec_valid),
      .m_rec_ready      (sync_rec_ready),
      .m_rec_data       (sync_rec_data),
      .m_rec_last       (sync_rec_last)
  );

  dm_rec_mux #(
      .SOURCES(3)
  ) u_chan_evt_mux (
      .clk    (clk),
      .rst_n  (core_rst_n),
      .s_valid({ifm_evt_valid, sync_rec_valid, bj_evt_valid}),
      .s_ready({ifm_evt_ready, sync_rec_ready, bj_evt_ready}),
      .s_data ({ifm_evt_data, sync_rec_data, bj_evt_data}),
      .s_last ({ifm_evt_last, sync_rec_last, bj_evt_last}),
      .m_valid(chan_evt_valid),
      .m_ready(chan_evt_ready),
      .m_data (chan_evt_data),
      .m_last (chan_evt_last)
  );

  dm_time #(
      .ENGINES(ENGINES)
  ) u_time (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .sample_valid      (sample_valid),
      .sample_index      (sample_index),
      .slot              (slot),
      .fe_sample_index   (fe_sample_index),
      .fe_slot           (fe_slot),
      .meas_start        (meas_start),
      .meas_origin       (meas_origin),
      .meas_index        (meas_index),
      .meas_stop         (meas_stop),
      .global_pending    (global_pending),
      .global_period     (global_period),
      .global_applied    (global_applied),
      .latch_now         (latch_now),
      .latch_epoch       (latch_epoch),
      .epoch_index       (epoch_index),
      .epoch_armed       (epoch_armed),
      .ifm_record        (ifm_status[`DM_IFM_STATUS_RECORD]),
      .ifm_rec_flags     (ifm_rec_flags),
      .ifm_rec_words     (ifm_rec_words),
      .latch_valid       (latch_valid),
      .latch_channel     (latch_channel),
      .latch_sample_index(latch_sample_index),
      .latch_data        (latch_data),
      .trk_status        (trk_status[16*CHANNELS-1:0]),
      .m_rec_valid       (meas_rec_valid),
      .m_rec_ready       (meas_rec_ready),
      .m_rec_data        (meas_rec_data),
      .m_rec_last        (meas_rec_last),
      .m_evt_valid       (time_evt_valid),
      .m_evt_ready       (time_evt_ready),
      .m_evt_data        (time_evt_data),
      .m_evt_last        (time_evt_last),
      .meas_epoch        (meas_epoch),
      .meas_dropped      (meas_dropped),
      .meas_late         (meas_late),
      .meas_epoch_number (meas_epoch_number),
      .meas_dropped_count(meas_dropped_count),
      .meas_running      (meas_running),
      .meas_busy         (meas_busy),
      .pps_mode          (pps_mode),
      .pps_time          (pps_time),
      .pps_arm           (pps_arm),
      .pps_period        (pps_period),
      .pps_period_frac   (pps_period_frac),
      .pps_width         (pps_width),
      .time_mark_sync    (time_mark_sync),
      .pps               (pps),
      .pps_armed         (pps_armed),
      .pps_fired         (pps_fired),
      .pps_skipped       (pps_skipped),
      .pps_qerr          (pps_qerr),
      .tm_valid          (tm_valid),
      .tm_time           (tm_time),
      .tm_missed         (tm_missed)
  );

  dm_acq #(
      .FFT_POINTS(FFT_POINTS),
      .DWELLS    (DWELLS)
  ) u_acq (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .sample_valid    (sample_valid),
      .sample_i        (sample_i),
      .sample_q        (sample_q),
      .sample_index    (sample_index),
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
      .cmd_hold        (acq_cmd_hold),
      .m_code_valid    (code_acq_valid),
      .m_code_ready    (code_acq_ready),
      .m_code_addr     (code_acq_addr),
      .m_code_rvalid   (code_acq_rvalid),
      .m_code_rdata    (code_acq_rdata),
      .m_rec_valid     (acq_rec_valid),
      .m_rec_ready     (acq_rec_ready),
      .m_rec_data      (acq_rec_data),
      .m_rec_last      (acq_rec_last)
  );

  dm_dma u_dma (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .sample_valid    (sample_valid),
      .s_meas_valid    (meas_rec_valid),
      .s_meas_ready    (meas_rec_ready),
      .s_meas_data     (meas_rec_data),
      .s_meas_last     (meas_rec_last),
      .s_dump_valid    (dump_rec_valid),
      .s_dump_ready    (dump_rec_ready),
      .s_dump_data     (dump_rec_data),
      .s_dump_last     (dump_rec_last),
      .s_acq_valid     (acq_rec_valid),
      .s_acq_ready     (acq_rec_ready),
      .s_acq_data      (acq_rec_data),
      .s_acq_last      (acq_rec_last),
      .s_trk_evt_valid (trk_evt_valid),
      .s_trk_evt_ready (trk_evt_ready),
      .s_trk_evt_data  (trk_evt_data),
      .s_trk_evt_last  (trk_evt_last),
      .s_time_evt_valid(time_evt_valid),
      .s_time_evt_ready(time_evt_ready),
      .s_time_evt_data (time_evt_data),
      .s_time_evt_last (time_evt_last),
      .s_chan_evt_valid(chan_evt_valid),
      .s_chan_evt_ready(chan_evt_ready),
      .s_chan_evt_data (chan_evt_data),
      .s_chan_evt_last (chan_evt_last),
      .ring_base       (ring_base),
      .ring_size       (ring_size),
      .ring_enable     (ring_enable),
      .ring_restart    (ring_restart),
      .ring_cons       (ring_cons),
      .coal_count      (coal_count),
      .coal_time       (coal_time),
      .coal_clear      (coal_clear),
      .ring_prod       (ring_prod),
      .ring_alloc      (ring_alloc),
      .ring_drops      (ring_drops),
      .ring_halted     (ring_halted),
      .ring_stopped    (ring_stopped),
      .ring_fail       (ring_fail),
      .ring_resp       (ring_resp),
      .irq_coal_set    (irq_coal_set),
      .irq_halt_set    (irq_halt_set),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp)
  );

  dm_regs #(
      .ENGINES   (ENGINES),
      .FFT_POINTS(FFT_POINTS),
      .DWELLS    (DWELLS)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .sample_valid        (sample_valid),
      .sample_index        (sample_index),
      .fe_phase            (fe_phase),
      .fe_realign          (fe_realign),
      .fe_dc_enable        (fe_dc_enable),
      .fe_dc_freeze        (fe_dc_freeze),
      .fe_dc_shift         (fe_dc_shift),
      .fe_agc_window       (fe_agc_window),
      .fe_agc_threshold    (fe_agc_threshold),
      .fe_agc_target       (fe_agc_target),
      .fe_agc_hysteresis   (fe_agc_hysteresis),
      .fe_agc_gain_min     (fe_agc_gain_min),
      .fe_agc_gain_max     (fe_agc_gain_max),
      .fe_agc_freeze       (fe_agc_freeze),
      .fe_agc_manual       (fe_agc_manual),
      .fe_agc_manual_gain  (fe_agc_manual_gain),
      .fe_aligned          (fe_aligned),
      .fe_change_position  (fe_change_position),
      .fe_agc_count        (fe_agc_count),
      .fe_dc_i             (fe_dc_i),
      .fe_dc_q             (fe_dc_q),
      .fe_agc_gain         (fe_agc_gain),
      .fe_aligned_event    (fe_aligned_event),
      .fe_agc_window_event (fe_agc_window_event),
      .cfg_pending         (cfg_pending),
      .cfg_pending_valid   (cfg_pending_valid),
      .cfg_taken           (cfg_taken),
      .notch_restart       (notch_restart),
      .ifm_status          (ifm_status),
      .ifm_irq             (ifm_irq),
      .cm_valid            (cm_valid),
      .cm_ready            (cm_ready),
      .cm_write            (cm_write),
      .cm_addr             (cm_addr),
      .cm_wdata            (cm_wdata),
      .cm_rvalid           (cm_rvalid),
      .cm_rdata            (cm_rdata),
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
      .ch_loop_cfg         (ch_loop_cfg),
      .ch_bj_cfg           (ch_bj_cfg),
      .ch_bj_enable        (ch_bj_enable),
      .ch_pilot_replica    (ch_pilot_replica),
      .ch_sec_sel          (ch_sec_sel),
      .sec_code            (sec_code),
      .bj_status           (bj_status),
      .sync_status         (sync_status),
      .bj_irq_jump         (bj_irq_jump),
      .bj_irq_fail         (bj_irq_fail),
      .sync_irq            (sync_irq),
      .sync_cfg            (sync_cfg),
      .sync_slew_valid     (sync_slew_valid),
      .sync_slew_ready     (sync_slew_ready),
      .sync_slew_channel   (sync_slew_channel),
      .sync_slew_chips     (sync_slew_chips),
      .trk_stale           (trk_stale),
      .meas_start          (meas_start),
      .meas_stop           (meas_stop),
      .meas_origin         (meas_origin),
      .meas_index          (meas_index),
      .global_pending      (global_pending),
      .global_period       (global_period),
      .global_applied      (global_applied),
      .meas_running        (meas_running),
      .meas_busy           (meas_busy),
      .meas_epoch          (meas_epoch),
      .meas_epoch_number   (meas_epoch_number),
      .meas_dropped_count  (meas_dropped_count),
      .meas_late           (meas_late),
      .meas_dropped        (meas_dropped),
      .pps_mode            (pps_mode),
      .pps_time            (pps_time),
      .pps_arm             (pps_arm),
      .pps_period          (pps_period),
      .pps_period_frac     (pps_period_frac),
      .pps_width           (pps_width),
      .pps_armed           (pps_armed),
      .pps_fired           (pps_fired),
      .pps_skipped         (pps_skipped),
      .pps_qerr            (pps_qerr),
      .tm_valid            (tm_valid),
      .tm_time             (tm_time),
      .tm_missed           (tm_missed),
      .capture_start       (capture_start),
      .capture_index       (capture_index),
      .capture_dwells      (capture_dwells),
      .search_start        (search_start),
      .search_slot_a       (search_slot_a),
      .search_slot_b       (search_slot_b),
      .search_two_codes    (search_two_codes),
      .search_bpsk         (search_bpsk),
      .search_flip         (search_flip),
      .search_centre       (search_centre),
      .acq_cmd_index       (acq_cmd_index),
      .acq_half_span       (acq_half_span),
      .acq_dwells          (acq_dwells),
      .twiddle_ready       (twiddle_ready),
      .capture_busy        (capture_busy),
      .search_busy         (search_busy),
      .capture_done        (capture_done),
      .search_done         (search_done),
      .cmd_refused         (cmd_refused),
      .capture_late        (capture_late),
      .acq_cmd_hold        (acq_cmd_hold),
      .ring_base           (ring_base),
      .ring_size           (ring_size),
      .ring_enable         (ring_enable),
      .ring_restart        (ring_restart),
      .ring_cons           (ring_cons),
      .coal_count          (coal_count),
      .coal_time           (coal_time),
      .coal_clear          (coal_clear),
      .ring_prod           (ring_prod),
      .ring_alloc          (ring_alloc),
      .ring_drops          (ring_drops),
      .ring_halted         (ring_halted),
      .ring_stopped        (ring_stopped),
      .ring_fail           (ring_fail),
      .ring_resp           (ring_resp),
      .irq_coal_set        (irq_coal_set),
      .irq_halt_set        (irq_halt_set),
      .trk_dump_overrun    (trk_dump_overrun),
      .trk_evt_overrun     (trk_evt_overrun),
      .irq                 (irq)
  );

  // time mark
  dm_sync2 u_time_mark_sync (
      .clk  (clk),
      .rst_n(core_rst_n),
      .d    (time_mark),
      .q    (time_mark_sync)
  );

endmodule
