bind tb_top stn_xstart_chk #(
    .COUNT(14),
    .NAMES({"s_axis_tready m_axis_tvalid m_axis_tuser m_axis_tlast pready pslverr m_axi_arvalid ",
            "m_axi_rready m_axi_awvalid m_axi_wvalid m_axi_wlast m_axi_bready irq_frame_done irq_error"})
) u_xstart_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .controls({irq_error, irq_frame_done, m_axi_bready, m_axi_wlast, m_axi_wvalid, m_axi_awvalid,
               m_axi_rready, m_axi_arvalid, pslverr, pready, m_axis_tlast, m_axis_tuser,
               m_axis_tvalid, s_axis_tready})
);
