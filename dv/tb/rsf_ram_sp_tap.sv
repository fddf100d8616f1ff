// Corrupts words of one single-port RAM model on testbench request

module rsf_ram_sp_tap #(
    parameter integer DEPTH = 512,
    parameter integer WIDTH = 64,
    parameter integer ADDR_W = 9
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] wdata
);
  import rsf_ram_tap_pkg::*;

  int ep;
  string key;
  string path;
  rsf_tap_req armed;
  int armed_addr;

  initial begin
    path = $sformatf("%m");
    ep = path_endpoint(path);
    key = shape_key(ep, DEPTH, WIDTH, 0);
    if (census.exists(key)) census[key]++;
    else census[key] = 1;
  end

  // Inputs are stable at the falling edge, so a word flipped here is what the next read returns
  always @(negedge clk) begin
    if (armed != null) begin
      rsf_ram_sp.mem_q[armed_addr] = rsf_ram_sp.mem_q[armed_addr] ^ armed.flip[WIDTH-1:0];
      armed.flip_time = $time;
      armed.done = 1;
      armed = null;
    end
    foreach (pending[i]) begin
      automatic rsf_tap_req req = pending[i];
      int src, dst, cls, pkt_no, len, cell_no, cells;
      if (req.done || req == armed || req.ep != ep || req.depth != DEPTH || req.width != WIDTH ||
          req.two_port)
        continue;
      if (req.mode == TAP_NEXT_READ && en && !we) begin
        rsf_ram_sp.mem_q[addr] = rsf_ram_sp.mem_q[addr] ^ req.flip[WIDTH-1:0];
        req.path = path;
        req.addr = addr;
        req.flip_time = $time;
        req.done = 1;
      end else if (req.mode == TAP_MIDDLE_CELL && en && we &&
                   decode_tag(TAP_MAX_WIDTH'(wdata), WIDTH, src, dst, cls, pkt_no, len, cell_no)) begin
        cells = (len + 63) / 64;
        if (cell_no > 0 && cell_no < cells - 1) begin
          req.path = path;
          req.addr = addr;
          req.src = src;
          req.dst = dst;
          req.cls = cls;
          req.pkt_no = pkt_no;
          req.cell_no = cell_no;
          req.cells = cells;
          armed = req;
          armed_addr = addr;
        end
      end
    end
  end
endmodule

bind rsf_ram_sp rsf_ram_sp_tap #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_tap (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata)
);
