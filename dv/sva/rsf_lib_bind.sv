// Checker binds for the primitive library
bind rsf_fifo rsf_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .wdata(wdata),
    .pop  (pop),
    .rdata(rdata),
    .full (full),
    .empty(empty),
    .count(count)
);

bind rsf_ram_2p rsf_ram_2p_sva #(
    .ADDR_W(ADDR_W)
) u_ram_2p_sva (
    .clk   (clk),
    .a_en  (a_en),
    .a_we  (a_we),
    .a_addr(a_addr),
    .b_en  (b_en),
    .b_we  (b_we),
    .b_addr(b_addr)
);

bind rsf_rr_arb rsf_rr_arb_sva #(
    .N    (N),
    .IDX_W(IDX_W)
) u_rr_arb_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (req),
    .grant    (grant),
    .grant_idx(grant_idx),
    .any      (any)
);
