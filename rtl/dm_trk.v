module dm_trk #(
    parameter ENGINES = 4
) (
    input                    clk,
    input                    rst_n,
    input  [    ENGINES-1:0] dump_valid,
    input  [  5*ENGINES-1:0] dump_channel,
    input  [384*ENGINES-1:0] dump_sums,
    input  [ 64*ENGINES-1:0] dump_first_index,
    input  [ 18*ENGINES-1:0] dump_length,
    input  [ 44*ENGINES-1:0] dump_code_phase,
    input  [  5*ENGINES-1:0] dump_epoch,
    input  [ 16*ENGINES-1:0] dump_second,
    input  [  8*ENGINES-1:0] dump_jumps,
    input  [  8*ENGINES-1:0] dump_slews,
    input  [ 32*ENGINES-1:0] dump_code_rate,
    input  [ 32*ENGINES-1:0] dump_carr_rate,
    input  [  8*ENGINES-1:0] dump_flags,
    input  [  4*ENGINES-1:0] dump_run,
    output [    ENGINES-1:0] upd_valid,
    output [  5*ENGINES-1:0] upd_channel,
    output [ 32*ENGINES-1:0] upd_code_rate,
    output [ 32*ENGINES-1:0] upd_carr_rate,
    output [  2*ENGINES-1:0] upd_jump,
    output [ 64*ENGINES-1:0] upd_not_before,
    input  [     32*320-1:0] ch_loop_cfg,
    input  [      32*16-1:0] ch_bj_cfg,
    input                    bj_valid,
    input  [            4:0] bj_channel,
    input  [            1:0] bj_dir,
    input  [           31:0] bj_verified,
    input  [           31:0] sync_done,
    input  [           31:0] sync_polarity,
    input                    sync_step_valid,
    input  [            4:0] sync_step_channel,
    input                    sync_step_dir,
    input  [    ENGINES-1:0] restart_valid,
    input  [  5*ENGINES-1:0] restart_channel,
    input  [  4*ENGINES-1:0] restart_run,
    input  [       4*25-1:0] sec_codes,
    input  [       32*2-1:0] ch_sec_sel,
    input  [    ENGINES-1:0] ev_valid,
    input  [  5*ENGINES-1:0] ev_channel,
    input  [  8*ENGINES-1:0] ev_code,
    input  [ 64*ENGINES-1:0] ev_index,
    output                   m_rec_valid,
    input                    m_rec_ready,
    output [           63:0] m_rec_data,
    output                   m_rec_last,
    output                   m_evt_valid,
    input                    m_evt_ready,
    output [           63:0] m_evt_data,
    output                   m_evt_last,
    output [      32*16-1:0] trk_status,
    output [    ENGINES-1:0] trk_dump_overrun,
    output [    ENGINES-1:0] trk_evt_overrun,
    output [           31:0] trk_stale,
    output [ 80*ENGINES-1:0] trk_slot_tags,
    output                   feed_valid,
    output [            4:0] feed_channel,
    output [            7:0] feed_flags,
    output [          383:0] feed_sums,
    output [           63:0] feed_first_index,
    output [           17:0] feed_length,
    output [            4:0] feed_epoch,
    output [           15:0] feed_second,
    output [            7:0] feed_jumps,
    output [            7:0] feed_slews,
    input                    feed_hold
);

  localparam EW = 619;

  // slot entries
  wire [EW*ENGINES-1:0] dump_entry;
  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_entry
      assign dump_entry[EW*engine+:EW] = {
        dump_flags[8*engine+:8],
        dump_carr_rate[32*engine+:32],
        dump_code_rate[32*engine+:32],
        dump_slews[8*engine+:8],
        dump_jumps[8*engine+:8],
        dump_second[16*engine+:16],
        dump_epoch[5*engine+:5],
        dump_code_phase[44*engine+:44],
        dump_length[18*engine+:18],
        dump_first_index[64*engine+:64],
        dump_sums[384*engine+:384]
      };
    end
  endgenerate

  wire                 core_ready;
  wire                 disp_valid;
  wire [          4:0] disp_channel;
  wire [       EW-1:0] disp_entry;
  wire                 disp_stale;
  wire [8*ENGINES-1:0] stale;
  wire [8*ENGINES-1:0] restart_hit;
  wire [5*ENGINES-1:0] overrun_channel;
  wire                 rec_load;
  wire [       1023:0] rec_words;
  wire                 rec_busy;
  wire                 lock_push;
  wire [          7:0] lock_code;
  wire [          4:0] lock_channel;
  wire [        319:0] lock_words;
  wire                 lock_room;

  // sequencer and dump under service
  wire [          6:0] step_reg;
  wire                 step_go;
  wire [          3:0] word_reg;
  wire [          4:0] ch_reg;
  wire [        383:0] sums_reg;
  wire [         63:0] first_reg;
  wire [         17:0] length_reg;
  wire [         43:0] phase_reg;
  wire [          4:0] epoch_reg;
  wire [         15:0] second_reg;
  wire [          7:0] jumps_reg;
  wire [          7:0] slews_reg;
  wire [         31:0] code_in_reg;
  wire [         31:0] carr_in_reg;
  wire [          7:0] flags_reg;
  wire [        319:0] cfg_reg;
  wire                 sec_chip_reg;
  wire                 sync_done_reg;
  wire                 sync_polarity_reg;
  wire                 verified_reg;

  // arithmetic units
  wire [         35:0] mul_p;
  wire [        107:0] norm_n;
  wire                 norm_zero;
  wire [         47:0] add_sum_reg;
  wire [         15:0] nd_q_reg;
  wire [         15:0] vec_angle_reg;
  wire [         17:0] vec_mag_reg;

  // loop state and discriminators
  wire [         63:0] ram_rdata;
  wire [         47:0] code_int_reg;
  wire [         15:0] code_res_reg;
  wire [         47:0] vel_reg;
  wire [         15:0] carr_res_reg;
  wire [         47:0] acc_reg;
  wire [        191:0] coh_reg;
  wire [         63:0] other_raw;
  wire [         15:0] phi_last_reg;
  wire [         15:0] e_last_reg;
  wire [          4:0] coh_count_reg;
  wire                 init_full_reg;
  wire                 init_filter_reg;
  wire                 step_take_reg;
  wire                 step_dir_reg;
  wire                 wiped_reg;
  wire                 complete_reg;
  wire                 f_valid_reg;
  wire                 coast_reg;
  wire                 statistic_valid_reg;
  wire [        107:0] loop_norm_reg;
  wire [         71:0] cn0_norm_reg;
  wire [         15:0] phi_reg;
  wire [         15:0] f_reg;
  wire [         15:0] e_reg;
  wire [         15:0] phi_integrated;
  wire [         15:0] f_effective;
  wire [         47:0] carr48_reg;
  wire [         47:0] code48_reg;
  wire [         31:0] code_out_reg;
  wire [         31:0] carr_out_reg;

  // statistics and lock state
  wire [         15:0] m_reg;
  wire [         17:0] mag_pilot_reg;
  wire [         23:0] cn0_ratio_reg;
  wire [         24:0] lock_metric_reg;
  wire [         12:0] log_x_reg;
  wire [          9:0] cn0_reg;
  wire [          4:0] code_count_reg;
  wire [          4:0] phase_count_reg;
  wire [          4:0] fll_count_reg;
  wire [          1:0] code_state_reg;
  wire [          1:0] carrier_mode_reg;
  wire                 phase_lock_reg;
  wire                 events_pending;

  // channel flags
  wire                 initialized;
  wire                 break_pending;
  wire                 step_pending;
  wire                 step_sign;

  dm_trk_slots #(
      .ENGINES(ENGINES)
  ) u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .dump_valid     (dump_valid),
      .dump_channel   (dump_channel),
      .dump_entry     (dump_entry),
      .core_ready     (core_ready),
      .feed_hold      (feed_hold),
      .dump_run       (dump_run),
      .restart_valid  (restart_valid),
      .restart_channel(restart_channel),
      .restart_run    (restart_run),
      .restart_hit    (restart_hit),
      .disp_valid     (disp_valid),
      .disp_channel   (disp_channel),
      .disp_entry     (disp_entry),
      .disp_stale     (disp_stale),
      .stale          (stale),
      .slot_tags      (trk_slot_tags),
      .overrun        (trk_dump_overrun),
      .overrun_channel(overrun_channel)
  );

  // dump feed to dm_bj and dm_sync
  reg         feed_valid_reg;
  reg [  4:0] feed_channel_reg;
  reg [383:0] feed_sums_reg;
  reg [ 81:0] feed_span_reg;
  reg [ 36:0] feed_counts_reg;
  reg [  7:0] feed_flags_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      feed_valid_reg <= 1'b0;
    end else begin
      feed_valid_reg <= disp_valid & ~disp_stale;
    end
    if (disp_valid) begin
      feed_channel_reg <= disp_channel;
      feed_sums_reg    <= disp_entry[383:0];
      feed_span_reg    <= disp_entry[465:384];
      feed_counts_reg  <= disp_entry[546:510];
      feed_flags_reg   <= disp_entry[618:611];
    end
  end

  assign feed_valid       = feed_valid_reg;
  assign feed_channel     = feed_channel_reg;
  assign feed_sums        = feed_sums_reg;
  assign feed_first_index = feed_span_reg[63:0];
  assign feed_length      = feed_span_reg[81:64];
  assign feed_epoch       = feed_counts_reg[4:0];
  assign feed_second      = feed_counts_reg[20:5];
  assign feed_jumps       = feed_counts_reg[28:21];
  assign feed_slews       = feed_counts_reg[36:29];
  assign feed_flags       = feed_flags_reg;

  dm_trk_seq u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .disp_valid       (disp_valid),
      .disp_channel     (disp_channel),
      .disp_entry       (disp_entry),
      .disp_stale       (disp_stale),
      .core_ready       (core_ready),
      .ch_loop_cfg      (ch_loop_cfg),
      .sec_codes        (sec_codes),
      .ch_sec_sel       (ch_sec_sel),
      .sync_done        (sync_done),
      .sync_polarity    (sync_polarity),
      .bj_verified      (bj_verified),
      .init_filter      (init_filter_reg),
      .step_take        (step_take_reg),
      .complete         (complete_reg),
      .norm_zero        (norm_zero),
      .events_pending   (events_pending),
      .lock_room        (lock_room),
      .rec_busy         (rec_busy),
      .step_reg         (step_reg),
      .step_go          (step_go),
      .word_reg         (word_reg),
      .ch_reg           (ch_reg),
      .sums_reg         (sums_reg),
      .first_reg        (first_reg),
      .length_reg       (length_reg),
      .phase_reg        (phase_reg),
      .epoch_reg        (epoch_reg),
      .second_reg       (second_reg),
      .jumps_reg        (jumps_reg),
      .slews_reg        (slews_reg),
      .code_in_reg      (code_in_reg),
      .carr_in_reg      (carr_in_reg),
      .flags_reg        (flags_reg),
      .cfg_reg          (cfg_reg),
      .sec_chip_reg     (sec_chip_reg),
      .sync_done_reg    (sync_done_reg),
      .sync_polarity_reg(sync_polarity_reg),
      .verified_reg     (verified_reg)
  );

  dm_trk_alu u_alu (
      .clk           (clk),
      .rst_n         (rst_n),
      .step_reg      (step_reg),
      .step_go       (step_go),
      .cfg_reg       (cfg_reg),
      .sums_reg      (sums_reg),
      .code_in_reg   (code_in_reg),
      .coh_reg       (coh_reg),
      .other_raw     (other_raw),
      .loop_norm_reg (loop_norm_reg),
      .cn0_norm_reg  (cn0_norm_reg),
      .wiped_reg     (wiped_reg),
      .step_dir_reg  (step_dir_reg),
      .phi_integrated(phi_integrated),
      .f_effective   (f_effective),
      .phi_last_reg  (phi_last_reg),
      .e_last_reg    (e_last_reg),
      .code_int_reg  (code_int_reg),
      .vel_reg       (vel_reg),
      .acc_reg       (acc_reg),
      .code_res_reg  (code_res_reg),
      .carr_res_reg  (carr_res_reg),
      .carr48_reg    (carr48_reg),
      .code48_reg    (code48_reg),
      .mag_pilot_reg (mag_pilot_reg),
      .log_x_reg     (log_x_reg),
      .mul_p         (mul_p),
      .norm_n        (norm_n),
      .norm_zero     (norm_zero),
      .add_sum_reg   (add_sum_reg),
      .nd_q_reg      (nd_q_reg),
      .vec_angle_reg (vec_angle_reg),
      .vec_mag_reg   (vec_mag_reg)
  );

  dm_trk_loop u_loop (
      .clk                (clk),
      .rst_n              (rst_n),
      .step_reg           (step_reg),
      .step_go            (step_go),
      .word_reg           (word_reg),
      .ch_reg             (ch_reg),
      .sums_reg           (sums_reg),
      .epoch_reg          (epoch_reg),
      .carr_in_reg        (carr_in_reg),
      .flags_reg          (flags_reg),
      .cfg_reg            (cfg_reg),
      .sec_chip_reg       (sec_chip_reg),
      .sync_done_reg      (sync_done_reg),
      .sync_polarity_reg  (sync_polarity_reg),
      .initialized        (initialized),
      .break_pending      (break_pending),
      .step_pending       (step_pending),
      .step_sign          (step_sign),
      .code_state_reg     (code_state_reg),
      .carrier_mode_reg   (carrier_mode_reg),
      .phase_lock_reg     (phase_lock_reg),
      .code_count_reg     (code_count_reg),
      .phase_count_reg    (phase_count_reg),
      .fll_count_reg      (fll_count_reg),
      .cn0_ratio_reg      (cn0_ratio_reg),
      .lock_metric_reg    (lock_metric_reg),
      .norm_n             (norm_n),
      .add_sum_reg        (add_sum_reg),
      .nd_q_reg           (nd_q_reg),
      .vec_angle_reg      (vec_angle_reg),
      .ram_rdata          (ram_rdata),
      .code_int_reg       (code_int_reg),
      .code_res_reg       (code_res_reg),
      .vel_reg            (vel_reg),
      .carr_res_reg       (carr_res_reg),
      .acc_reg            (acc_reg),
      .coh_reg            (coh_reg),
      .other_raw          (other_raw),
      .phi_last_reg       (phi_last_reg),
      .e_last_reg         (e_last_reg),
      .coh_count_reg      (coh_count_reg),
      .init_full_reg      (init_full_reg),
      .init_filter_reg    (init_filter_reg),
      .step_take_reg      (step_take_reg),
      .step_dir_reg       (step_dir_reg),
      .wiped_reg          (wiped_reg),
      .complete_reg       (complete_reg),
      .f_valid_reg        (f_valid_reg),
      .coast_reg          (coast_reg),
      .statistic_valid_reg(statistic_valid_reg),
      .loop_norm_reg      (loop_norm_reg),
      .cn0_norm_reg       (cn0_norm_reg),
      .phi_reg            (phi_reg),
      .f_reg              (f_reg),
      .e_reg              (e_reg),
      .phi_integrated     (phi_integrated),
      .f_effective        (f_effective),
      .carr48_reg         (carr48_reg),
      .code48_reg         (code48_reg),
      .code_out_reg       (code_out_reg),
      .carr_out_reg       (carr_out_reg)
  );

  dm_trk_lock u_lock (
      .clk                (clk),
      .rst_n              (rst_n),
      .step_reg           (step_reg),
      .step_go            (step_go),
      .word_reg           (word_reg),
      .flags_reg          (flags_reg),
      .cfg_reg            (cfg_reg),
      .ram_rdata          (ram_rdata),
      .init_full_reg      (init_full_reg),
      .statistic_valid_reg(statistic_valid_reg),
      .complete_reg       (complete_reg),
      .f_valid_reg        (f_valid_reg),
      .verified_reg       (verified_reg),
      .f_reg              (f_reg),
      .mul_p              (mul_p),
      .nd_q_reg           (nd_q_reg),
      .vec_mag_reg        (vec_mag_reg),
      .m_reg              (m_reg),
      .mag_pilot_reg      (mag_pilot_reg),
      .cn0_ratio_reg      (cn0_ratio_reg),
      .lock_metric_reg    (lock_metric_reg),
      .log_x_reg          (log_x_reg),
      .cn0_reg            (cn0_reg),
      .code_count_reg     (code_count_reg),
      .phase_count_reg    (phase_count_reg),
      .fll_count_reg      (fll_count_reg),
      .code_state_reg     (code_state_reg),
      .carrier_mode_reg   (carrier_mode_reg),
      .phase_lock_reg     (phase_lock_reg),
      .events_pending     (events_pending),
      .lock_push          (lock_push),
      .lock_code          (lock_code)
  );

  dm_trk_chan #(
      .ENGINES(ENGINES)
  ) u_chan (
      .clk              (clk),
      .rst_n            (rst_n),
      .step_reg         (step_reg),
      .step_go          (step_go),
      .ch_reg           (ch_reg),
      .sums_reg         (sums_reg),
      .first_reg        (first_reg),
      .length_reg       (length_reg),
      .phase_reg        (phase_reg),
      .epoch_reg        (epoch_reg),
      .second_reg       (second_reg),
      .jumps_reg        (jumps_reg),
      .slews_reg        (slews_reg),
      .code_in_reg      (code_in_reg),
      .carr_in_reg      (carr_in_reg),
      .flags_reg        (flags_reg),
      .cfg_reg          (cfg_reg),
      .overrun_valid    (trk_dump_overrun),
      .overrun_channel  (overrun_channel),
      .bj_valid         (bj_valid),
      .bj_channel       (bj_channel),
      .bj_dir           (bj_dir),
      .sync_step_valid  (sync_step_valid),
      .sync_step_channel(sync_step_channel),
      .sync_step_dir    (sync_step_dir),
      .restart_hit      (restart_hit),
      .stale            (stale),
      .step_take_reg    (step_take_reg),
      .coast_reg        (coast_reg),
      .init_full_reg    (init_full_reg),
      .wiped_reg        (wiped_reg),
      .f_valid_reg      (f_valid_reg),
      .complete_reg     (complete_reg),
      .coh_count_reg    (coh_count_reg),
      .phi_reg          (phi_reg),
      .f_reg            (f_reg),
      .e_reg            (e_reg),
      .code_out_reg     (code_out_reg),
      .carr_out_reg     (carr_out_reg),
      .m_reg            (m_reg),
      .cn0_ratio_reg    (cn0_ratio_reg),
      .lock_metric_reg  (lock_metric_reg),
      .cn0_reg          (cn0_reg),
      .code_count_reg   (code_count_reg),
      .phase_count_reg  (phase_count_reg),
      .fll_count_reg    (fll_count_reg),
      .code_state_reg   (code_state_reg),
      .carrier_mode_reg (carrier_mode_reg),
      .phase_lock_reg   (phase_lock_reg),
      .rec_busy         (rec_busy),
      .initialized      (initialized),
      .break_pending    (break_pending),
      .step_pending     (step_pending),
      .step_sign        (step_sign),
      .upd_valid        (upd_valid),
      .upd_channel      (upd_channel),
      .upd_code_rate    (upd_code_rate),
      .upd_carr_rate    (upd_carr_rate),
      .upd_jump         (upd_jump),
      .upd_not_before   (upd_not_before),
      .rec_load         (rec_load),
      .rec_words        (rec_words),
      .lock_channel     (lock_channel),
      .lock_words       (lock_words),
      .trk_status       (trk_status)
  );

  dm_trk_rec u_rec (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (rec_load),
      .words      (rec_words),
      .busy       (rec_busy),
      .m_rec_valid(m_rec_valid),
      .m_rec_ready(m_rec_ready),
      .m_rec_data (m_rec_data),
      .m_rec_last (m_rec_last)
  );

  dm_trk_evt #(
      .ENGINES(ENGINES)
  ) u_evt (
      .clk         (clk),
      .rst_n       (rst_n),
      .ev_valid    (ev_valid),
      .ev_channel  (ev_channel),
      .ev_code     (ev_code),
      .ev_index    (ev_index),
      .lock_push   (lock_push),
      .lock_code   (lock_code),
      .lock_channel(lock_channel),
      .lock_words  (lock_words),
      .lock_room   (lock_room),
      .overrun     (trk_evt_overrun),
      .m_evt_valid (m_evt_valid),
      .m_evt_ready (m_evt_ready),
      .m_evt_data  (m_evt_data),
      .m_evt_last  (m_evt_last)
  );

  generate
    if (ENGINES < 4) begin : g_stale_pad
      assign trk_stale = {{(32 - 8 * ENGINES) {1'b0}}, stale};
    end else begin : g_stale_full
      assign trk_stale = stale;
    end
  endgenerate

  // bump-jump configuration is passed on to dm_bj
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bj_cfg = &{1'b0, ch_bj_cfg};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
