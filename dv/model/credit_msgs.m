-- Credit loop of one flow, message level

-- WIN must stay below SEQ_HALF, or a fresh grant looks like a stale one, and
-- must be at least MAX_PKT + UNIT - 1, or a completion grant never fits.
const
  SEQ_MOD: 8;
  SEQ_HALF: 4;
  WIN: 2;
  UNIT: 1;
  MAX_PKT: 2;
  EPOCH_MOD: 2;
  CSEQ_MOD: 6;
  CSEQ_HALF: 3;
  NET_CAP: 2;

  -- A message can be overtaken by at most AGE - 1 later messages of its kind
  -- from the same sender. The real counters never wrap inside that depth, so
  -- these stay below half their modulus.
  DATA_AGE: 2;
  CTL_AGE: 2;

  -- Session ghosts are kept relative to the source's own session and saturate
  -- here, so 2 means "two or more sessions back".
  OLDEST: 2;

type
  Seq: 0..SEQ_MOD-1;
  Offset: 0..WIN-1;
  Epoch: 0..EPOCH_MOD-1;
  CSeq: 0..CSEQ_MOD-1;
  Session: 0..OLDEST;
  Len: 0..MAX_PKT;
  Backlog: 0..2*MAX_PKT;
  Kind: enum {DATA, REQ, GNT, ANN};

  Msg: record
    kind: Kind;
    seq: Seq;
    cseq: CSeq;
    sync: boolean;
    epoch: Epoch;
    pkt_end: Seq;
    backlog: Backlog;
    pre: boolean;
    session: Session;
  end;

  FwdSlot: scalarset(NET_CAP);
  BwdSlot: scalarset(NET_CAP);

  Source: record
    quiet: boolean;
    announced: boolean;
    serving: boolean;
    synced: boolean;
    epoch: Epoch;
    next: Seq;
    limit: Seq;
    remain: Len;
    head: Len;
    cseq: CSeq;
    track_valid: boolean;
    track: CSeq;
  end;

  -- held[k] is the cell expected + k
  Dest: record
    quiet: boolean;
    announced: boolean;
    synced: boolean;
    epoch: Epoch;
    limit: Seq;
    expected: Seq;
    freed: Seq;
    src_next: Seq;
    pkt_end: Seq;
    backlog: Backlog;
    held: array [Offset] of boolean;
    resync: boolean;
    resync_epoch: Epoch;
    kept: boolean;
    cseq: CSeq;
    track_valid: boolean;
    track: CSeq;
  end;

var
  src: Source;
  dst: Dest;
  fwd: array [FwdSlot] of Msg;
  bwd: array [BwdSlot] of Msg;

  -- ghosts
  applied: Session;
  calm: boolean;
  src_heard: boolean;
  dst_heard: boolean;

-- modular helpers

function sdist(a: Seq; b: Seq): Seq;
begin
  return (b + SEQ_MOD - a) % SEQ_MOD;
end;

function sadd(a: Seq; n: 0..SEQ_MOD): Seq;
begin
  return (a + n) % SEQ_MOD;
end;

function ahead(a: Seq; b: Seq): boolean;
begin
  return sdist(b, a) >= 1 & sdist(b, a) < SEQ_HALF;
end;

function cnewer(n: CSeq; o: CSeq): boolean;
var d: CSeq;
begin
  d := (n + CSEQ_MOD - o) % CSEQ_MOD;
  return d >= 1 & d < CSEQ_HALF;
end;

function older(s: Session): Session;
begin
  if s = OLDEST then return OLDEST; endif;
  return s + 1;
end;

-- network

function fwd_free(): boolean;
begin
  for i: FwdSlot do
    if isundefined(fwd[i].kind) then return true; endif;
  endfor;
  return false;
end;

function bwd_free(): boolean;
begin
  for i: BwdSlot do
    if isundefined(bwd[i].kind) then return true; endif;
  endfor;
  return false;
end;

procedure fwd_put(m: Msg);
var done: boolean;
begin
  done := false;
  for i: FwdSlot do
    if !done & isundefined(fwd[i].kind) then
      fwd[i] := m;
      fwd[i].pre := !src_heard;
      done := true;
    endif;
  endfor;
  assert done "forward plane full";
end;

procedure bwd_put(m: Msg);
var done: boolean;
begin
  done := false;
  for i: BwdSlot do
    if !done & isundefined(bwd[i].kind) then
      bwd[i] := m;
      bwd[i].pre := !dst_heard;
      done := true;
    endif;
  endfor;
  assert done "backward plane full";
end;

function fwd_has_ann(): boolean;
begin
  for i: FwdSlot do
    if !isundefined(fwd[i].kind) then
      if fwd[i].kind = ANN then return true; endif;
    endif;
  endfor;
  return false;
end;

function bwd_has_ann(): boolean;
begin
  for i: BwdSlot do
    if !isundefined(bwd[i].kind) then
      if bwd[i].kind = ANN then return true; endif;
    endif;
  endfor;
  return false;
end;

function fwd_has_pre(): boolean;
begin
  for i: FwdSlot do
    if !isundefined(fwd[i].kind) then
      if fwd[i].pre then return true; endif;
    endif;
  endfor;
  return false;
end;

function bwd_has_pre(): boolean;
begin
  for i: BwdSlot do
    if !isundefined(bwd[i].kind) then
      if bwd[i].pre then return true; endif;
    endif;
  endfor;
  return false;
end;

-- Sending control number c means the message numbered c - CTL_AGE has left
-- the plane. The receiver's tracked number is dragged along the same way,
-- which is what a 12-bit counter does when nothing wraps.
procedure fwd_age_ctl(c: CSeq);
var old: CSeq;
begin
  old := (c + CSEQ_MOD - CTL_AGE) % CSEQ_MOD;
  for i: FwdSlot do
    if !isundefined(fwd[i].kind) then
      if fwd[i].kind != DATA & fwd[i].cseq = old then
        undefine fwd[i];
      endif;
    endif;
  endfor;
  if dst.track_valid & !cnewer(c, dst.track) then
    dst.track := (c + CSEQ_MOD - (CSEQ_HALF - 1)) % CSEQ_MOD;
  endif;
end;

procedure bwd_age_ctl(c: CSeq);
var old: CSeq;
begin
  old := (c + CSEQ_MOD - CTL_AGE) % CSEQ_MOD;
  for i: BwdSlot do
    if !isundefined(bwd[i].kind) then
      if bwd[i].cseq = old then
        undefine bwd[i];
      endif;
    endif;
  endfor;
  if src.track_valid & !cnewer(c, src.track) then
    src.track := (c + CSEQ_MOD - (CSEQ_HALF - 1)) % CSEQ_MOD;
  endif;
end;

-- Sequence numbers only restart with a source reset, which empties the
-- forward plane, so a cell's age can be read from its sequence number.
procedure fwd_age_data(s: Seq);
begin
  for i: FwdSlot do
    if !isundefined(fwd[i].kind) then
      if fwd[i].kind = DATA & sdist(fwd[i].seq, s) >= DATA_AGE then
        undefine fwd[i];
      endif;
    endif;
  endfor;
end;

-- sessions

-- Cells carry no identity. Instead every sync session of the source has a
-- ghost number, which moves on when a synced flow gives up its credit or the
-- source is reset, and the data checks compare sessions and sequence numbers.
procedure session_advance();
begin
  if !isundefined(applied) then applied := older(applied); endif;
  for i: FwdSlot do
    if !isundefined(fwd[i].session) then
      fwd[i].session := older(fwd[i].session);
    endif;
  endfor;
  for i: BwdSlot do
    if !isundefined(bwd[i].session) then
      bwd[i].session := older(bwd[i].session);
    endif;
  endfor;
end;

-- destination window

procedure win_flush();
begin
  for k: Offset do dst.held[k] := false; endfor;
end;

procedure win_shift(n: 0..WIN);
begin
  for k: Offset do
    if k + n < WIN then
      dst.held[k] := dst.held[k + n];
    else
      dst.held[k] := false;
    endif;
  endfor;
  dst.expected := sadd(dst.expected, n);
end;

procedure dst_unsync();
begin
  win_flush();
  dst.synced := false;
  dst.kept := false;
  undefine dst.epoch;
  undefine dst.limit;
  undefine dst.expected;
  undefine dst.freed;
  undefine dst.src_next;
  undefine dst.pkt_end;
  undefine dst.backlog;
  undefine applied;
end;

-- A window that loses its peer keeps its applied epoch, so that a later copy
-- of the sync it applied is answered with a resync. Its old grant may still be
-- on its way to the source.
procedure dst_lose();
begin
  win_flush();
  dst.synced := false;
  dst.kept := true;
  dst.resync := false;
  undefine dst.resync_epoch;
  undefine dst.limit;
  undefine dst.expected;
  undefine dst.freed;
  undefine dst.src_next;
  undefine dst.pkt_end;
  undefine dst.backlog;
  undefine applied;
end;

procedure dst_apply_sync(m: Msg);
begin
  assert isundefined(applied) | m.session <= applied
    "window synced to an older session";
  win_flush();
  dst.synced := true;
  dst.kept := false;
  dst.epoch := m.epoch;
  dst.limit := m.seq;
  dst.expected := m.seq;
  dst.freed := m.seq;
  dst.src_next := m.seq;
  dst.pkt_end := m.pkt_end;
  dst.backlog := m.backlog;
  dst.resync := false;
  undefine dst.resync_epoch;
  applied := m.session;
end;

procedure dst_ask_resync(e: Epoch);
begin
  dst.resync := true;
  dst.resync_epoch := e;
end;

procedure dst_reset();
begin
  undefine dst;
  dst.quiet := true;
  dst.announced := false;
  dst_unsync();
  dst.resync := false;
  dst.cseq := 0;
  dst.track_valid := false;
end;

-- source flow

-- The packet in progress still goes out under the old credit, so the epoch
-- moves on when its last cell has been sent. A flow that is already unsynced
-- and idle only changes its epoch. Its next sync reports the same next_seq,
-- so it stays in the same session.
procedure src_unsync();
begin
  if src.synced & src.remain = 0 then
    src.epoch := (src.epoch + 1) % EPOCH_MOD;
    session_advance();
  elsif !src.synced & src.remain = 0 then
    src.epoch := (src.epoch + 1) % EPOCH_MOD;
  endif;
  src.synced := false;
  undefine src.limit;
end;

-- PEER_EN keeps its value over a restart.
procedure src_reset();
var serving: boolean;
begin
  serving := src.serving;
  undefine src;
  src.serving := serving;
  src.quiet := true;
  src.announced := false;
  src.synced := false;
  src.epoch := 0;
  src.next := 0;
  src.remain := 0;
  src.head := 0;
  src.cseq := 0;
  src.track_valid := false;
  session_advance();
end;

-- Every comparison in the protocol is modular, so after each step we rotate
-- every number space to put the sender's own counter at zero. Messages from
-- before a source reset are gone by then, so one rotation fits all of them.

function srot(v: Seq; k: Seq): Seq;
begin
  return (v + SEQ_MOD - k) % SEQ_MOD;
end;

function crot(v: CSeq; k: CSeq): CSeq;
begin
  return (v + CSEQ_MOD - k) % CSEQ_MOD;
end;

procedure normalize();
var ks: Seq;
var kf: CSeq;
var kb: CSeq;
begin
  ks := src.next;
  kf := src.cseq;
  kb := dst.cseq;

  src.next := 0;
  if !isundefined(src.limit) then src.limit := srot(src.limit, ks); endif;
  if dst.synced then
    dst.limit := srot(dst.limit, ks);
    dst.expected := srot(dst.expected, ks);
    dst.freed := srot(dst.freed, ks);
    dst.src_next := srot(dst.src_next, ks);
    dst.pkt_end := srot(dst.pkt_end, ks);
  endif;

  src.cseq := 0;
  if dst.track_valid then dst.track := crot(dst.track, kf); endif;
  dst.cseq := 0;
  if src.track_valid then src.track := crot(src.track, kb); endif;

  for i: FwdSlot do
    if !isundefined(fwd[i].kind) then
      if fwd[i].kind = DATA then
        fwd[i].seq := srot(fwd[i].seq, ks);
      elsif fwd[i].kind = REQ then
        fwd[i].seq := srot(fwd[i].seq, ks);
        fwd[i].pkt_end := srot(fwd[i].pkt_end, ks);
        fwd[i].cseq := crot(fwd[i].cseq, kf);
      else
        fwd[i].cseq := crot(fwd[i].cseq, kf);
      endif;
    endif;
  endfor;
  for i: BwdSlot do
    if !isundefined(bwd[i].kind) then
      if !isundefined(bwd[i].seq) then bwd[i].seq := srot(bwd[i].seq, ks); endif;
      bwd[i].cseq := crot(bwd[i].cseq, kb);
    endif;
  endfor;
end;

startstate
begin
  undefine fwd;
  undefine bwd;
  undefine applied;
  src.serving := true;
  src_reset();
  dst_reset();
  calm := false;
  src_heard := false;
  dst_heard := false;
end;

-- environment

ruleset len: 1..MAX_PKT do
  rule "host queues a packet"
    src.head = 0
  ==>
  begin
    src.head := len;
    normalize();
  end;
endruleset;

-- After calm nothing is lost or reset and the source serves its peer, so the
-- liveness property can ask for progress.
rule "faults stop"
  !calm
==>
begin
  calm := true;
  src.serving := true;
  normalize();
end;

rule "source reset"
  !calm
==>
begin
  for i: FwdSlot do undefine fwd[i]; endfor;
  for i: BwdSlot do
    if !isundefined(bwd[i].kind) then bwd[i].pre := true; endif;
  endfor;
  src_reset();
  dst_heard := false;
  normalize();
end;

rule "destination reset"
  !calm
==>
begin
  for i: BwdSlot do undefine bwd[i]; endfor;
  for i: FwdSlot do
    if !isundefined(fwd[i].kind) then fwd[i].pre := true; endif;
  endfor;
  dst_reset();
  src_heard := false;
  normalize();
end;

-- Peer loss seen at the destination alone. Its own grants may still be in
-- flight, and the source may send more copies of the sync request it last
-- sent.
rule "destination loses the peer"
  !calm & !dst.quiet & dst.synced
==>
begin
  dst_lose();
  normalize();
end;

-- The peer's PEER_EN bit is cleared, or EP_COUNT shrinks past it. The block
-- unsyncs the flow as at a peer loss, and a flow that is already unsynced
-- keeps its epoch. A stop followed at once by serving again is therefore
-- also the source's own peer loss, in any state.
rule "source stops serving the peer"
  !calm & src.serving
==>
begin
  src.serving := false;
  if src.synced then src_unsync(); endif;
  normalize();
end;

rule "source serves the peer again"
  !src.serving
==>
begin
  src.serving := true;
  normalize();
end;

ruleset i: FwdSlot do
  rule "forward message lost"
    !calm & !isundefined(fwd[i].kind)
  ==>
  begin
    undefine fwd[i];
    normalize();
  end;
endruleset;

ruleset i: BwdSlot do
  rule "backward message lost"
    !calm & !isundefined(bwd[i].kind)
  ==>
  begin
    undefine bwd[i];
    normalize();
  end;
endruleset;

-- source

rule "source announces restart"
  src.quiet & src.serving & fwd_free()
==>
var m: Msg;
begin
  undefine m;
  m.kind := ANN;
  m.cseq := src.cseq;
  fwd_age_ctl(src.cseq);
  fwd_put(m);
  src.cseq := (src.cseq + 1) % CSEQ_MOD;
  src.announced := true;
  normalize();
end;

-- We abstract the quiet period. A reset end's own messages vanish at the
-- reset, and it leaves its quiet period only once one of its announcements
-- has arrived, none is still in flight, and nothing the peer sent before
-- hearing the last one is still in flight.
rule "source quiet period ends"
  src.quiet & src.announced & dst_heard & !fwd_has_ann() & !bwd_has_pre()
==>
begin
  src.quiet := false;
  normalize();
end;

rule "source starts a packet"
  !src.quiet & src.serving & src.synced & src.remain = 0 & src.head > 0
  & sdist(src.next, src.limit) >= src.head
  & sdist(src.next, src.limit) < SEQ_HALF
==>
begin
  src.remain := src.head;
  src.head := 0;
  normalize();
end;

rule "source sends a cell"
  !src.quiet & src.remain > 0 & fwd_free()
==>
var m: Msg;
begin
  undefine m;
  m.kind := DATA;
  m.seq := src.next;
  m.session := 0;
  fwd_age_data(src.next);
  fwd_put(m);
  src.next := sadd(src.next, 1);
  src.remain := src.remain - 1;
  if !src.synced & src.remain = 0 then
    src.epoch := (src.epoch + 1) % EPOCH_MOD;
    session_advance();
  endif;
  normalize();
end;

-- A flow that is not synced asks for a sync only after its packet in progress
-- is out, so the next_seq it reports is final.
rule "source sends a request"
  !src.quiet & src.serving & (src.synced | src.remain = 0) & fwd_free()
==>
var m: Msg;
begin
  undefine m;
  m.kind := REQ;
  m.cseq := src.cseq;
  m.sync := !src.synced;
  m.epoch := src.epoch;
  m.seq := src.next;
  if src.remain > 0 then
    m.pkt_end := sadd(src.next, src.remain);
  else
    m.pkt_end := sadd(src.next, src.head);
  endif;
  m.backlog := src.remain + src.head;
  if m.sync then m.session := 0; endif;
  fwd_age_ctl(src.cseq);
  fwd_put(m);
  src.cseq := (src.cseq + 1) % CSEQ_MOD;
  normalize();
end;

ruleset i: BwdSlot do
  rule "source receives"
    !isundefined(bwd[i].kind)
  ==>
  var m: Msg;
  begin
    m := bwd[i];
    undefine bwd[i];

    if !src.serving then
      -- peer not enabled, dropped

    elsif m.kind = ANN then
      for j: FwdSlot do
        if !isundefined(fwd[j].kind) then fwd[j].pre := true; endif;
      endfor;
      src_heard := true;
      src.track_valid := true;
      src.track := m.cseq;
      src_unsync();

    elsif src.quiet then
      -- a quiet endpoint has no flow to grant, dropped

    elsif m.kind = GNT then
      if src.track_valid & !cnewer(m.cseq, src.track) then
        -- stale control cell, counted and dropped
      else
        src.track_valid := true;
        src.track := m.cseq;

        if m.sync then
          if m.epoch = src.epoch then
            src_unsync();
          endif;
        elsif m.epoch != src.epoch then
          -- grant for another epoch
        elsif !src.synced & src.remain > 0 then
          -- the epoch moves on after the packet, and the grant is too late
        else
          assert m.session = 0 "grant from another session accepted";
          if !src.synced then
            assert sdist(src.next, m.seq) < SEQ_HALF "sync grant behind next_seq";
            src.synced := true;
            src.limit := m.seq;
          elsif sdist(src.limit, m.seq) < SEQ_HALF then
            src.limit := m.seq;
          endif;
        endif;
      endif;

    else
      error "source got a message it does not expect";
    endif;
    normalize();
  end;
endruleset;

-- destination

rule "destination announces restart"
  dst.quiet & bwd_free()
==>
var m: Msg;
begin
  undefine m;
  m.kind := ANN;
  m.cseq := dst.cseq;
  bwd_age_ctl(dst.cseq);
  bwd_put(m);
  dst.cseq := (dst.cseq + 1) % CSEQ_MOD;
  dst.announced := true;
  normalize();
end;

rule "destination quiet period ends"
  dst.quiet & dst.announced & src_heard & !bwd_has_ann() & !fwd_has_pre()
==>
begin
  dst.quiet := false;
  normalize();
end;

rule "destination sends a grant"
  !dst.quiet & (dst.synced | dst.resync) & bwd_free()
==>
var m: Msg;
begin
  undefine m;
  m.kind := GNT;
  m.cseq := dst.cseq;
  m.sync := dst.resync;
  if dst.resync then
    m.epoch := dst.resync_epoch;
    dst.resync := false;
    undefine dst.resync_epoch;
  else
    m.epoch := dst.epoch;
    m.seq := dst.limit;
    m.session := applied;
  endif;
  bwd_age_ctl(dst.cseq);
  bwd_put(m);
  dst.cseq := (dst.cseq + 1) % CSEQ_MOD;
  normalize();
end;

-- limit moves past pkt_end in whole units, inside the window
rule "completion grant"
  dst.synced
  & ahead(dst.pkt_end, dst.limit)
  & sdist(dst.freed, dst.limit)
    + ((sdist(dst.limit, dst.pkt_end) + UNIT - 1) / UNIT) * UNIT <= WIN
==>
begin
  dst.limit := sadd(dst.limit,
    ((sdist(dst.limit, dst.pkt_end) + UNIT - 1) / UNIT) * UNIT);
  normalize();
end;

rule "extra grant"
  dst.synced
  & ahead(sadd(dst.src_next, dst.backlog), dst.limit)
  & sdist(dst.freed, dst.limit) + UNIT <= WIN
==>
begin
  dst.limit := sadd(dst.limit, UNIT);
  normalize();
end;

rule "window releases in order"
  dst.synced & dst.held[0]
==>
begin
  win_shift(1);
  normalize();
end;

-- The gap timeout may fire at any time. It skips to the next held cell, or to
-- the source's reported next_seq when nothing later is held.
rule "gap timeout"
  dst.synced & !dst.held[0]
==>
var skip: 0..WIN;
var span: Seq;
begin
  skip := 0;
  span := sdist(dst.expected, dst.limit);
  for k: Offset do
    if skip = 0 & k >= 1 & k < span & dst.held[k] then skip := k; endif;
  endfor;
  if skip = 0 & sdist(dst.expected, dst.src_next) >= 1
     & sdist(dst.expected, dst.src_next) <= span then
    skip := sdist(dst.expected, dst.src_next);
  endif;
  if skip > 0 then win_shift(skip); endif;
  normalize();
end;

rule "reassembly frees a cell"
  dst.synced & dst.freed != dst.expected
==>
begin
  dst.freed := sadd(dst.freed, 1);
  normalize();
end;

ruleset i: FwdSlot do
  rule "destination receives"
    !isundefined(fwd[i].kind)
  ==>
  var m: Msg;
  var offset: Seq;
  begin
    m := fwd[i];
    undefine fwd[i];

    if m.kind = ANN then
      for j: BwdSlot do
        if !isundefined(bwd[j].kind) then bwd[j].pre := true; endif;
      endfor;
      dst_heard := true;
      dst.track_valid := true;
      dst.track := m.cseq;
      dst.resync := false;
      undefine dst.resync_epoch;
      if dst.synced | dst.kept then dst_unsync(); endif;

    elsif dst.quiet then
      -- a quiet endpoint takes no data and no request, dropped

    elsif m.kind = DATA then
      if !dst.synced then
        -- dropped, window not synced
      elsif sdist(dst.expected, m.seq) < sdist(dst.expected, dst.limit)
            & sdist(dst.freed, m.seq) < WIN then
        offset := sdist(dst.expected, m.seq);
        assert m.session = applied "cell from another session accepted";
        assert !dst.held[offset] "two cells for one sequence number";
        assert sdist(dst.freed, dst.limit) <= WIN "cell accepted past the window";
        dst.held[offset] := true;
      else
        -- dropped, outside the window
      endif;

    elsif m.kind = REQ then
      if dst.track_valid & !cnewer(m.cseq, dst.track) then
        -- stale control cell, counted and dropped
      else
        dst.track_valid := true;
        dst.track := m.cseq;

        if m.sync & dst.synced & m.epoch != dst.epoch then
          dst_apply_sync(m);
        elsif m.sync & !dst.synced & !(dst.kept & m.epoch = dst.epoch) then
          dst_apply_sync(m);
        elsif !dst.synced then
          dst_ask_resync(m.epoch);
        elsif ahead(m.seq, dst.limit) then
          dst_ask_resync(m.epoch);
        else
          if m.sync then
            assert m.session = applied "sync of a new session taken as a repeat";
          endif;
          dst.src_next := m.seq;
          dst.pkt_end := m.pkt_end;
          dst.backlog := m.backlog;
        endif;
      endif;

    else
      error "destination got a message it does not expect";
    endif;
    normalize();
  end;
endruleset;

-- properties

invariant "window bound"
  dst.synced ->
    (sdist(dst.freed, dst.limit) <= WIN
     & sdist(dst.freed, dst.expected) <= sdist(dst.freed, dst.limit));

invariant "held cells inside the window"
  dst.synced ->
    forall k: Offset do
      dst.held[k] -> k < sdist(dst.expected, dst.limit)
    endforall;

-- The reserved space [freed, limit) splits into cells released and not yet
-- freed, cells held, in flight or lost, cells the source may still send, and
-- grants the source has not yet received. Every part must be non-negative.
invariant "credit conservation"
  (src.synced & dst.synced & applied = 0) ->
    (sdist(dst.freed, dst.expected) <= sdist(dst.freed, src.next)
     & sdist(dst.freed, src.next) <= sdist(dst.freed, src.limit)
     & sdist(dst.freed, src.limit) <= sdist(dst.freed, dst.limit)
     & forall k: Offset do
         dst.held[k] -> k < sdist(dst.expected, src.next)
       endforall);

-- From every state, faults can stop and a cell can then reach the head of
-- the window again.
liveness "cells keep flowing"
  calm & dst.synced & dst.held[0];
