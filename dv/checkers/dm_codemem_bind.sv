bind dm_codemem dm_codemem_checker #(
    .ENGINES(ENGINES)
) u_dm_codemem_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_eng_valid (s_eng_valid),
    .s_eng_ready (s_eng_ready),
    .s_eng_addr  (s_eng_addr),
    .s_eng_rvalid(s_eng_rvalid),
    .s_acq_valid (s_acq_valid),
    .s_acq_ready (s_acq_ready),
    .s_acq_addr  (s_acq_addr),
    .s_acq_rvalid(s_acq_rvalid),
    .cm_valid    (cm_valid),
    .cm_ready    (cm_ready),
    .cm_write    (cm_write),
    .cm_addr     (cm_addr),
    .cm_wdata    (cm_wdata),
    .cm_rvalid   (cm_rvalid)
);
