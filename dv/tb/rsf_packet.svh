// Host packet with a signature at the start of every cell_no

class rsf_packet;
  localparam int TAG_BYTES = 16;
  localparam bit [7:0] TAG_MAGIC = 8'hA5;
  localparam bit [7:0] TAG_END = 8'h5A;

  int src;
  int dst;
  int cls;
  int pkt_no;
  int len;
  bit [31:0] checksum;
  byte unsigned data[];

  // A test may give a beat its own tkeep
  bit [RSF_AXIS_KEEP_W-1:0] keep_override[int];

  // Scoreboard bookkeeping
  longint accept_time;
  longint deliver_time;
  bit may_lose;
  bit must_lose;
  string loss_reason;
  int cells_lost;
  bit sop_lost;
  bit eop_lost;

  function new(int source, int destination, int class_id, int number, int length);
    src = source;
    dst = destination;
    cls = class_id;
    pkt_no = number;
    len = length;
    data = new[len];
    for (int i = 0; i < len; i++) data[i] = $urandom;
    checksum = body_checksum(data);
    for (int cell_no = 0; cell_no * RSF_CELL_BYTES < len; cell_no++) begin
      byte unsigned tag[TAG_BYTES];
      make_tag(cell_no, tag);
      for (int k = 0; k < TAG_BYTES; k++)
      if (cell_no * RSF_CELL_BYTES + k < len) data[cell_no*RSF_CELL_BYTES+k] = tag[k];
    end
  endfunction

  function int num_cells();
    return (len + RSF_CELL_BYTES - 1) / RSF_CELL_BYTES;
  endfunction

  function int num_beats();
    return (len + RSF_AXIS_KEEP_W - 1) / RSF_AXIS_KEEP_W;
  endfunction

  function bit [RSF_AXIS_KEEP_W-1:0] beat_keep(int beat);
    bit [RSF_AXIS_KEEP_W-1:0] keep = '0;
    if (keep_override.exists(beat)) return keep_override[beat];
    for (int k = 0; k < RSF_AXIS_KEEP_W; k++) if (beat * RSF_AXIS_KEEP_W + k < len) keep[k] = 1;
    return keep;
  endfunction

  function void make_tag(int cell_no, output byte unsigned tag[TAG_BYTES]);
    tag[0] = TAG_MAGIC;
    tag[1] = src;
    tag[2] = dst;
    tag[3] = cls;
    for (int k = 0; k < 4; k++) tag[4+k] = pkt_no >> (8 * k);
    tag[8]  = len;
    tag[9]  = len >> 8;
    tag[10] = cell_no;
    tag[11] = TAG_END;
    for (int k = 0; k < 4; k++) tag[12+k] = checksum >> (8 * k);
  endfunction

  // FNV-1a over every byte outside the tags
  static function bit [31:0] body_checksum(const ref byte unsigned bytes[]);
    bit [31:0] hash = 32'h811C_9DC5;
    for (int i = 0; i < bytes.size(); i++) begin
      if (i % RSF_CELL_BYTES >= TAG_BYTES) hash = (hash ^ bytes[i]) * 32'h0100_0193;
    end
    return hash;
  endfunction
endclass

// Reads the signature of one 64-byte cell; returns 0 if there is none
function automatic bit rsf_parse_tag(bit [RSF_CELL_BITS-1:0] payload, output int src,
                                     output int dst, output int cls, output int pkt_no,
                                     output int len, output int cell_no);
  byte unsigned b[rsf_packet::TAG_BYTES];
  for (int k = 0; k < rsf_packet::TAG_BYTES; k++) b[k] = payload[8*k+:8];
  src = b[1];
  dst = b[2];
  cls = b[3];
  pkt_no = {b[7], b[6], b[5], b[4]};
  len = {b[9], b[8]};
  cell_no = b[10];
  return b[0] == rsf_packet::TAG_MAGIC && b[11] == rsf_packet::TAG_END;
endfunction

// Checks a delivered byte stream against its own signature, returns "" when good
function automatic string rsf_check_packet(const ref byte unsigned bytes[], output int src,
                                           output int dst, output int cls, output int pkt_no);
  byte unsigned tag[rsf_packet::TAG_BYTES];
  int len;
  bit [31:0] checksum;
  src = -1;
  dst = -1;
  cls = -1;
  pkt_no = -1;
  if (bytes.size() < rsf_packet::TAG_BYTES) return $sformatf("runt of %0d bytes", bytes.size());
  if (bytes[0] != rsf_packet::TAG_MAGIC || bytes[11] != rsf_packet::TAG_END)
    return "no signature in the first cell";
  src = bytes[1];
  dst = bytes[2];
  cls = bytes[3];
  pkt_no = {bytes[7], bytes[6], bytes[5], bytes[4]};
  len = {bytes[9], bytes[8]};
  checksum = {bytes[15], bytes[14], bytes[13], bytes[12]};
  if (len != bytes.size()) return $sformatf("length %0d, signature says %0d", bytes.size(), len);
  for (int cell_no = 0; cell_no * RSF_CELL_BYTES < len; cell_no++) begin
    for (int k = 0; k < rsf_packet::TAG_BYTES && cell_no * RSF_CELL_BYTES + k < len; k++) begin
      byte unsigned expected;
      case (k)
        0: expected = rsf_packet::TAG_MAGIC;
        1: expected = src;
        2: expected = dst;
        3: expected = cls;
        4, 5, 6, 7: expected = pkt_no >> (8 * (k - 4));
        8: expected = len;
        9: expected = len >> 8;
        10: expected = cell_no;
        11: expected = rsf_packet::TAG_END;
        default: expected = checksum >> (8 * (k - 12));
      endcase
      if (bytes[cell_no*RSF_CELL_BYTES+k] != expected)
        return $sformatf(
            "cell %0d carries a foreign signature (byte %0d is %02x, expected %02x)",
            cell_no,
            k,
            bytes[cell_no*RSF_CELL_BYTES+k],
            expected
        );
    end
  end
  if (rsf_packet::body_checksum(bytes) != checksum) return "payload checksum mismatch";
  return "";
endfunction
