// Host side of s_axis for one endpoint

class rsf_host_driver;
  int ep;
  int gap_pct = 0;
  rsf_ref_model model;
  rsf_packet queue[$];
  rsf_packet current;
  int beat;
  longint sent_packets;

  bit [RSF_AXIS_W-1:0] tdata;
  bit [RSF_AXIS_KEEP_W-1:0] tkeep;
  bit tlast;
  bit [RSF_EP_W-1:0] tdest;
  bit [RSF_CLASS_W-1:0] tuser;
  bit tvalid;

  function new(int endpoint, rsf_ref_model predictor);
    ep = endpoint;
    model = predictor;
  endfunction

  function rsf_packet send(int dst, int cls, int len);
    rsf_packet p = model.new_packet(ep, dst, cls, len);
    queue.push_back(p);
    return p;
  endfunction

  function bit idle();
    return current == null && queue.size() == 0;
  endfunction

  // The packet on the port is lost with the endpoint's reset
  function void endpoint_reset();
    if (current != null) model.aborted(current);
    current = null;
    tvalid  = 0;
  endfunction

  // Called at every clock edge with the sampled tready
  function void tick(bit tready, longint now);
    if (tvalid && tready) begin
      if (tlast) begin
        model.accepted(current, now);
        sent_packets++;
        current = null;
      end else beat++;
      tvalid = 0;
    end
    if (tvalid) return;

    if (current == null && queue.size() > 0) begin
      current = queue.pop_front();
      beat = 0;
    end
    if (current == null || (gap_pct > 0 && $urandom_range(99) < gap_pct)) return;

    tvalid = 1;
    tdest  = current.dst;
    tuser  = current.cls;
    tdata  = 0;
    tkeep  = current.beat_keep(beat);
    for (int k = 0; k < RSF_AXIS_KEEP_W; k++) begin
      int index = beat * RSF_AXIS_KEEP_W + k;
      if (index < current.len) tdata[8*k+:8] = current.data[index];
    end
    tlast = (beat + 1) * RSF_AXIS_KEEP_W >= current.len;
  endfunction
endclass
