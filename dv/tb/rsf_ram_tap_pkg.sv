// Requests from the testbench to corrupt a word inside one RAM wrapper model
package rsf_ram_tap_pkg;

  localparam int TAP_MAX_WIDTH = 576;
  localparam int TAP_TAG_BYTES = 16;

  typedef enum int {
    TAP_NEXT_READ,
    TAP_MIDDLE_CELL
  } rsf_tap_mode_e;

  class rsf_tap_req;
    int ep;
    int depth;
    int width;
    bit two_port;
    rsf_tap_mode_e mode;
    bit [TAP_MAX_WIDTH-1:0] flip;

    // Filled in by the tap that takes the request
    bit done;
    string path;
    int addr;
    longint flip_time;
    int src = -1;
    int dst = -1;
    int cls = -1;
    int pkt_no = -1;
    int cell_no = -1;
    int cells = -1;
  endclass

  rsf_tap_req pending[$];

  // Taps per endpoint and shape, so that an ambiguous target is refused
  int census[string];

  function automatic string shape_key(int ep, int depth, int width, bit two_port);
    return $sformatf("%0d:%0dx%0d:%0d", ep, depth, width, two_port);
  endfunction

  // Endpoint index from an instance path below g_ep[n]
  function automatic int path_endpoint(string path);
    for (int n = 0; n + 5 < path.len(); n++)
    if (path.substr(n, n + 4) == "g_ep[") return path.substr(n + 5, path.len() - 1).atoi();
    return -1;
  endfunction

  // Cell signature of the host packets, in plain byte order or with 64 data bits per 72-bit lane
  function automatic bit decode_tag(bit [TAP_MAX_WIDTH-1:0] word, int width, output int src,
                                    output int dst, output int cls, output int pkt_no,
                                    output int len, output int cell_no);
    byte unsigned tag[TAP_TAG_BYTES];
    for (int layout = 0; layout < 2; layout++) begin
      if (width < 512) return 0;
      for (int k = 0; k < TAP_TAG_BYTES; k++)
      tag[k] = layout == 0 ? word[8*k+:8] : word[72*(k/8)+8*(k%8)+:8];
      if (tag[0] == 8'hA5 && tag[11] == 8'h5A) begin
        src = tag[1];
        dst = tag[2];
        cls = tag[3];
        pkt_no = {tag[7], tag[6], tag[5], tag[4]};
        len = {tag[9], tag[8]};
        cell_no = tag[10];
        return 1;
      end
    end
    return 0;
  endfunction

endpackage
