bind tb_dm_top stn_xstart_chk #(
    .COUNT(8),
    .NAMES("s_axis_tready m_axis_tvalid m_axis_tuser m_axis_tlast pready pslverr irq_frame_done irq_error")
) u_xstart_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .controls({irq_error, irq_frame_done, pslverr, pready, m_axis_tlast, m_axis_tuser,
               m_axis_tvalid, s_axis_tready})
);
