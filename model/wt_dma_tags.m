-- wt_dma read tag protocol, message level

const
  NCH   : 2;             -- channels
  NIDX  : 2;             -- tag indexes, one reorder slot each
  NGEN  : 4;             -- two-bit generation
  NPART : 2;             -- split completions per read
  JOB   : 2;             -- reads per channel run
  QUOTA : 2;             -- tags a channel may hold
  TMO   : 1;             -- completion timeout, ticks
  QP    : 2;             -- quarantine, ticks
  LATE  : 2;             -- the host answers within LATE ticks of the request (safe below TMO + QP)

type
  ch_t   : 0..NCH-1;
  idx_t  : 0..NIDX-1;
  gen_t  : 0..NGEN-1;
  left_t : 0..NPART;
  part_t : 0..NPART-1;
  ser_t  : 0..JOB-1;
  qn_t   : 0..QUOTA;
  qpos_t : 0..QUOTA-1;
  kind_t : enum { K_SC, K_EP, K_URCA, K_MAL };
  tst_t  : enum { T_FREE, T_LIVE, T_QUAR };
  cst_t  : enum { C_IDLE, C_RUN, C_DRAIN, C_REPORT };
  qst_t  : enum { Q_WAIT, Q_OK, Q_ERR };

  tag_t : record
    st     : tst_t;
    held   : boolean;      -- slot still listed in the owner's drain queue
    gen    : gen_t;        -- generation of the last issue
    owner  : ch_t;
    ser    : ser_t;        -- ghost, read number within the run
    left   : left_t;
    err    : boolean;
    timer  : 0..TMO;
    qtimer : 0..TMO+QP;
  end;

  -- ghost view of one outstanding read at the host
  host_t : record
    live : boolean;
    ch   : ch_t;
    ser  : ser_t;
    next : part_t;
    age  : 0..LATE;
  end;

  -- ghost contents of a reorder slot
  slot_t : record
    used  : boolean;
    ch    : ch_t;
    ser   : ser_t;
    parts : left_t;
  end;

  qent_t : record
    idx : idx_t;
    ser : ser_t;
    st  : qst_t;
  end;

  chan_t : record
    st     : cst_t;
    issued : 0..JOB;
    abort  : boolean;
    err    : boolean;
    q      : array [qpos_t] of qent_t;   -- issue order
    qn     : qn_t;
    dlv    : 0..JOB;                     -- ghost, next read to deliver
  end;

var
  tag  : array [idx_t] of tag_t;
  host : array [idx_t] of array [gen_t] of host_t;
  slot : array [idx_t] of slot_t;
  chan : array [ch_t] of chan_t;

procedure retire_fields(i : idx_t);
begin
  undefine tag[i].owner;
  undefine tag[i].ser;
  undefine tag[i].left;
  undefine tag[i].err;
  undefine tag[i].timer;
end;

procedure host_clear(i : idx_t; g : gen_t);
begin
  host[i][g].live := false;
  undefine host[i][g].ch;
  undefine host[i][g].ser;
  undefine host[i][g].next;
  undefine host[i][g].age;
end;

-- mark the read retired in its channel's queue, exactly once
procedure retire(c : ch_t; i : idx_t; s : qst_t);
var found : 0..QUOTA;
begin
  found := 0;
  for p : qpos_t do
    if p < chan[c].qn then
      if chan[c].q[p].idx = i & chan[c].q[p].st = Q_WAIT then
        chan[c].q[p].st := s;
        found := found + 1;
      endif;
    endif;
  endfor;
  assert found = 1 "tag retired twice or by a channel that does not own it";
end;

procedure chan_fail(c : ch_t);
begin
  chan[c].err := true;
  if chan[c].st = C_RUN then
    chan[c].st := C_DRAIN;
  endif;
end;

procedure pop(c : ch_t);
var i : idx_t;
begin
  i := chan[c].q[0].idx;
  tag[i].held := false;
  slot[i].used := false;
  undefine slot[i].ch;
  undefine slot[i].ser;
  undefine slot[i].parts;
  for p : qpos_t do
    if p + 1 < chan[c].qn then
      chan[c].q[p] := chan[c].q[p + 1];
    endif;
  endfor;
  undefine chan[c].q[chan[c].qn - 1];
  chan[c].qn := chan[c].qn - 1;
end;

startstate
  for i : idx_t do
    tag[i].st := T_FREE;
    tag[i].held := false;
    tag[i].gen := 0;
    retire_fields(i);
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
    undefine chan[c].dlv;
  endfor;
endstartstate;

-- REQUESTER

ruleset c : ch_t; i : idx_t do
  rule "issue"
    chan[c].st = C_RUN & chan[c].issued < JOB & chan[c].qn < QUOTA
    & tag[i].st = T_FREE & !tag[i].held
  ==>
  var g : gen_t;
  begin
    g := (tag[i].gen + 1) % NGEN;
    assert !host[i][g].live "tag reissued while a completion of its earlier use is in flight";
    assert !slot[i].used "slot reissued before its data was drained";

    tag[i].st := T_LIVE;
    tag[i].held := true;
    tag[i].gen := g;
    tag[i].owner := c;
    tag[i].ser := chan[c].issued;
    tag[i].left := NPART;
    tag[i].err := false;
    tag[i].timer := TMO;

    host[i][g].live := true;
    host[i][g].ch := c;
    host[i][g].ser := chan[c].issued;
    host[i][g].next := 0;
    host[i][g].age := 0;

    slot[i].used := true;
    slot[i].ch := c;
    slot[i].ser := chan[c].issued;
    slot[i].parts := 0;

    chan[c].q[chan[c].qn].idx := i;
    chan[c].q[chan[c].qn].ser := chan[c].issued;
    chan[c].q[chan[c].qn].st := Q_WAIT;
    chan[c].qn := chan[c].qn + 1;
    chan[c].issued := chan[c].issued + 1;
  end;
endruleset;

-- COMPLETIONS

-- The host sends the parts of one read in address order, and reads in any
-- order. UR and CA end the read. A malformed length is sent in place of a part.
ruleset i : idx_t; g : gen_t; k : kind_t do
  rule "completion"
    host[i][g].live
  ==>
  var h : host_t;
  begin
    h := host[i][g];
    if k = K_URCA | h.next = NPART - 1 then
      host_clear(i, g);
    else
      host[i][g].next := h.next + 1;
    endif;

    if tag[i].st != T_LIVE then
      -- tag not live, dropped and counted
      cover "late completion dropped in quarantine" tag[i].st = T_QUAR;
    elsif tag[i].gen != g then
      -- stale generation, dropped and counted
    else
      assert h.ch = tag[i].owner & h.ser = tag[i].ser "completion matched another request";
      assert h.next = NPART - tag[i].left "completion out of address order";

      switch k
      case K_SC, K_EP:
        assert slot[i].used & slot[i].ch = h.ch & slot[i].ser = h.ser
          "data landed in another request's slot";
        slot[i].parts := slot[i].parts + 1;
        tag[i].left := tag[i].left - 1;
        if k = K_EP then
          tag[i].err := true;
          chan_fail(h.ch);
        endif;
        if tag[i].left = 0 then
          if tag[i].err then
            retire(h.ch, i, Q_ERR);
          else
            retire(h.ch, i, Q_OK);
          endif;
          tag[i].st := T_FREE;
          retire_fields(i);
        endif;

      case K_URCA:
        retire(h.ch, i, Q_ERR);
        chan_fail(h.ch);
        tag[i].st := T_FREE;
        retire_fields(i);

      case K_MAL:
        -- Further parts may still come, so the index waits a full timeout
        -- and then a full quarantine.
        retire(h.ch, i, Q_ERR);
        chan_fail(h.ch);
        tag[i].st := T_QUAR;
        tag[i].qtimer := TMO + QP;
        retire_fields(i);
      endswitch;
    endif;
  end;
endruleset;

-- TIMER

rule "tick"
  exists i : idx_t do tag[i].st != T_FREE endexists
  | exists i : idx_t do exists g : gen_t do host[i][g].live endexists endexists
==>
begin
  for i : idx_t do
    if tag[i].st = T_QUAR then
      tag[i].qtimer := tag[i].qtimer - 1;
      if tag[i].qtimer = 0 then
        tag[i].st := T_FREE;
        undefine tag[i].qtimer;
      endif;
    elsif tag[i].st = T_LIVE then
      tag[i].timer := tag[i].timer - 1;
      if tag[i].timer = 0 then
        retire(tag[i].owner, i, Q_ERR);
        chan_fail(tag[i].owner);
        tag[i].st := T_QUAR;
        tag[i].qtimer := QP;
        retire_fields(i);
      endif;
    endif;

    -- the host gives up a read it has not answered by LATE
    for g : gen_t do
      if host[i][g].live then
        if host[i][g].age = LATE then
          host_clear(i, g);
        else
          host[i][g].age := host[i][g].age + 1;
        endif;
      endif;
    endfor;
  endfor;
end;

-- CHANNELS

ruleset c : ch_t do
  rule "start"
    chan[c].st = C_IDLE
  ==>
  begin
    chan[c].st := C_RUN;
    chan[c].issued := 0;
    chan[c].dlv := 0;
  end;

  rule "abort"
    chan[c].st = C_RUN
  ==>
  begin
    chan[c].abort := true;
    chan[c].st := C_DRAIN;
  end;

  rule "deliver"
    chan[c].st = C_RUN & chan[c].qn > 0 & chan[c].q[0].st = Q_OK
  ==>
  var i : idx_t;
  begin
    i := chan[c].q[0].idx;
    assert slot[i].used & slot[i].ch = c & slot[i].ser = chan[c].dlv & slot[i].parts = NPART
      "data delivered out of issue order or from another request";
    cover "whole run delivered" chan[c].dlv = JOB - 1;
    chan[c].dlv := chan[c].dlv + 1;
    pop(c);
  end;

  rule "finish"
    chan[c].st = C_RUN & chan[c].issued = JOB & chan[c].qn = 0
  ==>
  begin
    chan[c].st := C_REPORT;
  end;

  rule "discard"
    chan[c].st = C_DRAIN & chan[c].qn > 0 & chan[c].q[0].st != Q_WAIT
  ==>
  begin
    pop(c);
  end;

  rule "drained"
    chan[c].st = C_DRAIN & chan[c].qn = 0
  ==>
  begin
    chan[c].st := C_REPORT;
  end;

  rule "report"
    chan[c].st = C_REPORT
  ==>
  begin
    assert chan[c].qn = 0
      & forall i : idx_t do !(tag[i].st = T_LIVE & tag[i].owner = c) endforall
      "status reported before every tag of the channel retired";
    cover "abort reported after a timeout" chan[c].abort & chan[c].err;
    chan[c].st := C_IDLE;
    chan[c].abort := false;
    chan[c].err := false;
    undefine chan[c].issued;
    undefine chan[c].dlv;
  end;
endruleset;

-- PROPERTIES

invariant "a live tag is held by its owner"
  forall i : idx_t do
    tag[i].st = T_LIVE -> (tag[i].held & chan[tag[i].owner].qn > 0)
  endforall;

liveness "every channel and tag can go idle"
  forall c : ch_t do chan[c].st = C_IDLE endforall
  & forall i : idx_t do tag[i].st = T_FREE & !tag[i].held endforall;
