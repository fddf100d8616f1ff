// Port checkers on every endpoint
bind rsf_top rsf_axis_sva #(
    .ID_W(1),
    .DEST_W(4),
    .USER_W(2),
    .DUT_IS_SOURCE(0),
    .CHECK_TUSER(0)
) u_s_axis_sva (
    .clk(clk),
    .rst_n(rst_n),
    .kill(1'b0),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready),
    .tdata(s_axis_tdata),
    .tkeep(s_axis_tkeep),
    .tlast(s_axis_tlast),
    .tid(1'b0),
    .tdest(s_axis_tdest),
    .tuser(s_axis_tuser)
);

bind rsf_top rsf_axis_sva #(
    .ID_W(4),
    .DEST_W(2),
    .USER_W(3),
    .DUT_IS_SOURCE(1),
    .CHECK_TUSER(1)
) u_m_axis_sva (
    .clk(clk),
    .rst_n(rst_n),
    .kill(sm_kill),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tdata(m_axis_tdata),
    .tkeep(m_axis_tkeep),
    .tlast(m_axis_tlast),
    .tid(m_axis_tid),
    .tdest(m_axis_tdest),
    .tuser(m_axis_tuser)
);

bind rsf_top rsf_apb_sva u_apb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pprot(pprot),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq)
);
