// Control payload, one lane per class and the endpoint lane
class crd_msg;
  bit req_valid [RSF_NUM_CLASSES];
  bit req_sync  [RSF_NUM_CLASSES];
  int req_epoch  [RSF_NUM_CLASSES];
  int req_backlog[RSF_NUM_CLASSES];
  int req_next   [RSF_NUM_CLASSES];
  int req_end    [RSF_NUM_CLASSES];
  bit gnt_valid [RSF_NUM_CLASSES];
  bit gnt_resync[RSF_NUM_CLASSES];
  int gnt_epoch  [RSF_NUM_CLASSES];
  int gnt_limit  [RSF_NUM_CLASSES];
  bit restart;
  int rx_mask;
  int tx_mask;
  int mask_epoch;
  int echo_epoch;
  bit echo_valid;

  function new();
    restart = 0;
    rx_mask = 15;
    tx_mask = 15;
    mask_epoch = 0;
    echo_epoch = 0;
    echo_valid = 0;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      req_valid[c] = 0;
      req_sync[c] = 0;
      req_epoch[c] = 0;
      req_backlog[c] = 0;
      req_next[c] = 0;
      req_end[c] = 0;
      gnt_valid[c] = 0;
      gnt_resync[c] = 0;
      gnt_epoch[c] = 0;
      gnt_limit[c] = 0;
    end
  endfunction

  function bit has_content();
    for (int c = 0; c < RSF_NUM_CLASSES; c++) if (req_valid[c] || gnt_valid[c]) return 1;
    return 0;
  endfunction

  function logic [RSF_CTL_BODY_W-1:0] pack();
    logic [RSF_CTL_BODY_W-1:0] p = '0;
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      int base = RSF_CTL_LANE_W * c;
      p[base+RSF_CTL_REQ_VALID] = req_valid[c];
      p[base+RSF_CTL_REQ_SYNC] = req_sync[c];
      p[base+RSF_CTL_REQ_EPOCH_LO+:RSF_EPOCH_W] = RSF_EPOCH_W'(req_epoch[c]);
      p[base+RSF_CTL_REQ_BACKLOG_LO+:RSF_BACKLOG_W] = RSF_BACKLOG_W'(req_backlog[c]);
      p[base+RSF_CTL_REQ_NEXT_LO+:RSF_SEQ_W] = RSF_SEQ_W'(req_next[c]);
      p[base+RSF_CTL_REQ_END_LO+:RSF_SEQ_W] = RSF_SEQ_W'(req_end[c]);
      p[base+RSF_CTL_GNT_VALID] = gnt_valid[c];
      p[base+RSF_CTL_GNT_RESYNC] = gnt_resync[c];
      p[base+RSF_CTL_GNT_EPOCH_LO+:RSF_EPOCH_W] = RSF_EPOCH_W'(gnt_epoch[c]);
      p[base+RSF_CTL_GNT_LIMIT_LO+:RSF_SEQ_W] = RSF_SEQ_W'(gnt_limit[c]);
    end
    p[RSF_CTL_RESTART] = restart;
    p[RSF_CTL_RXMASK_LO+:RSF_NUM_PLANES] = RSF_NUM_PLANES'(rx_mask);
    p[RSF_CTL_TXMASK_LO+:RSF_NUM_PLANES] = RSF_NUM_PLANES'(tx_mask);
    p[RSF_CTL_MASK_EPOCH_LO+:RSF_EPOCH_W] = RSF_EPOCH_W'(mask_epoch);
    p[RSF_CTL_ECHO_EPOCH_LO+:RSF_EPOCH_W] = RSF_EPOCH_W'(echo_epoch);
    p[RSF_CTL_ECHO_VALID] = echo_valid;
    return p;
  endfunction

  function void unpack(logic [RSF_CTL_BODY_W-1:0] p);
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      int base = RSF_CTL_LANE_W * c;
      req_valid[c] = p[base+RSF_CTL_REQ_VALID];
      req_sync[c] = p[base+RSF_CTL_REQ_SYNC];
      req_epoch[c] = int'(p[base+RSF_CTL_REQ_EPOCH_LO+:RSF_EPOCH_W]);
      req_backlog[c] = int'(p[base+RSF_CTL_REQ_BACKLOG_LO+:RSF_BACKLOG_W]);
      req_next[c] = int'(p[base+RSF_CTL_REQ_NEXT_LO+:RSF_SEQ_W]);
      req_end[c] = int'(p[base+RSF_CTL_REQ_END_LO+:RSF_SEQ_W]);
      gnt_valid[c] = p[base+RSF_CTL_GNT_VALID];
      gnt_resync[c] = p[base+RSF_CTL_GNT_RESYNC];
      gnt_epoch[c] = int'(p[base+RSF_CTL_GNT_EPOCH_LO+:RSF_EPOCH_W]);
      gnt_limit[c] = int'(p[base+RSF_CTL_GNT_LIMIT_LO+:RSF_SEQ_W]);
    end
    restart = p[RSF_CTL_RESTART];
    rx_mask = int'(p[RSF_CTL_RXMASK_LO+:RSF_NUM_PLANES]);
    tx_mask = int'(p[RSF_CTL_TXMASK_LO+:RSF_NUM_PLANES]);
    mask_epoch = int'(p[RSF_CTL_MASK_EPOCH_LO+:RSF_EPOCH_W]);
    echo_epoch = int'(p[RSF_CTL_ECHO_EPOCH_LO+:RSF_EPOCH_W]);
    echo_valid = p[RSF_CTL_ECHO_VALID];
  endfunction
endclass

// Control cell in flight between the unit and one peer
class crd_flight;
  int due;
  int peer;
  int seq;
  logic [RSF_CTL_BODY_W-1:0] payload;
endclass
