bind dm_dma dm_dma_checker u_dma_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_bid    (m_axi_bid)
);

bind dm_dma_queue dm_dma_queue_checker #(
    .DEPTH       (DEPTH),
    .RECORD_BEATS(RECORD_BEATS),
    .HOLD        (HOLD),
    .COUNT_W     (COUNT_W)
) u_queue_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .read_phase    (read_phase),
    .s_valid       (s_valid),
    .s_ready       (s_ready),
    .s_last        (s_last),
    .in_record_reg (in_record_reg),
    .used_reg      (used_reg),
    .records_reg   (records_reg),
    .pend_valid_reg(pend_valid_reg),
    .pair_done     (pair_done),
    .write_now     (write_now),
    .take          (take),
    .skip          (skip),
    .read          (read),
    .drop          (drop)
);

bind dm_dma_ring dm_dma_ring_checker u_ring_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .ring_size   (ring_size),
    .ring_cons   (ring_cons),
    .alloc       (alloc),
    .publish     (publish),
    .alloc_reg   (alloc_reg),
    .prod_reg    (prod_reg),
    .inflight_reg(inflight_reg),
    .ring_enable (ring_enable),
    .halted_reg  (halted_reg),
    .can_alloc   (can_alloc),
    .alloc_drop  (alloc_drop),
    .queue_drop  (queue_drop),
    .fail_now    (fail_now),
    .lost        (lost),
    .drop_flag   (drop_flag),
    .drops_reg   (drops_reg)
);
