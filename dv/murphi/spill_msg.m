-- Spill ordering protocol at message level: ingress, staging, packer, HBM rings, refill and pool B.

const
  NC: 2;              -- classes
  NF: 3;              -- frames in a run
  BU: 2;              -- record units in a block
  MAXU: 6;            -- ring units one class can use in a run
  NT: 2;              -- read tags
  WQ: 3;              -- write bursts between AW and the consumed BRESP
  FWL: 1;             -- failed-write list entries
  FWL_CAP: 1;         -- entries a failed write may take (0 sends every failed write to the range)
  DRAIN_RULE: 1;      -- 0: caught up when no committed data is unread, 1: when nothing packed is unread
  FWL_FULL: 0;        -- a failed write finding the list full 0: holds BREADY low, 1: widens the class's bad range
  FWL_RELEASE: 0;     -- list entry leaves at 0: the block's last unit, 1: the end of the failed write
  SKIP_END: 0;        -- skip run ends at 0: the next good block's first record, 1: also a committed end
  WRITE_ERRORS: 1;    -- write bursts that may fail in a run
  READ_ERRORS: 1;     -- read bursts that may return an error response in a run
  FRAME_ERRORS: 1;    -- frames that may end with the error flag in a run

type
  cls_t: 0..NC-1;
  fid_t: 1..NF;
  fcnt_t: 0..NF;
  pos_t: 0..MAXU;
  upos_t: 0..MAXU-1;
  blk_t: 0..MAXU/BU-1;
  lane_t: 0..BU-1;
  tag_t: 0..NT-1;
  tcnt_t: 0..NT;
  size_t: 1..2;
  part_t: 0..1;
  path_t: enum { POOL, RING };
  w1_t: enum { W1_OPEN, W1_DONE };
  wst_t: enum { WR_ISSUED, WR_OK, WR_FAIL };

  unit_r: record
    fid: fid_t;
    part: part_t;
  end;

  frame_r: record
    cls: cls_t;
    size: size_t;
    path: path_t;
    err: boolean;
    done: boolean;
    flagged: boolean;                      -- delivered with the HBM error flag
    lost: boolean;                         -- skipped with a bad block
  end;

  write_r: record
    cls: cls_t;
    blk: blk_t;
    upto: pos_t;
    st: wst_t;
  end;

  tag_r: record
    cls: cls_t;
    blk: blk_t;
    first: pos_t;
    upto: pos_t;
    edge: boolean;                         -- upto is a committed end, so a record boundary
    back: boolean;
    bad: boolean;                          -- error response or failed block header
    data: array [lane_t] of unit_r;
  end;

  fw_r: record
    cls: cls_t;
    blk: blk_t;
    upto: pos_t;
  end;

var
  -- INGRESS
  frame: array [fid_t] of frame_r;
  next_fid: 1..NF+1;
  open_fid: fid_t;                         -- frame between SOF and EOF
  ferr: 0..FRAME_ERRORS;

  -- ADM_S2L
  spill: array [cls_t] of boolean;
  sent: array [cls_t] of pos_t;
  ret: array [cls_t] of pos_t;
  ring_open: array [cls_t] of boolean;

  -- POOL B
  w0q: array [0..NF-1] of fid_t;           -- writer 0 frames waiting for append
  w0n: fcnt_t;
  w1st: array [cls_t] of w1_t;             -- writer 1 holds the class
  w1fid: array [cls_t] of fid_t;
  last_app: array [cls_t] of fcnt_t;

  -- STAGING
  stq: array [0..NF-1] of fid_t;
  stdone: array [0..NF-1] of boolean;      -- EOF seen
  stn: fcnt_t;

  -- PACKER, WRITES AND RING
  pk: array [cls_t] of array [upos_t] of unit_r;   -- what the packer placed
  mem: array [cls_t] of array [upos_t] of unit_r;  -- what HBM holds
  hdr: array [cls_t] of array [blk_t] of boolean;  -- block header in HBM passes
  wpos: array [cls_t] of pos_t;
  queued: array [cls_t] of pos_t;          -- end of the last write queued
  commit: array [cls_t] of pos_t;
  wq: array [0..WQ-1] of write_r;
  wqn: 0..WQ;
  werr: 0..WRITE_ERRORS;
  fwl: array [0..FWL-1] of fw_r;
  fwn: 0..FWL;
  rng_v: array [cls_t] of boolean;         -- bad block range of the class
  rng_lo: array [cls_t] of blk_t;
  rng_hi: array [cls_t] of blk_t;
  rng_upto: array [cls_t] of pos_t;        -- lanes committed by the write of its upper block

  -- REFILL
  rd: array [cls_t] of pos_t;
  tag: array [tag_t] of tag_r;
  ord: array [cls_t] of array [tag_t] of tag_t;
  ordn: array [cls_t] of tcnt_t;
  unp: tag_t;
  unp_pos: pos_t;
  unp_bad: boolean;
  rerr: 0..READ_ERRORS;
  skip: array [cls_t] of boolean;
  skip_blk: array [cls_t] of blk_t;
  skipped: array [cls_t] of pos_t;

-- HELPERS

function min(a: pos_t; b: pos_t): pos_t;
begin
  if a < b then return a; else return b; endif;
end;

function max(a: pos_t; b: pos_t): pos_t;
begin
  if a > b then return a; else return b; endif;
end;

function w0_holds(c: cls_t): boolean;
begin
  if !isundefined(open_fid) then
    if frame[open_fid].path = POOL & frame[open_fid].cls = c then return true; endif;
  endif;
  for i: 0..NF-1 do
    if i < w0n then
      if frame[w0q[i]].cls = c then return true; endif;
    endif;
  endfor;
  return false;
end;

function w1_holds(c: cls_t): boolean;
begin
  return !isundefined(w1st[c]);
end;

-- End of the last whole record at or before upto.
function boundary(c: cls_t; upto: pos_t): pos_t;
begin
  if upto = 0 then return 0; endif;
  if pk[c][upto-1].part + 1 = frame[pk[c][upto-1].fid].size then
    return upto;
  else
    return upto - 1;
  endif;
end;

function unpacking(c: cls_t): boolean;
begin
  if isundefined(unp) then return false; endif;
  return tag[unp].cls = c;
end;

function caught_up(c: cls_t): boolean;
begin
  if ordn[c] != 0 | unpacking(c) then return false; endif;
  if DRAIN_RULE = 0 then
    return rd[c] = commit[c] & (wpos[c] % BU = 0 | commit[c] >= wpos[c]);
  else
    return rd[c] = wpos[c];
  endif;
end;

procedure emit(c: cls_t; b: blk_t; upto: pos_t);
begin
  assert wqn < WQ "write queue overflow";
  wq[wqn].cls := c;
  wq[wqn].blk := b;
  wq[wqn].upto := upto;
  wq[wqn].st := WR_ISSUED;
  wqn := wqn + 1;
  queued[c] := upto;
end;

procedure append(c: cls_t; f: fid_t);
begin
  if frame[f].done then error "frame delivered twice"; endif;
  if frame[f].cls != c then error "frame appended to another class"; endif;
  if last_app[c] >= f then error "class order broken"; endif;
  frame[f].done := true;
  last_app[c] := f;
end;

function in_fwl(c: cls_t; b: blk_t): boolean;
begin
  if rng_v[c] then
    if b >= rng_lo[c] & b <= rng_hi[c] then return true; endif;
  endif;
  for i: 0..FWL-1 do
    if i < fwn then
      if fwl[i].cls = c & fwl[i].blk = b then return true; endif;
    endif;
  endfor;
  return false;
end;

-- Lowest unit of a block that starts a record, MAXU if none.
function first_record(c: cls_t; b: blk_t): pos_t;
begin
  for u: upos_t do
    if u >= b * BU & u < (b + 1) * BU then
      if !isundefined(pk[c][u].fid) then
        if pk[c][u].part = 0 then return u; endif;
      endif;
    endif;
  endfor;
  return MAXU;
end;

procedure end_skip(c: cls_t);
begin
  ret[c] := ret[c] + skipped[c];
  skip[c] := false;
  undefine skip_blk[c];
  skipped[c] := 0;
end;

startstate
begin
  undefine frame;
  next_fid := 1;
  undefine open_fid;
  ferr := 0;
  for c: cls_t do
    spill[c] := false;
    sent[c] := 0;
    ret[c] := 0;
    ring_open[c] := false;
    rng_v[c] := false;
    last_app[c] := 0;
    wpos[c] := 0;
    queued[c] := 0;
    commit[c] := 0;
    rd[c] := 0;
    ordn[c] := 0;
    skip[c] := false;
    skipped[c] := 0;
    for b: blk_t do
      hdr[c][b] := false;
    endfor;
  endfor;
  undefine skip_blk;
  undefine w0q;
  w0n := 0;
  undefine w1st;
  undefine w1fid;
  undefine stq;
  undefine stdone;
  stn := 0;
  undefine pk;
  undefine mem;
  undefine wq;
  wqn := 0;
  werr := 0;
  undefine fwl;
  fwn := 0;
  undefine rng_lo;
  undefine rng_hi;
  undefine rng_upto;
  undefine tag;
  undefine ord;
  undefine unp;
  undefine unp_pos;
  undefine unp_bad;
  rerr := 0;
end;

-- INGRESS AND ADMISSION

ruleset c: cls_t; s: size_t; enter: boolean do
  rule "SOF"
    isundefined(open_fid) & next_fid <= NF & (enter -> !spill[c])
  ==>
  var f: fid_t;
  begin
    f := next_fid;
    frame[f].cls := c;
    frame[f].size := s;
    frame[f].err := false;
    frame[f].done := false;
    frame[f].flagged := false;
    frame[f].lost := false;
    if enter then
      spill[c] := true;
    endif;
    if spill[c] then
      frame[f].path := RING;
      ring_open[c] := true;
      stq[stn] := f;
      stdone[stn] := false;
      stn := stn + 1;
    else
      frame[f].path := POOL;
      if w1_holds(c) then error "writer 0 finds its class held by writer 1"; endif;
    endif;
    open_fid := f;
    next_fid := next_fid + 1;
  end;
endruleset;

ruleset e: boolean do
  rule "EOF"
    !isundefined(open_fid) & (e -> ferr < FRAME_ERRORS)
  ==>
  var f: fid_t;
  var c: cls_t;
  begin
    f := open_fid;
    c := frame[f].cls;
    frame[f].err := e;
    if e then ferr := ferr + 1; endif;
    if frame[f].path = RING then
      ring_open[c] := false;
      for i: 0..NF-1 do
        if i < stn then
          if stq[i] = f then stdone[i] := true; endif;
        endif;
      endfor;
      if !e then sent[c] := sent[c] + frame[f].size; endif;
    else
      if e then
        frame[f].done := true;
      else
        w0q[w0n] := f;
        w0n := w0n + 1;
      endif;
    endif;
    undefine open_fid;
  end;
endruleset;

ruleset c: cls_t do
  rule "exit test"
    spill[c] & sent[c] = ret[c] & !ring_open[c]
  ==>
  begin
    spill[c] := false;
  end;
endruleset;

-- POOL B WRITER 0

rule "writer 0 append"
  w0n > 0
==>
var f: fid_t;
begin
  f := w0q[0];
  append(frame[f].cls, f);
  for i: 0..NF-2 do
    if i + 1 < w0n then w0q[i] := w0q[i+1]; endif;
  endfor;
  w0n := w0n - 1;
  undefine w0q[w0n];
end;

-- STAGING, PACKER AND DRAIN-THROUGH

procedure pop_staging();
begin
  for i: 0..NF-2 do
    if i + 1 < stn then
      stq[i] := stq[i+1];
      stdone[i] := stdone[i+1];
    endif;
  endfor;
  stn := stn - 1;
  undefine stq[stn];
  undefine stdone[stn];
end;

rule "staging discards errored frame"
  stn > 0 & stdone[0] & frame[stq[0]].err
==>
begin
  frame[stq[0]].done := true;
  pop_staging();
end;

rule "packer"
  stn > 0 & stdone[0] & !frame[stq[0]].err & wqn < WQ
==>
var f: fid_t;
var c: cls_t;
var u: pos_t;
begin
  f := stq[0];
  c := frame[f].cls;
  for i: 0..1 do
    if i < frame[f].size then
      u := wpos[c] + i;
      pk[c][u].fid := f;
      pk[c][u].part := i;
      if (u + 1) % BU = 0 then
        emit(c, u / BU, u + 1);
      endif;
    endif;
  endfor;
  wpos[c] := wpos[c] + frame[f].size;
  pop_staging();
end;

rule "drain-through"
  stn > 0 & stdone[0] & !frame[stq[0]].err & caught_up(frame[stq[0]].cls) &
  !w1_holds(frame[stq[0]].cls) & !w0_holds(frame[stq[0]].cls)
==>
var f: fid_t;
var c: cls_t;
begin
  f := stq[0];
  c := frame[f].cls;
  w1st[c] := W1_DONE;
  w1fid[c] := f;
  pop_staging();
end;

ruleset c: cls_t do
  rule "flush"
    wpos[c] % BU != 0 & queued[c] < wpos[c] & wqn < WQ
  ==>
  begin
    emit(c, wpos[c] / BU, wpos[c]);
  end;
endruleset;

-- HBM WRITES (one ID, responses in order)

ruleset ok: boolean do
  rule "HBM performs write"
    exists i: 0..WQ-1 do i < wqn & wq[i].st = WR_ISSUED end & (!ok -> werr < WRITE_ERRORS)
  ==>
  var i: 0..WQ;
  var c: cls_t;
  var b: blk_t;
  begin
    i := 0;
    while wq[i].st != WR_ISSUED do i := i + 1; endwhile;
    c := wq[i].cls;
    b := wq[i].blk;
    if ok then
      for u: upos_t do
        if u >= b * BU & u < wq[i].upto then mem[c][u] := pk[c][u]; endif;
      endfor;
      hdr[c][b] := true;
      wq[i].st := WR_OK;
    else
      werr := werr + 1;
      wq[i].st := WR_FAIL;
    endif;
  end;
endruleset;

rule "BRESP consumed"
  wqn > 0 & wq[0].st != WR_ISSUED & (fwn < FWL_CAP | FWL_FULL = 1)
==>
var c: cls_t;
var b: blk_t;
begin
  c := wq[0].cls;
  b := wq[0].blk;
  commit[c] := max(commit[c], boundary(c, wq[0].upto));
  if wq[0].st = WR_FAIL then
    if fwn < FWL_CAP then
      fwl[fwn].cls := c;
      fwl[fwn].blk := b;
      fwl[fwn].upto := wq[0].upto;
      fwn := fwn + 1;
    else
      -- list full: widen the class's range up to this block
      if !rng_v[c] then
        rng_v[c] := true;
        rng_lo[c] := b;
      endif;
      rng_hi[c] := b;
      rng_upto[c] := wq[0].upto;
    endif;
  endif;
  for i: 0..WQ-2 do
    if i + 1 < wqn then wq[i] := wq[i+1]; endif;
  endfor;
  wqn := wqn - 1;
  undefine wq[wqn];
end;

-- REFILL READS AND TRACKER

ruleset c: cls_t; t: tag_t do
  rule "read issue"
    isundefined(tag[t].cls) & rd[c] < commit[c] & ordn[c] < NT
  ==>
  var b: blk_t;
  begin
    if !spill[c] then error "unread ring data of a class out of spill mode"; endif;
    b := rd[c] / BU;
    tag[t].cls := c;
    tag[t].blk := b;
    tag[t].first := rd[c];
    tag[t].upto := min(commit[c], (b + 1) * BU);
    tag[t].edge := tag[t].upto = commit[c];
    tag[t].back := false;
    rd[c] := tag[t].upto;
    ord[c][ordn[c]] := t;
    ordn[c] := ordn[c] + 1;
  end;
endruleset;

ruleset t: tag_t; rresp_ok: boolean do
  rule "read return"
    !isundefined(tag[t].cls) & !tag[t].back & (!rresp_ok -> rerr < READ_ERRORS)
  ==>
  var c: cls_t;
  var b: blk_t;
  begin
    c := tag[t].cls;
    b := tag[t].blk;
    for u: upos_t do
      if u >= tag[t].first & u < tag[t].upto then
        if !isundefined(mem[c][u].fid) then
          tag[t].data[u - b * BU] := mem[c][u];
        endif;
      endif;
    endfor;
    tag[t].bad := !rresp_ok | !hdr[c][b];
    if !rresp_ok then rerr := rerr + 1; endif;
    tag[t].back := true;
  end;
endruleset;

-- UNPACKER AND POOL B WRITER 1

ruleset c: cls_t do
  rule "release oldest burst"
    isundefined(unp) & ordn[c] > 0 & tag[ord[c][0]].back
  ==>
  begin
    unp := ord[c][0];
    unp_pos := tag[unp].first;
    unp_bad := tag[unp].bad | in_fwl(c, tag[unp].blk);
  end;
endruleset;

procedure finish_burst(t: tag_t; c: cls_t; b: blk_t);
var keep: boolean;
begin
  if SKIP_END = 1 & skip[c] & tag[t].edge then
    end_skip(c);
  endif;
  for i: 0..FWL-1 do
    if i < fwn then
      if fwl[i].cls = c & fwl[i].blk = b then
        if FWL_RELEASE = 0 then
          keep := tag[t].upto < (b + 1) * BU;
        else
          keep := tag[t].upto < fwl[i].upto;
        endif;
        if !keep then
          for j: 0..FWL-1 do
            if j >= i & j + 1 < fwn then fwl[j] := fwl[j+1]; endif;
          endfor;
          fwn := fwn - 1;
          undefine fwl[fwn];
        endif;
      endif;
    endif;
  endfor;
  if rng_v[c] then
    if b > rng_hi[c] | (b = rng_hi[c] & tag[t].upto >= rng_upto[c]) then
      rng_v[c] := false;
      undefine rng_lo[c];
      undefine rng_hi[c];
      undefine rng_upto[c];
    endif;
  endif;
  for i: 0..NT-2 do
    if i + 1 < ordn[c] then ord[c][i] := ord[c][i+1]; endif;
  endfor;
  ordn[c] := ordn[c] - 1;
  undefine ord[c][ordn[c]];
  undefine tag[t];
  undefine unp;
  undefine unp_pos;
  undefine unp_bad;
end;

rule "unpack unit"
  !isundefined(unp)
==>
var t: tag_t;
var c: cls_t;
var b: blk_t;
var u: pos_t;
var f: fid_t;
var stalled: boolean;
var skipping: boolean;
begin
  t := unp;
  c := tag[t].cls;
  b := tag[t].blk;
  u := unp_pos;
  stalled := false;

  -- skip run ends at the first record of a later good block
  skipping := skip[c];
  if skip[c] & !unp_bad & b > skip_blk[c] & first_record(c, b) = u then
    end_skip(c);
    skipping := false;
  endif;

  if skipping then
    if pk[c][u].part = 0 then
      frame[pk[c][u].fid].lost := true;
      frame[pk[c][u].fid].done := true;
    endif;
    skipped[c] := skipped[c] + 1;
  elsif unp_bad then
    if w1_holds(c) & w1st[c] = W1_OPEN then
      -- tail of a frame with a good header: delivered flagged
      if pk[c][u].part != 1 | pk[c][u].fid != w1fid[c] then error "bad block tail mismatch"; endif;
      frame[w1fid[c]].flagged := true;
      w1st[c] := W1_DONE;
    else
      -- record header in a bad block: skip
      if pk[c][u].part != 0 then error "bad block parse lost"; endif;
      skip[c] := true;
      skip_blk[c] := b;
      skipped[c] := 1;
      frame[pk[c][u].fid].lost := true;
      frame[pk[c][u].fid].done := true;
    endif;
  else
    if isundefined(tag[t].data[u - b * BU].fid) then
      error "stale ring data read as a record";
    endif;
    if tag[t].data[u - b * BU].fid != pk[c][u].fid | tag[t].data[u - b * BU].part != pk[c][u].part then
      error "ring data differs from what was packed";
    endif;
    f := tag[t].data[u - b * BU].fid;
    if tag[t].data[u - b * BU].part = 0 then
      if w1_holds(c) then
        if w1st[c] = W1_OPEN then error "record start inside an open frame"; endif;
        stalled := true;
      elsif w0_holds(c) then
        stalled := true;
      else
        w1fid[c] := f;
        if frame[f].size = 1 then w1st[c] := W1_DONE; else w1st[c] := W1_OPEN; endif;
      endif;
    else
      if !w1_holds(c) then error "record tail without its head"; endif;
      if w1st[c] != W1_OPEN | w1fid[c] != f then error "record tail of another frame"; endif;
      w1st[c] := W1_DONE;
    endif;
  endif;

  if !stalled then
    unp_pos := u + 1;
    if unp_pos = tag[t].upto then
      finish_burst(t, c, b);
    endif;
  endif;
end;

ruleset c: cls_t do
  rule "writer 1 append"
    !isundefined(w1st[c]) & w1st[c] = W1_DONE
  ==>
  var f: fid_t;
  begin
    f := w1fid[c];
    append(c, f);
    ret[c] := ret[c] + frame[f].size;
    undefine w1st[c];
    undefine w1fid[c];
  end;
endruleset;

-- PROPERTIES

invariant "one writer per class tail"
  forall c: cls_t do !(w0_holds(c) & w1_holds(c)) end;

invariant "a class with ring frames in flight stays in spill mode"
  forall f: fid_t do
    !isundefined(frame[f].cls) ->
      ((frame[f].path = RING & !frame[f].done & !frame[f].err) -> spill[frame[f].cls])
  end;

invariant "returned charge never passes sent charge"
  forall c: cls_t do ret[c] <= sent[c] end;

invariant "only frames touched by an error are flagged or lost"
  (werr = 0 & rerr = 0) -> forall f: fid_t do
    !isundefined(frame[f].cls) -> (!frame[f].flagged & !frame[f].lost)
  end;

liveness "every frame delivered and every class out of spill mode"
  next_fid = NF + 1 & isundefined(open_fid) &
  (forall f: fid_t do frame[f].done end) &
  (forall c: cls_t do !spill[c] end);
