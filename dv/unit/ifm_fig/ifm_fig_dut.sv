`include "dm_defs.vh"
`include "dm_ifm_defs.vh"

// dm_fe and dm_ifm as dm_top joins them, the front end at its reset settings
module ifm_fig_dut (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [                  3:0] fe_i,
    input  logic [                  3:0] fe_q,
    output logic [                  5:0] fe_agc_gain,
    input  logic [     `DM_IFM_CFG_W-1:0] cfg_pending,
    input  logic                         cfg_pending_valid,
    output logic                         cfg_taken,
    output logic                         fe_sample_valid,
    output logic [                  5:0] fe_sample_i,
    output logic [                  5:0] fe_sample_q,
    output logic [                 63:0] fe_sample_index,
    output logic                         fe_exclude,
    output logic                         fe_agc_window_event,
    output logic                         sample_valid,
    output logic [                  5:0] sample_i,
    output logic [                  5:0] sample_q,
    output logic [                 63:0] sample_index,
    output logic [`DM_IFM_STATUS_W-1:0] status
);

  logic [ 2:0] fe_slot;
  logic        fe_aligned;
  logic [ 2:0] fe_change_position;
  logic [21:0] fe_agc_count;
  logic [ 5:0] fe_dc_i;
  logic [ 5:0] fe_dc_q;
  logic        fe_aligned_event;
  logic [ 2:0] slot;
  logic [ 6:0] rec_flags;
  logic [`DM_IFM_REC_WORDS_W-1:0] rec_words;
  logic        m_evt_valid;
  logic [63:0] m_evt_data;
  logic        m_evt_last;
  logic        irq_event;

  dm_fe front_end (
      .clk                (clk),
      .rst_n              (rst_n),
      .fe_i               (fe_i),
      .fe_q               (fe_q),
      .fe_agc_gain        (fe_agc_gain),
      .fe_phase           (3'd4),
      .fe_realign         (1'b0),
      .fe_dc_enable       (1'b1),
      .fe_dc_freeze       (1'b0),
      .fe_dc_shift        (5'd16),
      .fe_agc_window      (5'd12),
      .fe_agc_threshold   (4'd6),
      .fe_agc_target      (22'd256),
      .fe_agc_hysteresis  (22'd32),
      .fe_agc_gain_min    (6'd0),
      .fe_agc_gain_max    (6'd63),
      .fe_agc_freeze      (1'b0),
      .fe_agc_manual      (1'b0),
      .fe_agc_manual_gain (6'd32),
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

  dm_ifm mitigation (
      .clk                (clk),
      .rst_n              (rst_n),
      .fe_sample_valid    (fe_sample_valid),
      .fe_sample_i        (fe_sample_i),
      .fe_sample_q        (fe_sample_q),
      .fe_sample_index    (fe_sample_index),
      .fe_slot            (fe_slot),
      .fe_realign         (1'b0),
      .fe_exclude         (fe_exclude),
      .fe_agc_window_event(fe_agc_window_event),
      .fe_agc_window      (5'd12),
      .fe_agc_gain        (fe_agc_gain),
      .fe_agc_count       (fe_agc_count),
      .fe_dc_i            (fe_dc_i),
      .fe_dc_q            (fe_dc_q),
      .cfg_pending        (cfg_pending),
      .cfg_pending_valid  (cfg_pending_valid),
      .cfg_taken          (cfg_taken),
      .epoch_index        (64'd0),
      .epoch_armed        (1'b0),
      .notch_restart      (2'b00),
      .sample_valid       (sample_valid),
      .sample_i           (sample_i),
      .sample_q           (sample_q),
      .sample_index       (sample_index),
      .slot               (slot),
      .latch_epoch        (1'b0),
      .rec_flags          (rec_flags),
      .rec_words          (rec_words),
      .m_evt_valid        (m_evt_valid),
      .m_evt_ready        (1'b1),
      .m_evt_data         (m_evt_data),
      .m_evt_last         (m_evt_last),
      .irq_event          (irq_event),
      .status             (status)
  );

endmodule
