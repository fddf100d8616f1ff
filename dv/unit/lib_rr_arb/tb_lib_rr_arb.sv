// Unit test of rsf_rr_arb at 5 and 64 requesters
module tb_lib_rr_arb;

  `include "lib_tb_check.svh"

  localparam int CYCLES = 20000;

  logic        clk;
  logic        rst_n;
  logic        lat;
  logic [ 4:0] small_req;
  logic        small_advance;
  logic [ 4:0] small_grant;
  logic [ 2:0] small_idx;
  logic        small_any;
  logic        small_err;
  logic [63:0] wide_req;
  logic        wide_advance;
  logic [63:0] wide_grant;
  logic [ 5:0] wide_idx;
  logic        wide_any;
  logic        wide_err;
  int          small_last;
  int          wide_last;
  int          small_count   [5];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rsf_rr_arb #(
      .N    (5),
      .IDX_W(3)
  ) dut_small (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (lat),
      .req      (small_req),
      .advance  (small_advance),
      .grant    (small_grant),
      .grant_idx(small_idx),
      .any      (small_any),
      .err      (small_err)
  );

  rsf_rr_arb #(
      .N    (64),
      .IDX_W(6)
  ) dut_wide (
      .clk      (clk),
      .rst_n    (rst_n),
      .lat      (1'b0),
      .req      (wide_req),
      .advance  (wide_advance),
      .grant    (wide_grant),
      .grant_idx(wide_idx),
      .any      (wide_any),
      .err      (wide_err)
  );

  // first request after the last advanced index, wrapping
  function automatic int pick(logic [63:0] req, int n, int last);
    for (int step = 1; step <= n; step++) begin
      int candidate;
      candidate = (last + step) % n;
      if (req[candidate]) return candidate;
    end
    return -1;
  endfunction

  task automatic check_grant(logic [63:0] req, logic [63:0] grant, int idx, logic any, int n,
                             int last, string name);
    int expect_index;
    expect_index = pick(req, n, last);
    if (any !== (expect_index >= 0)) fail({name, " any"});
    if (expect_index < 0) begin
      if (grant !== '0) fail({name, " grant without request"});
    end else begin
      if (grant !== (64'd1 << expect_index))
        fail($sformatf("%s grant %h, expected index %0d", name, grant, expect_index));
      if (idx != expect_index)
        fail($sformatf("%s index %0d, expected %0d", name, idx, expect_index));
    end
  endtask

  initial begin
    rst_n = 1'b0;
    lat = 1'b0;
    small_req = '0;
    small_advance = 1'b0;
    wide_req = '0;
    wide_advance = 1'b0;
    small_last = 4;
    wide_last = 63;
    for (int i = 0; i < 5; i++) small_count[i] = 0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      small_req = (cycle < CYCLES / 2) ? 5'b11111 : 5'($urandom);
      small_advance = $urandom_range(0, 3) != 0;
      wide_req = {$urandom, $urandom};
      if (cycle % 4 == 1) wide_req = 64'd1 << $urandom_range(0, 63);
      if (cycle % 4 == 2) wide_req = wide_req & {$urandom, $urandom} & {$urandom, $urandom};
      wide_advance = $urandom_range(0, 3) != 0;
      #1;
      check_grant(64'(small_req), 64'(small_grant), small_idx, small_any, 5, small_last, "small");
      check_grant(wide_req, wide_grant, wide_idx, wide_any, 64, wide_last, "wide");
      if (small_err !== 1'b0 || wide_err !== 1'b0) fail("unexpected err");
      @(posedge clk);
      if (small_advance && small_req != 0) begin
        small_last = pick(64'(small_req), 5, small_last);
        if (cycle < CYCLES / 2) small_count[small_last]++;
      end
      if (wide_advance && wide_req != 0) wide_last = pick(wide_req, 64, wide_last);
    end

    // fairness with every requester active
    for (int i = 0; i < 5; i++)
    if (small_count[i] < small_count[0] - 1 || small_count[i] > small_count[0] + 1)
      fail($sformatf(
           "requester %0d served %0d times, requester 0 %0d", i, small_count[i], small_count[0]));

    // latent fault on the pointer write
    @(negedge clk);
    small_req = 5'b00100;
    small_advance = 1'b1;
    lat = 1'b1;
    @(negedge clk);
    small_advance = 1'b0;
    lat = 1'b0;
    if (small_err !== 1'b1) fail("latent write not flagged");

    // reset restarts priority at requester 0
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    small_req = 5'b10001;
    #1;
    if (small_grant !== 5'b00001 || small_err !== 1'b0) fail("priority after reset");

    finish_test();
  end

  initial begin
    repeat (CYCLES + 100) @(posedge clk);
    $fatal(1, "watchdog timeout");
  end

endmodule
