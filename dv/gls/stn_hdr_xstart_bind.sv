// The HG stream's tready is s_axis_tready in the testbench.
bind tb_hdr_top stn_xstart_chk #(
    .COUNT(9),
    .NAMES({"s_hg_axis_tready s_lg_axis_tready m_axis_tvalid m_axis_tuser m_axis_tlast pready ",
            "pslverr irq_frame_done irq_error"})
) u_xstart_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .controls({irq_error, irq_frame_done, pslverr, pready, m_axis_tlast, m_axis_tuser,
               m_axis_tvalid, s_lg_axis_tready, s_axis_tready})
);
