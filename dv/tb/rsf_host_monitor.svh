// Host side of m_axis for one endpoint

class rsf_host_monitor;
  int ep;
  int ready_pct = 100;
  rsf_scoreboard sb;
  byte unsigned partial[64][$];
  bit tready;
  longint beats;

  function new(int endpoint, rsf_scoreboard board);
    ep = endpoint;
    sb = board;
  endfunction

  function void endpoint_reset();
    foreach (partial[s]) partial[s].delete();
    tready = 0;
  endfunction

  function void tick(bit tvalid, bit [RSF_AXIS_W-1:0] tdata, bit [RSF_AXIS_KEEP_W-1:0] tkeep,
                     bit tlast, bit [RSF_EP_W-1:0] tid, bit [RSF_CLASS_W-1:0] tdest,
                     bit [2:0] tuser, longint now);
    if (tvalid && tready) begin
      int stream = tid * RSF_NUM_CLASSES + tdest;
      beats++;
      for (int k = 0; k < RSF_AXIS_KEEP_W; k++)
      if (tkeep[k]) partial[stream].push_back(tdata[8*k+:8]);
      if (tlast) begin
        byte unsigned bytes[] = new[partial[stream].size()];
        foreach (partial[stream][i]) bytes[i] = partial[stream][i];
        partial[stream].delete();
        sb.delivered(ep, tid, tdest, tuser, bytes, now);
      end
    end
    tready = ready_pct >= 100 || $urandom_range(99) < ready_pct;
  endfunction
endclass
