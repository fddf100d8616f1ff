// Runts, giants, bad tkeep and bad destinations are dropped whole at ingress, each on its own counter

module tb_top_ing_bad_packets;
  import rsf_tb_pkg::*;

  localparam int SOURCE = 1;
  localparam int SOURCE_EP_COUNT = 5;
  localparam bit [15:0] SOURCE_PEER_EN = 16'hFFEF;
  localparam int DISABLED_PEER = 4;
  localparam int GOOD_PACKETS = 240;
  localparam int BAD_PACKETS = 180;
  localparam int MIN_PER_REASON = 20;

  // Kinds of bad packet, each meant for one counter, some failing later checks as well
  typedef enum int {
    RUNT,
    RUNT_ALSO_KEEP_DEST,
    GIANT,
    GIANT_ALSO_KEEP_DEST,
    KEEP_MIDDLE,
    KEEP_LAST_HOLE,
    KEEP_LAST_OFFSET,
    KEEP_ALSO_DEST,
    DEST_SELF,
    DEST_BEYOND_COUNT,
    DEST_DISABLED,
    NUM_KINDS
  } bad_kind_e;

  int intended[RSF_NUM_DROPS];

  function automatic int valid_dest();
    int dst;
    do dst = $urandom_range(TB_NUM_EP - 1); while (dst == SOURCE);
    return dst;
  endfunction

  // Keep of a last beat with a hole below its top byte
  function automatic bit [15:0] holed_keep(int bytes);
    bit [15:0] keep = 16'((1 << bytes) - 1);
    int hole = $urandom_range(bytes - 2);
    keep[hole] = 1'b0;
    return keep;
  endfunction

  function automatic rsf_packet make_bad(bad_kind_e kind);
    rsf_packet p;
    int dst = valid_dest();
    int len;
    int cls = $urandom_range(RSF_NUM_CLASSES - 1);
    int reason;
    case (kind)
      RUNT: len = $urandom_range(1) ? RSF_MIN_PKT_BYTES - 1 : $urandom_range(RSF_MIN_PKT_BYTES - 1, 17);
      RUNT_ALSO_KEEP_DEST: begin
        len = $urandom_range(RSF_MIN_PKT_BYTES - 1, 33);
        dst = $urandom_range(15, SOURCE_EP_COUNT);
      end
      GIANT: len = $urandom_range(1) ? RSF_MAX_PKT_BYTES + 1 : $urandom_range(4096, RSF_MAX_PKT_BYTES + 2);
      GIANT_ALSO_KEEP_DEST: begin
        len = $urandom_range(3000, 2100);
        dst = SOURCE;
      end
      KEEP_MIDDLE, KEEP_LAST_OFFSET: len = $urandom_range(1500, 100);
      KEEP_LAST_HOLE: do len = $urandom_range(1500, 100); while (len % RSF_AXIS_KEEP_W == 1);
      KEEP_ALSO_DEST: begin
        len = $urandom_range(1500, 100);
        dst = DISABLED_PEER;
      end
      DEST_SELF: begin
        len = $urandom_range(1500, RSF_MIN_PKT_BYTES);
        dst = SOURCE;
      end
      DEST_BEYOND_COUNT: begin
        len = $urandom_range(1500, RSF_MIN_PKT_BYTES);
        dst = $urandom_range(15, SOURCE_EP_COUNT);
      end
      default: begin
        len = $urandom_range(1500, RSF_MIN_PKT_BYTES);
        dst = DISABLED_PEER;
      end
    endcase
    p = tb_top.h.model.new_packet(SOURCE, dst, cls, len);

    // Bad keeps stay within one beat, so both ways of measuring the length agree on the verdict
    case (kind)
      RUNT_ALSO_KEEP_DEST: p.keep_override[0] = 16'h7FFF;
      GIANT_ALSO_KEEP_DEST: p.keep_override[p.num_beats()/2] = 16'hFFFE;
      KEEP_MIDDLE, KEEP_ALSO_DEST: p.keep_override[$urandom_range(p.num_beats() - 2)] = 16'hFF7F;
      KEEP_LAST_HOLE:
      p.keep_override[p.num_beats() - 1] =
          holed_keep(len % RSF_AXIS_KEEP_W == 0 ? RSF_AXIS_KEEP_W : len % RSF_AXIS_KEEP_W);
      KEEP_LAST_OFFSET: p.keep_override[p.num_beats() - 1] = 16'hFFF0;
      default: ;
    endcase
    reason = tb_top.h.model.ingress_verdict(p);
    if (reason < 0 || reason >= RSF_ING_NDROP)
      tb_top.h.sb.error($sformatf("bad packet of kind %s passes the model's checks", kind.name()));
    else intended[reason]++;
    return p;
  endfunction

  initial if (tb_top.h.selected("top_ing_bad_packets")) begin
    longint boundary;
    bit [31:0] value;
    rsf_packet p;
    int good_left;
    int bad_left;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 600_000;
    good_left = GOOD_PACKETS;
    bad_left = BAD_PACKETS;
    tb_top.h.bring_up();

    // The source counts one endpoint more, whose peer bit is clear, so every destination rule can fail alone
    tb_top.h.write_reg(SOURCE, RSF_REG_PEER_EN, SOURCE_PEER_EN);
    tb_top.h.commit_all(16'h1 << SOURCE, RSF_REG_EP_COUNT, SOURCE_EP_COUNT, RSF_REG_ACT_EP_COUNT,
                        boundary);
    for (int e = 0; e < TB_NUM_EP; e++) begin
      tb_top.h.model.ing_ep_count[e] = e == SOURCE ? SOURCE_EP_COUNT : tb_top.h.cfg.num_ep;
      tb_top.h.model.ing_peer_en[e]  = e == SOURCE ? SOURCE_PEER_EN : (1 << tb_top.h.cfg.num_ep) - 1;
    end
    tb_top.h.model.ing_checks = 1;

    // Good packets at both length limits go through
    for (int n = 0; n < 4; n++) begin
      void'(tb_top.h.drv[SOURCE].send(valid_dest(), n, RSF_MIN_PKT_BYTES));
      void'(tb_top.h.drv[SOURCE].send(valid_dest(), n, RSF_MAX_PKT_BYTES));
    end

    // Bad packets among good ones from the source, and good traffic everywhere else
    while (good_left + bad_left > 0) begin
      if ($urandom_range(good_left + bad_left - 1) < bad_left) begin
        p = make_bad(bad_kind_e'(bad_left % NUM_KINDS));
        tb_top.h.drv[SOURCE].queue.push_back(p);
        bad_left--;
      end else begin
        void'(tb_top.h.drv[SOURCE].send(valid_dest(), $urandom_range(RSF_NUM_CLASSES - 1),
                                        $urandom_range(1500, RSF_MIN_PKT_BYTES)));
        good_left--;
      end
    end
    for (int e = 0; e < TB_NUM_EP; e++)
    if (e != SOURCE) tb_top.h.queue_random(e, 60, RSF_MIN_PKT_BYTES, 1500, 16'hF, 4'hF);

    tb_top.h.wait_quiescent(400_000, 2 * tb_top.h.cfg.refresh + 512);
    tb_top.h.final_checks(1, 1);

    // Each ingress counter must have been exercised, not only matched at zero
    for (int r = RSF_DROP_ING_RUNT; r <= RSF_DROP_ING_DEST; r++) begin
      tb_top.h.read_reg(SOURCE, RSF_REG_DROP_BASE + 16'(4 * r), value);
      $display("ep%0d: ingress drop counter %0d reads %0d, model %0d", SOURCE, r, value,
               tb_top.h.model.exp_drop[SOURCE][r]);
      if (intended[r] < MIN_PER_REASON)
        tb_top.h.sb.error($sformatf("only %0d bad packets aimed at drop counter %0d", intended[r], r));
    end
    if (tb_top.h.model.ing_refused != BAD_PACKETS)
      tb_top.h.sb.error($sformatf("the model refused %0d packets, %0d bad ones were sent",
                                  tb_top.h.model.ing_refused, BAD_PACKETS));
    if (tb_top.h.drv[SOURCE].sent_packets != GOOD_PACKETS + BAD_PACKETS + 8)
      tb_top.h.sb.error($sformatf("ep%0d took %0d packets from its host, %0d were offered", SOURCE,
                                  tb_top.h.drv[SOURCE].sent_packets, GOOD_PACKETS + BAD_PACKETS + 8));
    for (int q = 0; q < TB_NUM_PLANES; q++)
    if (tb_top.h.plane[q].misrouted_data != 0)
      tb_top.h.sb.error($sformatf("plane %0d: %0d data cells for endpoints that do not exist", q,
                                  tb_top.h.plane[q].misrouted_data));
    tb_top.h.finish("top_ing_bad_packets");
  end
endmodule
