bind dm_bj dm_bj_checker #(
    .ENGINES(ENGINES)
) u_bj_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .feed_valid      (feed_valid),
    .feed_channel    (feed_channel),
    .ch_bj_enable    (ch_bj_enable),
    .ch_pilot_replica(ch_pilot_replica),
    .bj_valid        (bj_valid),
    .bj_channel      (bj_channel),
    .bj_dir          (bj_dir),
    .bj_verified     (bj_verified),
    .bj_status       (bj_status),
    .bj_irq_jump     (bj_irq_jump),
    .bj_irq_fail     (bj_irq_fail),
    .m_evt_valid     (m_evt_valid),
    .m_evt_ready     (m_evt_ready),
    .m_evt_data      (m_evt_data),
    .m_evt_last      (m_evt_last),
    .capture         (capture),
    .enable_reg      (enable_reg),
    .replica_reg     (replica_reg)
);

bind dm_bj_chan dm_bj_chan_checker #(
    .ENGINES(ENGINES)
) u_chan_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .decide_valid(decide_valid),
    .channel     (channel),
    .flags       (flags),
    .jumps       (jumps),
    .enable      (enable),
    .replica     (replica),
    .bj_valid    (bj_valid),
    .bj_channel  (bj_channel),
    .decide      (decide),
    .request     (request),
    .threshold   (threshold),
    .pass_length (pass_length),
    .early_reg   (early_reg),
    .late_reg    (late_reg),
    .frozen_reg  (frozen_reg),
    .passed_reg  (passed_reg),
    .failed_reg  (failed_reg),
    .run_reg     (run_reg)
);

bind dm_bj_evt dm_bj_evt_checker #(
    .DEPTH(DEPTH)
) u_evt_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .push          (push),
    .full          (full),
    .write         (write),
    .take          (take),
    .count_reg     (count_reg),
    .head_reg      (head_reg),
    .tail_reg      (tail_reg),
    .lost_count_reg(lost_count_reg)
);
