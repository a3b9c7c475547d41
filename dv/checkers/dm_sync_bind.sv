bind dm_sync dm_sync_checker #(
    .ENGINES(ENGINES)
) u_sync_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .feed_valid       (feed_valid),
    .feed_hold        (feed_hold),
    .close_go         (close_go_reg),
    .mark_live        (mark_live),
    .feed_channel     (feed_channel),
    .feed_flags       (feed_flags),
    .feed_slews       (feed_slews),
    .sync_done        (sync_done),
    .sync_step_valid  (sync_step_valid),
    .sync_slew_valid  (sync_slew_valid),
    .sync_slew_ready  (sync_slew_ready),
    .sync_slew_channel(sync_slew_channel),
    .sync_slew_chips  (sync_slew_chips),
    .sync_irq         (sync_irq),
    .m_rec_valid      (m_rec_valid),
    .m_rec_ready      (m_rec_ready),
    .m_rec_data       (m_rec_data),
    .m_rec_last       (m_rec_last)
);
