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
    .advance  (advance),
    .grant    (grant),
    .grant_idx(grant_idx),
    .any      (any)
);

bind rsf_seqcmp_chk rsf_seqcmp_chk_sva u_seqcmp_chk_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .lat       (lat),
    .use_valid (use_valid),
    .a         (a),
    .b         (b),
    .diff      (diff),
    .a_behind_b(a_behind_b),
    .equal     (equal),
    .err       (err),
    .tv_done   (tv_done)
);

bind rsf_secded_dec rsf_secded_sva u_secded_sva (
    .data      (data),
    .check     (check),
    .data_out  (data_out),
    .err_single(err_single),
    .err_double(err_double)
);
