bind dm_rec_mux dm_rec_mux_checker #(
    .SOURCES(SOURCES)
) u_rec_mux_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .s_ready    (s_ready),
    .s_data     (s_data),
    .s_last     (s_last),
    .m_valid    (m_valid),
    .m_ready    (m_ready),
    .m_data     (m_data),
    .m_last     (m_last),
    .buffer_room(buffer_room)
);
