// Formal harness of rsf_seqcmp_chk: modulo-4096 order on every pair and the
// vector test, which must pass on a healthy datapath and fail under lat
module seqcmp_order (
    input logic        clk,
    input logic        use_valid,
    input logic [11:0] a,
    input logic [11:0] b,
    input logic        tv_req,
    input logic        lat
);

  logic        rst_n;
  logic        started = 1'b0;
  logic [11:0] diff;
  logic        a_behind_b;
  logic        equal;
  logic        err;
  logic        tv_done;
  logic        ahead;
  logic        lat_seen;
  logic        lat_q;

  rsf_seqcmp_chk dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .lat       (lat),
      .use_valid (use_valid),
      .a         (a),
      .b         (b),
      .diff      (diff),
      .a_behind_b(a_behind_b),
      .equal     (equal),
      .tv_req    (tv_req),
      .err       (err),
      .tv_done   (tv_done)
  );

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // a is ahead of b when (a - b) mod 4096 lies in 1 to 2047
  assign ahead = (a > b && a - b <= 12'd2047) || (a < b && b - a >= 12'd2049);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lat_seen <= 1'b0;
      lat_q    <= 1'b0;
    end else begin
      lat_seen <= lat_seen || lat;
      lat_q    <= lat;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (use_valid) begin
        assert (13'(diff) == ((a >= b) ? 13'(a) - 13'(b) : 13'd4096 + 13'(a) - 13'(b)));
        assert (equal == (a == b));
        assert (ahead == (!a_behind_b && !equal));
      end
      assert (lat_seen || !err);
      assert (!(tv_done && lat_q) || err);
    end
  end

endmodule
