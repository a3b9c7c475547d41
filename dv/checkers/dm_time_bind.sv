bind dm_time dm_time_checker #(
    .ENGINES(ENGINES)
) u_dm_time_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .sample_valid      (sample_valid),
    .sample_index      (sample_index),
    .latch_now         (latch_now),
    .latch_valid       (latch_valid),
    .latch_channel     (latch_channel),
    .latch_sample_index(latch_sample_index),
    .m_rec_valid       (m_rec_valid),
    .m_rec_ready       (m_rec_ready),
    .m_rec_data        (m_rec_data),
    .m_rec_last        (m_rec_last),
    .m_evt_valid       (m_evt_valid),
    .meas_epoch        (meas_epoch),
    .meas_dropped      (meas_dropped),
    .meas_running      (meas_running),
    .latched_index     (meta_index_reg[fill_bank_reg])
);
