-- wt_dma completion pipeline against the timeout and abort logic, one rule per clock

const
  NCH   : 2;             -- channels
  NIDX  : 2;             -- tag indexes
  NGEN  : 2;             -- generation wrap belongs to the message model
  NPART : 2;             -- split completions per read
  JOB   : 2;             -- reads per channel run
  QUOTA : 2;             -- tags a channel may hold
  TMO   : 1;             -- completion timeout, ticks
  QP    : 2;             -- quarantine, ticks
  LATE  : 2;             -- the host answers within LATE ticks of the request

type
  ch_t   : 0..NCH-1;
  chx_t  : 0..NCH;       -- NCH means none
  idx_t  : 0..NIDX-1;
  idxx_t : 0..NIDX;      -- NIDX means none
  gen_t  : 0..NGEN-1;
  left_t : 0..NPART;
  part_t : 0..NPART-1;
  ser_t  : 0..JOB-1;
  qn_t   : 0..QUOTA;
  qpos_t : 0..QUOTA-1;
  out_t  : 0..QUOTA;
  kind_t : enum { K_SC, K_EP, K_MAL };
  tst_t  : enum { T_FREE, T_LIVE, T_QUAR };
  cst_t  : enum { C_IDLE, C_RUN, C_DRAIN };

  -- tag table, flops
  tag_t : record
    st     : tst_t;
    held   : boolean;
    gen    : gen_t;
    owner  : ch_t;
    ser    : ser_t;      -- ghost
    left   : left_t;
    err    : boolean;
    timer  : 0..TMO;
    qtimer : 0..TMO+QP;
  end;

  host_t : record
    live : boolean;
    ch   : ch_t;
    ser  : ser_t;
    next : part_t;
    age  : 0..LATE;
  end;

  slot_t : record
    used  : boolean;
    ch    : ch_t;
    ser   : ser_t;
    parts : left_t;
  end;

  -- channel table
  chan_t : record
    st     : cst_t;
    issued : 0..JOB;
    abort  : boolean;
    err    : boolean;
    q      : array [qpos_t] of idx_t;    -- drain queue, issue order
    qn     : qn_t;
    out    : out_t;                      -- tags issued and not yet retired
    dlv    : 0..JOB;                     -- ghost
  end;

  -- stage 1 register, the arriving completion
  cpl_t : record
    valid : boolean;
    idx   : idx_t;
    gen   : gen_t;
    kind  : kind_t;
    ch    : ch_t;        -- ghost, true requester
    ser   : ser_t;       -- ghost
    part  : part_t;      -- ghost
  end;

  -- stage 2 register, the completion and the fields read in stage 1
  s2_t : record
    valid : boolean;
    cpl   : cpl_t;
    hit   : boolean;
    left  : left_t;
    err   : boolean;
  end;

var
  tag  : array [idx_t] of tag_t;
  host : array [idx_t] of array [gen_t] of host_t;
  slot : array [idx_t] of slot_t;
  chan : array [ch_t] of chan_t;
  s1   : cpl_t;
  s2   : s2_t;
  done : array [ch_t] of array [ser_t] of boolean;   -- ghost, read retired

procedure host_clear(i : idx_t; g : gen_t);
begin
  host[i][g].live := false;
  undefine host[i][g].ch;
  undefine host[i][g].ser;
  undefine host[i][g].next;
  undefine host[i][g].age;
end;

procedure s1_clear();
begin
  s1.valid := false;
  undefine s1.idx;
  undefine s1.gen;
  undefine s1.kind;
  undefine s1.ch;
  undefine s1.ser;
  undefine s1.part;
end;

procedure s2_clear();
begin
  s2.valid := false;
  undefine s2.cpl;
  undefine s2.hit;
  undefine s2.left;
  undefine s2.err;
end;

procedure ghost_retire(c : ch_t; s : ser_t);
begin
  assert !done[c][s] "tag retired twice";
  done[c][s] := true;
end;

function lowest_free() : idxx_t;
var r : idxx_t;
begin
  r := NIDX;
  for i : idx_t do
    if r = NIDX & tag[i].st = T_FREE & !tag[i].held then
      r := i;
    endif;
  endfor;
  return r;
end;

function issue_ok(c : ch_t) : boolean;
begin
  return chan[c].st = C_RUN & chan[c].issued < JOB & chan[c].qn < QUOTA & lowest_free() != NIDX;
end;

function timing() : boolean;
begin
  return exists i : idx_t do tag[i].st != T_FREE endexists
    | exists i : idx_t do exists g : gen_t do host[i][g].live endexists endexists;
end;

function live_of(c : ch_t) : out_t;
var n : out_t;
begin
  n := 0;
  for i : idx_t do
    if tag[i].st = T_LIVE then
      if tag[i].owner = c then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

startstate
  for i : idx_t do
    tag[i].st := T_FREE;
    tag[i].held := false;
    tag[i].gen := 0;
    undefine tag[i].owner;
    undefine tag[i].ser;
    undefine tag[i].left;
    undefine tag[i].err;
    undefine tag[i].timer;
    undefine tag[i].qtimer;
    for g : gen_t do
      host_clear(i, g);
    endfor;
    slot[i].used := false;
    undefine slot[i].ch;
    undefine slot[i].ser;
    undefine slot[i].parts;
  endfor;
  for c : ch_t do
    chan[c].st := C_IDLE;
    undefine chan[c].issued;
    chan[c].abort := false;
    chan[c].err := false;
    undefine chan[c].q;
    chan[c].qn := 0;
    chan[c].out := 0;
    undefine chan[c].dlv;
    for s : ser_t do
      done[c][s] := false;
    endfor;
  endfor;
  s1_clear();
  s2_clear();
endstartstate;

-- One firing is one clock edge. A cycle has at most one input: an arriving
-- completion, the timer tick, or a register command (issue or abort for a
-- channel). The pipeline, the timeout, the drain and the channel logic act on
-- every edge. Every block computes from the registers as they were before the
-- edge (t0, c0, p1, p2) unless it says otherwise.
procedure clock(ai : idxx_t; ag : gen_t; k : kind_t; tk : boolean; ab : chx_t; isc : chx_t);
var
  t0   : array [idx_t] of tag_t;
  c0   : array [ch_t] of chan_t;
  p1   : cpl_t;
  p2   : s2_t;
  i    : idx_t;
  c    : ch_t;
  g    : gen_t;
  rd   : tag_t;
  h    : host_t;
  inc  : array [ch_t] of 0..1;
  dec  : array [ch_t] of 0..NIDX;
  fail : array [ch_t] of boolean;
begin
  t0 := tag;
  c0 := chan;
  p1 := s1;
  p2 := s2;
  for y : ch_t do
    inc[y] := 0;
    dec[y] := 0;
    fail[y] := false;
  endfor;

  -- STAGE 2
  if p2.valid & p2.hit then
    i := p2.cpl.idx;
    c := p2.cpl.ch;
    assert p2.cpl.part = NPART - p2.left "completion out of address order";
    switch p2.cpl.kind
    case K_SC, K_EP:
      assert slot[i].used & slot[i].ch = c & slot[i].ser = p2.cpl.ser & slot[i].parts = p2.cpl.part
        "data landed in another request's slot";
      slot[i].parts := slot[i].parts + 1;
      tag[i].left := p2.left - 1;
      tag[i].err := p2.err | p2.cpl.kind = K_EP;
      if p2.cpl.kind = K_EP then
        fail[c] := true;
      endif;
      if p2.left = 1 then
        tag[i].st := T_FREE;
        ghost_retire(c, p2.cpl.ser);
        dec[c] := dec[c] + 1;
      endif;
    case K_MAL:
      tag[i].st := T_QUAR;
      tag[i].err := true;
      tag[i].qtimer := TMO + QP;
      ghost_retire(c, p2.cpl.ser);
      dec[c] := dec[c] + 1;
      fail[c] := true;
    endswitch;
  endif;

  -- STAGE 1, the stage 2 write of this edge is forwarded
  if p1.valid then
    rd := tag[p1.idx];
    s2.valid := true;
    s2.cpl := p1;
    s2.hit := rd.st = T_LIVE & rd.gen = p1.gen;
    if s2.hit then
      assert rd.owner = p1.ch & rd.ser = p1.ser "completion matched another request";
      s2.left := rd.left;
      s2.err := rd.err;
    else
      undefine s2.left;
      undefine s2.err;
    endif;
  else
    s2_clear();
  endif;

  -- ARRIVAL
  if ai != NIDX then
    h := host[ai][ag];
    s1.valid := true;
    s1.idx := ai;
    s1.gen := ag;
    s1.kind := k;
    s1.ch := h.ch;
    s1.ser := h.ser;
    s1.part := h.next;
    if h.next = NPART - 1 then
      host_clear(ai, ag);
    else
      host[ai][ag].next := h.next + 1;
    endif;
  else
    s1_clear();
  endif;

  -- TIMEOUT, deferred while a completion of the index is in stage 1 or 2
  for j : idx_t do
    if t0[j].st = T_LIVE & t0[j].timer = 0
       & !(p1.valid & p1.idx = j) & !(p2.valid & p2.cpl.idx = j) then
      tag[j].st := T_QUAR;
      tag[j].err := true;
      tag[j].qtimer := QP;
      ghost_retire(t0[j].owner, t0[j].ser);
      dec[t0[j].owner] := dec[t0[j].owner] + 1;
      fail[t0[j].owner] := true;
    endif;
  endfor;

  -- TICK
  if tk then
    for j : idx_t do
      if t0[j].st = T_LIVE & t0[j].timer > 0 then
        tag[j].timer := t0[j].timer - 1;
      elsif t0[j].st = T_QUAR then
        if t0[j].qtimer = 1 then
          tag[j].st := T_FREE;
          undefine tag[j].qtimer;
        else
          tag[j].qtimer := t0[j].qtimer - 1;
        endif;
      endif;
      for y : gen_t do
        if host[j][y].live then
          if host[j][y].age = LATE then
            host_clear(j, y);
          else
            host[j][y].age := host[j][y].age + 1;
          endif;
        endif;
      endfor;
    endfor;
  endif;

  -- DRAIN, one head per channel when its tag has retired
  for y : ch_t do
    if c0[y].qn > 0 then
      i := c0[y].q[0];
      if t0[i].st != T_LIVE then
        assert t0[i].held "drain of an index the channel does not hold";
        if c0[y].st = C_RUN & !t0[i].err then
          assert slot[i].used & slot[i].ch = y & slot[i].ser = c0[y].dlv & slot[i].parts = NPART
            "data delivered out of issue order or from another request";
          chan[y].dlv := c0[y].dlv + 1;
        endif;
        tag[i].held := false;
        undefine tag[i].owner;
        undefine tag[i].ser;
        undefine tag[i].left;
        undefine tag[i].err;
        undefine tag[i].timer;
        slot[i].used := false;
        undefine slot[i].ch;
        undefine slot[i].ser;
        undefine slot[i].parts;
        for p : qpos_t do
          if p + 1 < c0[y].qn then
            chan[y].q[p] := c0[y].q[p + 1];
          endif;
        endfor;
        undefine chan[y].q[c0[y].qn - 1];
        chan[y].qn := c0[y].qn - 1;
      endif;
    endif;
  endfor;

  -- ISSUE, lowest free index
  if isc != NCH then
    i := lowest_free();
    c := isc;
    g := (t0[i].gen + 1) % NGEN;
    assert !host[i][g].live "tag reissued while a completion of its earlier use is in flight";
    assert !slot[i].used "slot reissued before its data was drained";
    tag[i].st := T_LIVE;
    tag[i].held := true;
    tag[i].gen := g;
    tag[i].owner := c;
    tag[i].ser := c0[c].issued;
    tag[i].left := NPART;
    tag[i].err := false;
    tag[i].timer := TMO;
    host[i][g].live := true;
    host[i][g].ch := c;
    host[i][g].ser := c0[c].issued;
    host[i][g].next := 0;
    host[i][g].age := 0;
    slot[i].used := true;
    slot[i].ch := c;
    slot[i].ser := c0[c].issued;
    slot[i].parts := 0;
    chan[c].q[chan[c].qn] := i;
    chan[c].qn := chan[c].qn + 1;
    chan[c].issued := c0[c].issued + 1;
    inc[c] := 1;
  endif;

  -- CHANNELS
  for y : ch_t do
    chan[y].out := c0[y].out + inc[y] - dec[y];

    if c0[y].st = C_IDLE then
      chan[y].st := C_RUN;
      chan[y].issued := 0;
      chan[y].dlv := 0;
      for s : ser_t do
        done[y][s] := false;
      endfor;
    elsif c0[y].st = C_RUN & c0[y].issued = JOB & c0[y].qn = 0 & c0[y].out = 0 then
      for s : ser_t do
        assert done[y][s] "run finished before every read retired";
      endfor;
      chan[y].st := C_IDLE;
      undefine chan[y].issued;
      undefine chan[y].dlv;
    elsif c0[y].st = C_DRAIN & c0[y].qn = 0 & c0[y].out = 0 then
      assert forall j : idx_t do !(t0[j].st = T_LIVE & t0[j].owner = y) endforall
        & !(p2.valid & p2.hit & p2.cpl.ch = y)
        "status reported before every tag of the channel retired";
      cover "abort reported after a timeout" c0[y].abort & c0[y].err;
      chan[y].st := C_IDLE;
      chan[y].abort := false;
      chan[y].err := false;
      undefine chan[y].issued;
      undefine chan[y].dlv;
    elsif c0[y].st = C_RUN & (fail[y] | ab = y) then
      chan[y].st := C_DRAIN;
      chan[y].err := fail[y];
      chan[y].abort := ab = y;
    elsif c0[y].st = C_DRAIN & fail[y] then
      chan[y].err := true;
    endif;
  endfor;

  cover "timeout deferred behind stage 2"
    exists j : idx_t do t0[j].st = T_LIVE & t0[j].timer = 0 & p2.valid & p2.cpl.idx = j endexists;
  cover "back-to-back completions of one index forwarded"
    p1.valid & p2.valid & p2.hit & p1.idx = p2.cpl.idx;
end;

rule "edge"
true
==>
begin
clock(NIDX, 0, K_SC, false, NCH, NCH);
end;

rule "edge, tick"
timing()
==>
begin
clock(NIDX, 0, K_SC, true, NCH, NCH);
end;

ruleset i : idx_t; g : gen_t; k : kind_t do
rule "edge, completion arrives"
  host[i][g].live
==>
begin
  clock(i, g, k, false, NCH, NCH);
end;
endruleset;

ruleset c : ch_t do
  rule "edge, issue"
    issue_ok(c)
  ==>
  begin
    clock(NIDX, 0, K_SC, false, NCH, c);
  end;

  rule "edge, abort"
    chan[c].st = C_RUN
  ==>
  begin
    clock(NIDX, 0, K_SC, false, c, NCH);
  end;
endruleset;

-- PROPERTIES

invariant "outstanding count equals live tags"
  forall c : ch_t do chan[c].out = live_of(c) endforall;
