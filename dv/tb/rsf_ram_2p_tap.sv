// Corrupts words of one two-port RAM model on testbench request

module rsf_ram_2p_tap #(
    parameter integer DEPTH = 2048,
    parameter integer WIDTH = 32,
    parameter integer ADDR_W = 11
) (
    input logic clk,
    input logic a_en,
    input logic a_we,
    input logic [ADDR_W-1:0] a_addr,
    input logic b_en,
    input logic b_we,
    input logic [ADDR_W-1:0] b_addr
);
  import rsf_ram_tap_pkg::*;

  int ep;
  string key;
  string path;

  initial begin
    path = $sformatf("%m");
    ep = path_endpoint(path);
    key = shape_key(ep, DEPTH, WIDTH, 1);
    if (census.exists(key)) census[key]++;
    else census[key] = 1;
  end

  // A read on either port takes the request; port a wins when both read
  always @(negedge clk) begin
    foreach (pending[i]) begin
      automatic rsf_tap_req req = pending[i];
      int target;
      if (req.done || req.ep != ep || req.depth != DEPTH || req.width != WIDTH || !req.two_port ||
          req.mode != TAP_NEXT_READ)
        continue;
      if (a_en && !a_we) target = a_addr;
      else if (b_en && !b_we) target = b_addr;
      else continue;
      rsf_ram_2p.mem_q[target] = rsf_ram_2p.mem_q[target] ^ req.flip[WIDTH-1:0];
      req.path = path;
      req.addr = target;
      req.flip_time = $time;
      req.done = 1;
    end
  end
endmodule

bind rsf_ram_2p rsf_ram_2p_tap #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_tap (
    .clk   (clk),
    .a_en  (a_en),
    .a_we  (a_we),
    .a_addr(a_addr),
    .b_en  (b_en),
    .b_we  (b_we),
    .b_addr(b_addr)
);
