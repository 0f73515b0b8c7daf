-- adm_s2l steering stage, pool B writers and the spill exit by hand-over, cycle by cycle, for one class.

const
  NF: 3;              -- frames in a run
  MAXC: 6;            -- charge units the class can send in a run
  NE: NF+2;           -- append FIFO entries
  ERRORS: 1;          -- frames that may end with the error flag in a run
  GAPS: 1;            -- idle cycles inside a frame on i_in in a run
  OPEN_EOF: 1;        -- 1: a frame whose EOF beat is on i_in still counts as open, 0: it does not
  EOF_GUARD: 1;       -- 1: the idle clear waits a cycle after a spilled EOF, 0: it does not
  JOIN_INPUT: 1;      -- 1: the join request counts a frame on the staging input, 0: only stored frames
  GATE_EPOCH: 1;      -- 1: writer 1 takes a frame only of the pool's main epoch, 0: any frame
  EXIT_JOINED: 1;     -- 1: a hand-over starts only once the previous one has joined
  LOCK_APPEND: 0;     -- a tail is held from SOF to 0: the EOF beat, 1: the append
  BOUNDARY: 1;        -- epoch boundary at the first record whose epoch differs from 1: the unit's epoch, 0: the previous record's
  NEAR: 0;            -- 1: a hand-over may start with the ring not caught up, 0: only once it is

type
  fid_t: 1..NF;
  fcnt_t: 0..NF;
  chg_t: 0..MAXC;
  size_t: 1..2;
  beat_t: 0..2;
  ep_t: 0..1;
  path_t: enum { POOL, RING };
  tail_t: enum { MAIN, SIDE };
  pst_t: enum { P_OPEN, P_PEND, P_DONE };
  ekind_t: enum { E_FRAME, E_SCRAP, E_JOIN };

  entry_r: record
    kind: ekind_t;
    fid: fid_t;
    tail: tail_t;                          -- where the frame was linked when its EOF was written
  end;

var
  -- FRAMES
  fsize: array [fid_t] of size_t;
  fpath: array [fid_t] of path_t;
  fep: array [fid_t] of ep_t;
  ferr: array [fid_t] of boolean;
  ftail: array [fid_t] of tail_t;          -- writer-0 frames only
  fpst: array [fid_t] of pst_t;            -- writer-0 frames only
  fvis: array [fid_t] of boolean;          -- visible to the reader, or scrapped
  next_fid: 1..NF+1;
  cur: fid_t;                              -- two-beat frame whose EOF beat comes next
  nerr: 0..ERRORS;
  ngap: 0..GAPS;

  -- ADM_S2L STEERING STAGE AND TABLES
  spill: boolean;
  ep: ep_t;                                -- epoch, toggled at every hand-over
  count: chg_t;                            -- outstanding ring charge
  open: boolean;                           -- spilled frame between SOF and EOF
  add_v: boolean;
  add_n: chg_t;
  sub_v: boolean;
  sub_n: chg_t;
  adm_caught: boolean;                     -- caught-up bit as sampled by admission
  adm_pbep: ep_t;                          -- main epoch of pool B as sampled by admission

  -- TWO-CYCLE FORWARDING TO POOL B AND STAGING
  d1_fid: fid_t;
  d1_sof: boolean;
  d1_eof: boolean;
  d2_fid: fid_t;
  d2_sof: boolean;
  d2_eof: boolean;

  -- POOL B
  mep: ep_t;                               -- epoch of the class list
  jpend: boolean;                          -- join requested, not yet done
  pend: array [0..NE-1] of entry_r;        -- append FIFO
  pendn: 0..NE;
  side: array [0..NF-1] of fid_t;          -- side run, appended but not visible
  siden: fcnt_t;
  w1fid: fid_t;                            -- writer-1 frame between SOF and EOF
  w1beats: beat_t;                         -- its beats written
  w1ring: boolean;                         -- it came from the ring, not from staging
  w1lock: fcnt_t;                          -- writer-1 frames from SOF to append
  last_vis: fcnt_t;
  pbep_seen: ep_t;                         -- o_pb_epoch as the spill unit sees it

  -- SPILL UNIT (ring order inside the unit is the message model's job)
  stq: array [0..NF-1] of fid_t;
  steof: array [0..NF-1] of boolean;
  stn: fcnt_t;
  ring: array [0..NF-1] of fid_t;
  rpast: array [0..NF-1] of boolean;       -- ring record lies past the epoch boundary
  ringn: fcnt_t;
  bnd: boolean;                            -- an epoch boundary is recorded
  bnd_ep: ep_t;                            -- epoch of the records past it
  lastrec: ep_t;                           -- epoch of the last record packed (BOUNDARY = 0)
  w1ep: ep_t;                              -- epoch the unit hands to writer 1
  caught_r: boolean;
  ret_v: boolean;
  ret_n: chg_t;

-- HELPERS

function w0_main_held(): boolean;
begin
  for f: fid_t do
    if f < next_fid then
      if fpath[f] = POOL & !isundefined(fpst[f]) then
        if (fpst[f] = P_OPEN | (LOCK_APPEND = 1 & fpst[f] = P_PEND)) & ftail[f] = MAIN then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

function caught(): boolean;
begin
  if ringn != 0 then return false; endif;
  if !isundefined(w1fid) then
    if w1ring then return false; endif;
  endif;
  return true;
end;

-- the epoch the unit gives a ring record, from the boundary alone
function ring_ep(i: 0..NF-1): ep_t;
begin
  if rpast[i] then return bnd_ep; endif;
  return w1ep;
end;

function w1go_open(): boolean;
begin
  return w1beats > 0;
end;

-- a frame of epoch e still in the spill unit, on its way in, or open on writer 1
function unit_holds(e: ep_t; with_input: boolean): boolean;
begin
  for i: 0..NF-1 do
    if i < stn then
      if fep[stq[i]] = e then return true; endif;
    endif;
    if i < ringn then
      if ring_ep(i) = e then return true; endif;
    endif;
  endfor;
  if !isundefined(w1fid) then
    if fep[w1fid] = e then return true; endif;
  endif;
  if with_input & !isundefined(d2_fid) then
    if d2_sof & fpath[d2_fid] = RING & fep[d2_fid] = e then return true; endif;
  endif;
  return false;
end;

function ring_in_flight(): boolean;
begin
  if !isundefined(d1_fid) then
    if fpath[d1_fid] = RING then return true; endif;
  endif;
  if !isundefined(d2_fid) then
    if fpath[d2_fid] = RING then return true; endif;
  endif;
  return false;
end;

procedure make_visible(f: fid_t);
begin
  if fvis[f] then error "frame delivered twice"; endif;
  if last_vis >= f then error "class order broken"; endif;
  fvis[f] := true;
  last_vis := f;
end;

procedure push(k: ekind_t; f: fid_t; t: tail_t);
begin
  assert pendn < NE "append FIFO overflow";
  pend[pendn].kind := k;
  if k != E_JOIN then
    pend[pendn].fid := f;
    pend[pendn].tail := t;
  endif;
  pendn := pendn + 1;
end;

procedure pop_staging();
begin
  for i: 0..NF-2 do
    if i + 1 < stn then
      stq[i] := stq[i+1];
      steof[i] := steof[i+1];
    endif;
  endfor;
  stn := stn - 1;
  undefine stq[stn];
  undefine steof[stn];
end;

-- The last record packed before the run may be of either epoch. Starting
-- from epoch 0 with a last record of epoch 1 stands for the same state with
-- both bits swapped, which the first hand-over reaches.
ruleset lr: ep_t do
startstate
begin
  undefine fsize;
  undefine fpath;
  undefine fep;
  undefine ferr;
  undefine ftail;
  undefine fpst;
  undefine fvis;
  next_fid := 1;
  undefine cur;
  nerr := 0;
  ngap := 0;
  spill := false;
  ep := 0;
  count := 0;
  open := false;
  add_v := false;
  undefine add_n;
  sub_v := false;
  undefine sub_n;
  adm_caught := true;
  adm_pbep := 0;
  undefine d1_fid;
  undefine d1_sof;
  undefine d1_eof;
  undefine d2_fid;
  undefine d2_sof;
  undefine d2_eof;
  mep := 0;
  jpend := false;
  undefine pend;
  pendn := 0;
  undefine side;
  siden := 0;
  undefine w1fid;
  undefine w1beats;
  undefine w1ring;
  w1lock := 0;
  last_vis := 0;
  pbep_seen := 0;
  undefine stq;
  undefine steof;
  stn := 0;
  undefine ring;
  undefine rpast;
  ringn := 0;
  bnd := false;
  undefine bnd_ep;
  if BOUNDARY = 0 then lastrec := lr; else undefine lastrec; endif;
  w1ep := 0;
  caught_r := true;
  ret_v := false;
  undefine ret_n;
end;
endruleset;

-- act: 0 nothing, 1 pack the staged head, 2 drain it through, 3 unpack the ring head
ruleset sof: boolean; s: size_t; enter: boolean; e: boolean; act: 0..3; w1go: boolean;
        popgo: boolean; jgo: boolean; gap: boolean do
  rule "cycle"
    -- canonical choices only
    (!sof -> (s = 1 & !enter)) &
    (sof -> (isundefined(cur) & next_fid <= NF)) &
    (gap -> (!isundefined(cur) & !sof & !e & ngap < GAPS)) &
    (e -> (nerr < ERRORS & ((sof & s = 1) | !isundefined(cur)))) &
    (act = 1 -> (stn > 0 & steof[0])) &
    (act = 2 -> (stn > 0 & steof[0] & isundefined(w1fid))) &
    (act = 3 -> (ringn > 0 & isundefined(w1fid))) &
    (w1go -> !isundefined(w1fid)) &
    (popgo -> pendn > 0) &
    (jgo -> jpend)
  ==>
  var f: fid_t;
  var w0beat: boolean;
  var joined: boolean;
  var in_v: boolean;
  var in_fid: fid_t;
  var in_sof: boolean;
  var in_eof: boolean;
  var nspill: boolean;
  var nep: ep_t;
  var ncount: chg_t;
  var nopen: boolean;
  var blocked: boolean;
  var exit: boolean;
  var ncaught: boolean;
  var req: boolean;
  var nret_v: boolean;
  var nret_n: chg_t;
  var side_eof: boolean;
  var older_app: boolean;
  var side_open: boolean;
  begin
    -- SPILL UNIT: JOIN REQUEST (registered, pool B sees it next cycle)
    req := w1ep != ep & !unit_holds(w1ep, JOIN_INPUT = 1);

    -- POOL B WRITER 0 AND STAGING INPUT (beats steered two cycles ago)
    w0beat := false;
    side_eof := false;
    older_app := false;
    if !isundefined(d2_fid) then
      f := d2_fid;
      if fpath[f] = POOL then
        w0beat := true;
        if d2_sof then
          if fep[f] != mep then ftail[f] := SIDE; else ftail[f] := MAIN; endif;
          if ftail[f] = MAIN & ((!isundefined(w1fid) & w1go_open()) | (LOCK_APPEND = 1 & w1lock > 0)) then
            error "writer 0 finds its class tail held by writer 1";
          endif;
          fpst[f] := P_OPEN;
        endif;
        if d2_eof then
          side_eof := ftail[f] = SIDE;
          if ferr[f] then push(E_SCRAP, f, ftail[f]); else push(E_FRAME, f, ftail[f]); endif;
          fpst[f] := P_PEND;
        endif;
      else
        if d2_sof then
          stq[stn] := f;
          steof[stn] := false;
          stn := stn + 1;
        endif;
        if d2_eof then
          for i: 0..NF-1 do
            if i < stn then
              if stq[i] = f then steof[i] := true; endif;
            endif;
          endfor;
          if ferr[f] then
            -- staging discards an errored frame
            assert stq[stn-1] = f "errored frame not at the staging tail";
            stn := stn - 1;
            undefine stq[stn];
            undefine steof[stn];
            fvis[f] := true;
          endif;
        endif;
      endif;
    endif;

    -- SPILL UNIT: PACKER, DRAIN-THROUGH AND UNPACKER
    if act = 1 then
      f := stq[0];
      if !bnd & ((BOUNDARY = 1 & fep[f] != w1ep) | (BOUNDARY = 0 & fep[f] != lastrec)) then
        cover "epoch boundary recorded" true;
        bnd := true;
        bnd_ep := fep[f];
      endif;
      if BOUNDARY = 0 then lastrec := fep[f]; endif;
      ring[ringn] := f;
      rpast[ringn] := bnd;
      ringn := ringn + 1;
      pop_staging();
    elsif act = 2 then
      f := stq[0];
      if caught_r & (GATE_EPOCH = 0 | fep[f] = pbep_seen) then
        w1fid := f;
        w1beats := 0;
        w1ring := false;
        pop_staging();
      endif;
    elsif act = 3 then
      -- refill stops at the boundary until the pool's epoch is that of the
      -- records past it, and the writer-1 gate uses the epoch the unit
      -- derives from the boundary, since a record carries none
      f := ring[0];
      if (GATE_EPOCH = 0 | ring_ep(0) = pbep_seen) then
        w1fid := f;
        w1beats := 0;
        w1ring := true;
        for i: 0..NF-2 do
          if i + 1 < ringn then
            ring[i] := ring[i+1];
            rpast[i] := rpast[i+1];
          endif;
        endfor;
        ringn := ringn - 1;
        undefine ring[ringn];
        undefine rpast[ringn];
      endif;
    endif;

    -- POOL B JOIN (takes the write port in a cycle without a writer-0 beat)
    joined := false;
    if jgo & !w0beat then
      if !isundefined(w1fid) then
        if w1beats > 0 then error "join inside a writer-1 frame"; endif;
      endif;
      side_open := false;
      for g: fid_t do
        if g < next_fid then
          if fpath[g] = POOL & !isundefined(fpst[g]) then
            if fpst[g] = P_OPEN & ftail[g] = SIDE then side_open := true; endif;
          endif;
        endif;
      endfor;
      cover "join with a side-run frame open" side_open;
      mep := 1 - mep;
      for g: fid_t do
        if g < next_fid then
          if fpath[g] = POOL & !isundefined(ftail[g]) then
            if ftail[g] = SIDE then ftail[g] := MAIN; endif;
          endif;
        endif;
      endfor;
      push(E_JOIN, 1, MAIN);
      jpend := false;
      joined := true;
    endif;

    -- POOL B WRITER 1 (after writer 0 and the join)
    if w1go & !w0beat & !joined then
      f := w1fid;
      if w1beats = 0 then
        if w0_main_held() then error "writer 1 finds its class tail held by writer 0"; endif;
        if fep[f] != mep then error "writer-1 frame outside the epoch of the class list"; endif;
        w1lock := w1lock + 1;
      endif;
      w1beats := w1beats + 1;
      if w1beats = fsize[f] then
        push(E_FRAME, f, MAIN);
        undefine w1fid;
        undefine w1beats;
        undefine w1ring;
      endif;
    endif;

    -- POOL B APPEND, CHARGE RETURNED A CYCLE LATER
    nret_v := false;
    if popgo then
      if pend[0].kind = E_JOIN then
        for i: 0..NF-1 do
          if i < siden then make_visible(side[i]); endif;
        endfor;
        undefine side;
        siden := 0;
      else
        f := pend[0].fid;
        if fpath[f] = RING then
          make_visible(f);
          older_app := fep[f] != ep;
          w1lock := w1lock - 1;
          nret_v := true;
          nret_n := fsize[f];
        else
          fpst[f] := P_DONE;
          if pend[0].kind = E_SCRAP then
            cover "errored side-run frame" pend[0].tail = SIDE;
            fvis[f] := true;
          elsif pend[0].tail = SIDE then
            side[siden] := f;
            siden := siden + 1;
          else
            make_visible(f);
          endif;
        endif;
      endif;
      for i: 0..NE-2 do
        if i + 1 < pendn then pend[i] := pend[i+1]; endif;
      endfor;
      pendn := pendn - 1;
      undefine pend[pendn];
    endif;

    cover "older append in the cycle of a side-run EOF" older_app & side_eof;

    -- ADM_S2L: COUNT PIPELINE
    ncount := count;
    if add_v then ncount := ncount + add_n; endif;
    if sub_v then
      if ncount < sub_n then error "return larger than the outstanding charge"; endif;
      ncount := ncount - sub_n;
    endif;
    nspill := spill;
    nep := ep;
    nopen := open;

    -- ADM_S2L: BEAT ON I_IN AND STEERING
    in_v := false;
    exit := false;
    if gap then
      ngap := ngap + 1;
    elsif !isundefined(cur) then
      in_v := true;
      in_fid := cur;
      in_sof := false;
      in_eof := true;
      undefine cur;
    elsif sof then
      in_v := true;
      in_fid := next_fid;
      fsize[in_fid] := s;
      fvis[in_fid] := false;
      next_fid := next_fid + 1;
      in_sof := true;
      in_eof := s = 1;
      if s = 2 then cur := in_fid; endif;
    endif;

    if in_v then
      f := in_fid;
      if in_sof then
        if spill & !enter & adm_caught & (EXIT_JOINED = 0 | adm_pbep = ep) then
          -- hand-over: this frame and all later ones go to pool B
          exit := true;
          cover "hand-over with a spilled frame still in admission" ring_in_flight();
          nspill := false;
          nep := 1 - ep;
          fpath[f] := POOL;
        elsif spill | enter then
          cover "re-entry before the join" !spill & mep != ep;
          nspill := true;
          fpath[f] := RING;
          nopen := true;
        else
          fpath[f] := POOL;
        endif;
        fep[f] := nep;
      endif;
      if in_eof then
        ferr[f] := e;
        if e then nerr := nerr + 1; endif;
        if fpath[f] = RING then nopen := false; endif;
      endif;
    endif;

    -- ADM_S2L: IDLE CLEAR, SAME STAGE AS THE SOF
    blocked := open;
    if OPEN_EOF = 0 & in_v then
      if in_eof & !in_sof then blocked := false; endif;
    endif;
    if EOF_GUARD = 1 & add_v then blocked := true; endif;
    if in_v then
      if in_sof & fpath[in_fid] = RING then blocked := true; endif;
    endif;
    if spill & !exit & count = 0 & !blocked then
      cover "idle clear" true;
      nspill := false;
    endif;

    -- ADM_S2L: REGISTERS
    add_v := false;
    undefine add_n;
    if in_v then
      if in_eof & fpath[in_fid] = RING & !ferr[in_fid] then
        add_v := true;
        add_n := fsize[in_fid];
      endif;
    endif;
    sub_v := ret_v;
    if ret_v then sub_n := ret_n; else undefine sub_n; endif;
    ret_v := nret_v;
    if nret_v then ret_n := nret_n; else undefine ret_n; endif;
    spill := nspill;
    ep := nep;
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

    cover "SOF in the cycle of a join request" req & sof;

    -- REGISTERED STATUS BETWEEN THE UNITS
    if req then
      jpend := true;
      w1ep := 1 - w1ep;
    endif;
    ncaught := caught();
    adm_caught := caught_r | NEAR = 1;     -- drain-through keeps the exact bit
    caught_r := ncaught;
    adm_pbep := mep;
    pbep_seen := mep;

    -- BOUNDARY RETIRED ONCE THE POOL HAS JOINED
    if bnd then
      if pbep_seen = bnd_ep then
        bnd := false;
        undefine bnd_ep;
        for i: 0..NF-1 do
          if i < ringn then rpast[i] := false; endif;
        endfor;
      endif;
    endif;
  end;
endruleset;

invariant "one writer per class tail"
  !(w0_main_held() & !isundefined(w1fid) & w1beats > 0);

invariant "at most one hand-over in progress"
  (w1ep = ep | w1ep = mep) & (jpend -> w1ep != mep);

liveness "every frame delivered and the class out of spill mode"
  next_fid = NF + 1 & isundefined(cur) & isundefined(d1_fid) & isundefined(d2_fid) &
  (forall f: fid_t do fvis[f] end) & !spill & mep = ep & !jpend & pendn = 0;
