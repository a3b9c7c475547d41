bind dm_fe dm_fe_checker u_dm_fe_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .fe_realign         (fe_realign),
    .sample_valid       (sample_valid),
    .sample_i           (sample_i),
    .sample_q           (sample_q),
    .sample_index       (sample_index),
    .slot               (slot),
    .fe_aligned         (fe_aligned),
    .fe_agc_manual      (fe_agc_manual),
    .fe_agc_window_event(fe_agc_window_event),
    .fe_agc_gain        (fe_agc_gain),
    .fe_exclude         (fe_exclude)
);
