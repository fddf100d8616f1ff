-- Join handshake and loss by plane order, one source and one window

-- With HANDSHAKE 0 the source sends credit cells on a plane as soon as it is
-- active, as before the handshake, and the model finds the skipped cell of a
-- plane that has just come back.
const
  HANDSHAKE: 1;
  CAP: 2;
  WIN: 3;

  -- A data cell older than the window is below expected wherever it is, and
  -- a stamp older than every cell of the window compares the same however old
  -- it is, so both saturate.
  OLD: WIN + 1;
  SAT: 2 * WIN + 1;

  -- A control cell can be overtaken by at most CTL_AGE - 1 later control
  -- cells of the same sender. An older one counts as lost.
  CTL_AGE: 2;

  -- Epochs are kept as the number of gains since the cell was sent. Only a
  -- match with the current epoch counts, so they saturate at one. The
  -- block's 3-bit count relies on fewer than eight gains in one round trip.
  EPOCH_OLD: 1;

type
  Plane: scalarset(2);
  Slot: 0..CAP-1;
  Offset: 0..WIN-1;
  Mask: array [Plane] of boolean;
  Kind: enum {DATA, CTL};
  CellAge: 1..OLD;
  StampAge: 0..SAT;
  CtlAge: 0..CTL_AGE;
  Epoch: 0..EPOCH_OLD;

  -- Ages count back from the source. A data cell's age is next_seq less its
  -- sequence number. Stamps are in half cells: a data cell of age a has stamp
  -- age 2a - 1, and a control cell sent while next_seq was n has stamp age
  -- 2(next_seq - n), so it is after exactly the cells sent before it.
  Cell: record
    kind: Kind;
    age: CellAge;
    excused: boolean;
    stamp: StampAge;
    cseq: CtlAge;
    tx: Mask;
    epoch: Epoch;
  end;

  Source: record
    up: Mask;
    open: Mask;
  end;

  -- present[k] is the cell expected + k, and e is next_seq - expected
  Dest: record
    e: 0..WIN;
    present: array [Offset] of boolean;
    view: Mask;
    stamp: array [Plane] of StampAge;
    track: CtlAge;
    echo: Epoch;
  end;

var
  src: Source;
  dst: Dest;
  plane: array [Plane] of array [Slot] of Cell;

  -- The destination's newest control cell in flight, by its echo. The source
  -- drops an older one anyway, so a newer cell replaces it.
  reply: Epoch;

  -- ghost
  calm: boolean;

-- masks and stamps

function active(p: Plane): boolean;
begin
  return src.up[p];
end;

function sendable(p: Plane): boolean;
begin
  return active(p) & (src.open[p] | HANDSHAKE = 0);
end;

function carry(p: Plane): boolean;
begin
  return dst.view[p];
end;

function data_stamp(a: CellAge): StampAge;
begin
  return 2 * a - 1;
end;

function older_stamp(s: StampAge): StampAge;
begin
  if s + 2 > SAT then return SAT; endif;
  return s + 2;
end;

-- planes

function room(p: Plane): boolean;
begin
  return isundefined(plane[p][CAP-1].kind);
end;

procedure push(p: Plane; c: Cell);
var done: boolean;
begin
  done := false;
  for i: Slot do
    if !done & isundefined(plane[p][i].kind) then
      plane[p][i] := c;
      done := true;
    endif;
  endfor;
  assert done "plane full";
end;

procedure remove(p: Plane; i: Slot);
begin
  for j: Slot do
    if j >= i then
      if j = CAP - 1 then
        undefine plane[p][j];
      elsif isundefined(plane[p][j+1].kind) then
        undefine plane[p][j];
      else
        plane[p][j] := plane[p][j+1];
      endif;
    endif;
  endfor;
end;

-- Cells in a plane that goes down at the source count as lost, so skipping
-- them is allowed even if they arrive later.
procedure excuse(p: Plane);
begin
  for i: Slot do
    if !isundefined(plane[p][i].kind) then
      if plane[p][i].kind = DATA then plane[p][i].excused := true; endif;
    endif;
  endfor;
end;

function in_flight(a: CellAge): boolean;
begin
  for p: Plane do
    for i: Slot do
      if !isundefined(plane[p][i].kind) then
        if plane[p][i].kind = DATA & plane[p][i].age = a
           & !plane[p][i].excused then
          return true;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

function window_cell_in_flight(a: CellAge): boolean;
begin
  for p: Plane do
    for i: Slot do
      if !isundefined(plane[p][i].kind) then
        if plane[p][i].kind = DATA & plane[p][i].age = a then return true; endif;
      endif;
    endfor;
  endfor;
  return false;
end;

-- aging

procedure age_data();
begin
  for p: Plane do
    for i: Slot do
      if !isundefined(plane[p][i].kind) then
        if plane[p][i].kind = DATA then
          if plane[p][i].age < OLD then
            plane[p][i].age := plane[p][i].age + 1;
          endif;
        else
          plane[p][i].stamp := older_stamp(plane[p][i].stamp);
        endif;
      endif;
    endfor;
    dst.stamp[p] := older_stamp(dst.stamp[p]);
  endfor;
  dst.e := dst.e + 1;
end;

procedure age_control();
begin
  for p: Plane do
    for i: Slot do
      if !isundefined(plane[p][i].kind) then
        if plane[p][i].kind = CTL then
          plane[p][i].cseq := plane[p][i].cseq + 1;
        endif;
      endif;
    endfor;
    for i := CAP - 1 to 0 by -1 do
      if !isundefined(plane[p][i].kind) then
        if plane[p][i].kind = CTL & plane[p][i].cseq = CTL_AGE then
          remove(p, i);
        endif;
      endif;
    endfor;
  endfor;
  if dst.track < CTL_AGE then dst.track := dst.track + 1; endif;
end;

procedure gain();
begin
  if dst.echo < EPOCH_OLD then dst.echo := dst.echo + 1; endif;
  for p: Plane do
    for i: Slot do
      if !isundefined(plane[p][i].kind) then
        if plane[p][i].kind = CTL & plane[p][i].epoch < EPOCH_OLD then
          plane[p][i].epoch := plane[p][i].epoch + 1;
        endif;
      endif;
    endfor;
  endfor;
  if !isundefined(reply) then
    if reply < EPOCH_OLD then reply := reply + 1; endif;
  endif;
end;

-- window

procedure shift(n: 1..WIN);
begin
  for k: Offset do
    if k + n < WIN then
      dst.present[k] := dst.present[k + n];
    else
      dst.present[k] := false;
    endif;
  endfor;
  dst.e := dst.e - n;
end;

-- offset of the lowest present cell above expected, 0 if none
function bound(): 0..WIN-1;
begin
  for k: Offset do
    if k >= 1 & k < dst.e & dst.present[k] then return k; endif;
  endfor;
  return 0;
end;

startstate
begin
  undefine plane;
  undefine reply;
  for p: Plane do
    src.up[p] := true;
    src.open[p] := true;
    dst.view[p] := true;
    dst.stamp[p] := SAT;
  endfor;
  dst.e := 0;
  for k: Offset do dst.present[k] := false; endfor;
  dst.track := CTL_AGE;
  dst.echo := 0;
  calm := false;
end;

-- source

ruleset p: Plane do
  rule "source sends a credit cell"
    sendable(p) & dst.e < WIN & room(p)
  ==>
  var c: Cell;
  begin
    age_data();
    undefine c;
    c.kind := DATA;
    c.age := 1;
    c.excused := false;
    push(p, c);
  end;

  rule "source sends a control cell"
    active(p) & room(p)
  ==>
  var c: Cell;
  begin
    age_control();
    undefine c;
    c.kind := CTL;
    c.stamp := 0;
    c.cseq := 0;
    for q: Plane do c.tx[q] := active(q); endfor;
    c.epoch := 0;
    push(p, c);
  end;
endruleset;

rule "source takes a control cell"
  !isundefined(reply)
==>
begin
  if HANDSHAKE = 1 & reply = 0 then
    for p: Plane do src.open[p] := active(p); endfor;
  endif;
  undefine reply;
end;

-- destination

ruleset p: Plane do
  rule "destination takes a cell"
    !isundefined(plane[p][0].kind)
  ==>
  var c: Cell;
  var k: Offset;
  begin
    c := plane[p][0];
    remove(p, 0);

    if c.kind = DATA then
      dst.stamp[p] := data_stamp(c.age);
      if c.age <= dst.e then
        k := dst.e - c.age;
        assert !dst.present[k] "two cells for one sequence number";
        dst.present[k] := true;
      endif;

    elsif c.kind = CTL then
      dst.stamp[p] := c.stamp;
      if c.cseq < dst.track then
        dst.track := c.cseq;
        dst.echo := c.epoch;
        for q: Plane do dst.view[q] := c.tx[q]; endfor;
      endif;

    else
      error "destination got a cell it does not expect";
    endif;
  end;
endruleset;

rule "destination sends a control cell"
  isundefined(reply) | reply != dst.echo
==>
begin
  reply := dst.echo;
end;

rule "window releases in order"
  dst.e > 0 & dst.present[0]
==>
begin
  shift(1);
end;

-- The missing cells below the bound are lost once every plane that carries
-- the source's traffic has delivered a stamp after the bound.
rule "window skips by plane order"
  dst.e > 0 & !dst.present[0] & bound() > 0
  & forall p: Plane do
      carry(p) -> dst.stamp[p] < data_stamp(dst.e - bound())
    endforall
==>
var k: 0..WIN-1;
begin
  k := bound();
  for j: Offset do
    if j < k then
      assert !in_flight(dst.e - j) "a cell still in a plane was skipped";
    endif;
  endfor;
  shift(k);
end;

-- The gap timeout is longer than the worst time in flight, so we let it fire
-- only once no cell of the window is left in a plane. It skips to the next
-- present cell, or to next_seq when none is present.
rule "gap timeout"
  dst.e > 0 & !dst.present[0]
  & forall a: CellAge do a <= dst.e -> !window_cell_in_flight(a) endforall
==>
begin
  if bound() > 0 then
    shift(bound());
  else
    shift(dst.e);
  endif;
end;

-- environment

ruleset p: Plane do
  rule "source link goes down"
    !calm & src.up[p]
  ==>
  begin
    src.up[p] := false;
    src.open[p] := false;
    excuse(p);
  end;

  rule "source link comes back"
    !calm & !src.up[p]
  ==>
  begin
    src.up[p] := true;
    gain();
  end;
endruleset;

ruleset p: Plane; i: Slot do
  rule "cell lost in a plane"
    !calm & !isundefined(plane[p][i].kind)
  ==>
  begin
    remove(p, i);
  end;
endruleset;

rule "destination control cell lost"
  !calm & !isundefined(reply)
==>
begin
  undefine reply;
end;

-- After calm every plane is up and nothing is lost.
rule "faults stop"
  !calm & forall p: Plane do src.up[p] endforall
==>
begin
  calm := true;
end;

-- properties

invariant "open planes are in the peer's view"
  HANDSHAKE = 1 ->
    forall p: Plane do src.open[p] -> dst.view[p] endforall;

invariant "open planes are active"
  forall p: Plane do src.open[p] -> active(p) endforall;

liveness "cells keep flowing"
  calm & dst.e = 0 & exists p: Plane do sendable(p) endexists;
