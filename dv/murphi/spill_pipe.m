-- adm_s2l steering stage, its count pipeline and the pool B writer locks, cycle by cycle.

const
  NC: 2;              -- classes
  NF: 3;              -- frames in a run
  MAXC: 6;            -- charge units one class can send in a run
  OPEN_EOF: 1;        -- 1: a frame whose EOF beat is on i_in still counts as open, 0: it does not
  EOF_GUARD: 1;       -- 1: the clear waits a cycle after a spilled EOF, 0: it does not

type
  cls_t: 0..NC-1;
  fid_t: 1..NF;
  fcnt_t: 0..NF;
  chg_t: 0..MAXC;
  size_t: 1..2;
  path_t: enum { POOL, RING };
  w1act_t: 0..2*NC;   -- 0 idle, 1..NC writer 1 takes a frame of class a-1, then append of class a-NC-1

var
  -- FRAMES
  fcls: array [fid_t] of cls_t;
  fsize: array [fid_t] of size_t;
  fpath: array [fid_t] of path_t;
  fdone: array [fid_t] of boolean;
  next_fid: 1..NF+1;
  cur: fid_t;                              -- two-beat frame whose EOF beat comes next

  -- ADM_S2L STEERING STAGE AND TABLES
  spill: array [cls_t] of boolean;
  count: array [cls_t] of chg_t;           -- outstanding ring charge
  open: array [cls_t] of boolean;          -- spilled frame between SOF and EOF
  add_v: boolean;                          -- spilled EOF of the last cycle, added now
  add_c: cls_t;
  add_n: chg_t;
  sub_v: boolean;                          -- return of the last cycle, subtracted now
  sub_c: cls_t;
  sub_n: chg_t;

  -- TWO-CYCLE FORWARDING TO POOL B AND STAGING
  d1_fid: fid_t;
  d1_sof: boolean;
  d1_eof: boolean;
  d2_fid: fid_t;
  d2_sof: boolean;
  d2_eof: boolean;

  -- POOL B
  w0open: fid_t;                           -- writer 0 frame between SOF and EOF
  w0q: array [0..NF-1] of fid_t;           -- writer 0 frames waiting for append
  w0n: fcnt_t;
  w1fid: array [cls_t] of fid_t;           -- writer 1 holds the class
  last_app: array [cls_t] of fcnt_t;

  -- SPILL UNIT (ring order is checked by the message model)
  sq: array [cls_t] of array [0..NF-1] of fid_t;
  sqn: array [cls_t] of fcnt_t;
  ret_v: boolean;                          -- o_ret, one cycle after the append
  ret_c: cls_t;
  ret_n: chg_t;

function w0_holds(c: cls_t): boolean;
begin
  if !isundefined(w0open) then
    if fcls[w0open] = c then return true; endif;
  endif;
  for i: 0..NF-1 do
    if i < w0n then
      if fcls[w0q[i]] = c then return true; endif;
    endif;
  endfor;
  return false;
end;

procedure append(c: cls_t; f: fid_t);
begin
  if fdone[f] then error "frame delivered twice"; endif;
  if last_app[c] >= f then error "class order broken"; endif;
  fdone[f] := true;
  last_app[c] := f;
end;

startstate
begin
  undefine fcls;
  undefine fsize;
  undefine fpath;
  undefine fdone;
  next_fid := 1;
  undefine cur;
  for c: cls_t do
    spill[c] := false;
    count[c] := 0;
    open[c] := false;
    last_app[c] := 0;
    sqn[c] := 0;
  endfor;
  add_v := false;
  undefine add_c;
  undefine add_n;
  sub_v := false;
  undefine sub_c;
  undefine sub_n;
  undefine d1_fid;
  undefine d1_sof;
  undefine d1_eof;
  undefine d2_fid;
  undefine d2_sof;
  undefine d2_eof;
  undefine w0open;
  undefine w0q;
  w0n := 0;
  undefine w1fid;
  undefine sq;
  ret_v := false;
  undefine ret_c;
  undefine ret_n;
end;

ruleset bc: 0..NC; s: size_t; enter: boolean; w0app: boolean; w1a: w1act_t do
  rule "cycle"
    -- canonical choices only
    (bc = NC -> (s = 1 & !enter)) &
    (bc < NC -> (isundefined(cur) & next_fid <= NF)) &
    (enter -> bc < NC) &
    (w0app -> w0n > 0) &
    (w1a >= 1 & w1a <= NC -> (sqn[w1a-1] > 0 & isundefined(w1fid[w1a-1]))) &
    (w1a > NC -> !isundefined(w1fid[w1a-NC-1]))
  ==>
  var c: cls_t;
  var f: fid_t;
  var in_v: boolean;
  var in_fid: fid_t;
  var in_sof: boolean;
  var in_eof: boolean;
  var nspill: array [cls_t] of boolean;
  var ncount: array [cls_t] of chg_t;
  var nopen: array [cls_t] of boolean;
  var blocked: boolean;
  begin
    -- POOL B AND STAGING SEE THE BEAT STEERED TWO CYCLES AGO
    if !isundefined(d2_fid) then
      f := d2_fid;
      c := fcls[f];
      if fpath[f] = POOL then
        if d2_sof then
          if !isundefined(w1fid[c]) then error "writer 0 finds its class held by writer 1"; endif;
          w0open := f;
        endif;
        if d2_eof then
          w0q[w0n] := f;
          w0n := w0n + 1;
          undefine w0open;
        endif;
      else
        if d2_eof then
          sq[c][sqn[c]] := f;
          sqn[c] := sqn[c] + 1;
        endif;
      endif;
    endif;

    -- SPILL UNIT ON WRITER 1 (drain-through or refill, oldest frame of the class)
    if w1a >= 1 & w1a <= NC then
      c := w1a - 1;
      if !w0_holds(c) then
        w1fid[c] := sq[c][0];
        for i: 0..NF-2 do
          if i + 1 < sqn[c] then sq[c][i] := sq[c][i+1]; endif;
        endfor;
        sqn[c] := sqn[c] - 1;
        undefine sq[c][sqn[c]];
      endif;
    endif;

    -- POOL B WRITER 0 APPEND
    if w0app then
      f := w0q[0];
      append(fcls[f], f);
      for i: 0..NF-2 do
        if i + 1 < w0n then w0q[i] := w0q[i+1]; endif;
      endfor;
      w0n := w0n - 1;
      undefine w0q[w0n];
    endif;

    -- ADM_S2L: COUNT PIPELINE
    ncount := count;
    if add_v then ncount[add_c] := ncount[add_c] + add_n; endif;
    if sub_v then
      if ncount[sub_c] < sub_n then error "return larger than the outstanding charge"; endif;
      ncount[sub_c] := ncount[sub_c] - sub_n;
    endif;
    nspill := spill;
    nopen := open;

    -- ADM_S2L: BEAT ON I_IN AND STEERING
    in_v := false;
    if !isundefined(cur) then
      in_v := true;
      in_fid := cur;
      in_sof := false;
      in_eof := true;
      undefine cur;
    elsif bc < NC then
      in_v := true;
      in_fid := next_fid;
      fcls[in_fid] := bc;
      fsize[in_fid] := s;
      fdone[in_fid] := false;
      next_fid := next_fid + 1;
      in_sof := true;
      in_eof := s = 1;
      if s = 2 then cur := in_fid; endif;
    endif;

    if in_v then
      c := fcls[in_fid];
      if in_sof then
        if enter & !spill[c] then nspill[c] := true; endif;
        if spill[c] | enter then
          fpath[in_fid] := RING;
          nopen[c] := true;
        else
          fpath[in_fid] := POOL;
        endif;
      endif;
      if in_eof & fpath[in_fid] = RING then
        nopen[c] := false;
      endif;
    endif;

    -- ADM_S2L: CLEAR TEST, SAME STAGE AS THE SOF
    for x: cls_t do
      blocked := open[x];
      if OPEN_EOF = 0 & in_v then
        if in_eof & !in_sof & fcls[in_fid] = x then blocked := false; endif;
      endif;
      if EOF_GUARD = 1 & add_v then
        if add_c = x then blocked := true; endif;
      endif;
      if in_v then
        if in_sof & fcls[in_fid] = x & fpath[in_fid] = RING then blocked := true; endif;
      endif;
      if spill[x] & count[x] = 0 & !blocked then
        nspill[x] := false;
      endif;
    endfor;

    -- ADM_S2L: REGISTERS
    add_v := false;
    undefine add_c;
    undefine add_n;
    if in_v then
      if in_eof & fpath[in_fid] = RING then
        add_v := true;
        add_c := fcls[in_fid];
        add_n := fsize[in_fid];
      endif;
    endif;
    sub_v := ret_v;
    if ret_v then
      sub_c := ret_c;
      sub_n := ret_n;
    else
      undefine sub_c;
      undefine sub_n;
    endif;
    spill := nspill;
    count := ncount;
    open := nopen;

    -- FORWARDING DELAY
    if isundefined(d1_fid) then
      undefine d2_fid;
      undefine d2_sof;
      undefine d2_eof;
    else
      d2_fid := d1_fid;
      d2_sof := d1_sof;
      d2_eof := d1_eof;
    endif;
    if in_v then
      d1_fid := in_fid;
      d1_sof := in_sof;
      d1_eof := in_eof;
    else
      undefine d1_fid;
      undefine d1_sof;
      undefine d1_eof;
    endif;

    -- WRITER 1 APPEND, CHARGE RETURNED A CYCLE LATER
    ret_v := false;
    undefine ret_c;
    undefine ret_n;
    if w1a > NC then
      c := w1a - NC - 1;
      f := w1fid[c];
      append(c, f);
      undefine w1fid[c];
      ret_v := true;
      ret_c := c;
      ret_n := fsize[f];
    endif;
  end;
endruleset;

invariant "one writer per class tail"
  forall c: cls_t do !(w0_holds(c) & !isundefined(w1fid[c])) end;

invariant "a class with ring frames in flight stays in spill mode"
  forall f: fid_t do
    !isundefined(fpath[f]) -> ((fpath[f] = RING & !fdone[f]) -> spill[fcls[f]])
  end;

liveness "every frame delivered and every class out of spill mode"
  next_fid = NF + 1 & isundefined(cur) & isundefined(d1_fid) & isundefined(d2_fid) &
  (forall f: fid_t do fdone[f] end) &
  (forall c: cls_t do !spill[c] end);
