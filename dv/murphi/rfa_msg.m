-- Message-level model of retransmission, deduplication and the Unique handoff.

-- SIZES AND FIX SWITCHES
const
  NUM_RID : 2;
  NUM_SEQ : 2;           -- sequences requester 0 sends, requester 1 sends one
  WINDOW : 2;
  NUM_LINE : 2;          -- both lines map to the one way
  AGENT_LINE : 0;        -- the line the other agent competes for
  HOLD_OPS : 1;          -- snoop hold count, cut down from 4
  AGENT_WRITES : 1;      -- updates the other agent may make in total
  MAX_VER : NUM_RID * NUM_SEQ + AGENT_WRITES;
  FAULTS : 1;            -- drops and RETRYs in one run
  SPARE_RESENDS : 0;     -- resends while a copy or answer is still live
  AGENT_ON : true;       -- the other agent and its snoops
  REQ_CAP : 2;
  RSP_CAP : 2;
  HREQ_CAP : 2;
  HGNT_CAP : 2;
  SNPRSP_CAP : 1;

  FIX_WB_DISCARD : true;    -- home drops WRITEBACK data from a non-owner
  FIX_WB_ACK_HOLD : true;   -- home holds WB_ACK behind older snoops of the line
  FIX_REQ_ORDER : true;     -- s_req keeps each requester's flits in order
  FIX_TIMEOUT_PIN : true;   -- a timed-out miss keeps its buffer until the grant

type
  Rid : 0..NUM_RID - 1;
  Seq : 0..NUM_SEQ - 1;
  SeqCount : 0..NUM_SEQ;
  Line : 0..NUM_LINE - 1;
  Ver : 0..MAX_VER;

  ReqState : enum { RQ_IDLE, RQ_WAIT, RQ_DONE };
  SlotState : enum { SL_FREE, SL_IN_FLIGHT, SL_DONE };
  Status : enum { ST_OK, ST_RETRY, ST_PROT_ERR };
  Owner : enum { OWN_NONE, OWN_UNIT, OWN_AGENT };
  MissState : enum { MB_IDLE, MB_WAIT, MB_PARKED };
  WbState : enum { WB_IDLE, WB_PENDING, WB_SENT };
  SnpState : enum { SNP_IDLE, SNP_HOLD_FILL, SNP_HOLD_OPS };
  SnpType : enum { CLEAN_INV, INV_RET_DIRTY };
  HreqType : enum { H_ACQUIRE, H_WRITEBACK };
  HgntType : enum { G_GRANT, G_RETRY, G_CREDIT, G_WB_ACK };

  ReqFlit : record
    rid : Rid;
    is_ack : boolean;    -- ACK opcode, carries only the cumulative ack
    seq : Seq;
    ack : SeqCount;
    line : Line;
  end;

  RspFlit : record
    rid : Rid;
    seq : Seq;
    status : Status;
    value : Ver;
  end;

  HreqFlit : record
    kind : HreqType;
    line : Line;
    credit : boolean;
    dirty : boolean;
    data : Ver;
  end;

  HgntFlit : record
    kind : HgntType;
    line : Line;
    data : Ver;
  end;

  SnpFlit : record
    kind : SnpType;
    line : Line;
  end;

  SnpRspFlit : record
    line : Line;
    has_data : boolean;
    data : Ver;
  end;

  Entry : record
    rid : Rid;
    seq : Seq;
  end;

var
  -- REQUESTERS
  rq : array [Rid] of array [Seq] of record
    state : ReqState;
    line : Line;
    value : Ver;
  end;

  -- LINKS
  req_q : array [0..REQ_CAP - 1] of ReqFlit;
  req_n : 0..REQ_CAP;
  rsp_q : array [0..RSP_CAP - 1] of RspFlit;
  rsp_n : 0..RSP_CAP;
  hreq_q : array [0..HREQ_CAP - 1] of HreqFlit;
  hreq_n : 0..HREQ_CAP;
  hgnt_q : array [0..HGNT_CAP - 1] of HgntFlit;
  hgnt_n : 0..HGNT_CAP;
  snp_q : SnpFlit;
  snp_n : 0..1;
  snprsp_q : array [0..SNPRSP_CAP - 1] of SnpRspFlit;
  snprsp_n : 0..SNPRSP_CAP;

  -- UNIT DEDUPE
  base : array [Rid] of SeqCount;
  slot : array [Rid] of array [Seq] of record
    state : SlotState;
    value : Ver;         -- pool entry
  end;

  -- UNIT CHAINS
  chain : array [Line] of record
    entries : array [0..NUM_RID * WINDOW - 1] of Entry;
    n : 0..NUM_RID * WINDOW;
  end;

  -- UNIT WAY, MISS BUFFER, WRITEBACK SLOT, SNOOP SLOT
  way : record
    tag : Line;          -- undefined when the way is free
    valid : boolean;     -- unit holds the line Unique
    dirty : boolean;
    value : Ver;
  end;
  mb : record
    state : MissState;
    line : Line;
    timed_out : boolean;
  end;
  wb : record
    state : WbState;
    line : Line;
    dirty : boolean;
    value : Ver;
  end;
  snp : record
    state : SnpState;
    kind : SnpType;
    line : Line;
    count : 0..HOLD_OPS;
  end;

  -- HOME NODE AND OTHER AGENT
  dir : array [Line] of Owner;
  mem : array [Line] of Ver;
  snoop_out : array [Line] of boolean;     -- snoop sent, response not yet seen
  wb_ack_owed : array [Line] of boolean;
  credit_owed : boolean;
  agent_value : array [Line] of Ver;
  agent_writes : 0..AGENT_WRITES;

  -- GHOSTS
  latest : array [Line] of Ver;            -- executed updates per line
  executed : array [Rid] of array [Seq] of boolean;
  faults : 0..FAULTS;
  spare_resends : 0..SPARE_RESENDS;

-- HELPERS
function seq_limit(r : Rid) : SeqCount;
begin
  if r = 0 then
    return NUM_SEQ;
  else
    return 1;
  endif;
end;

function requester_ack(r : Rid) : SeqCount;
var a : SeqCount;
begin
  a := 0;
  while a < seq_limit(r) & rq[r][a].state = RQ_DONE do
    a := a + 1;
  end;
  return a;
end;

-- Only one copy of a sequence waits in s_req at a time.
function copy_queued(r : Rid; s : Seq) : boolean;
begin
  return exists i : 0..REQ_CAP - 1 do
    i < req_n & req_q[i].rid = r & !req_q[i].is_ack & req_q[i].seq = s
  endexists;
end;

-- A resend is needed when nothing in the system will answer the sequence.
function resend_needed(r : Rid; s : Seq) : boolean;
begin
  return slot[r][s].state != SL_IN_FLIGHT
    & !exists i : 0..RSP_CAP - 1 do
         i < rsp_n & rsp_q[i].rid = r & rsp_q[i].seq = s
       endexists;
end;

procedure push_req(f : ReqFlit);
begin
  req_q[req_n] := f;
  req_n := req_n + 1;
end;

procedure pop_req(i : 0..REQ_CAP - 1);
begin
  for j : 0..REQ_CAP - 2 do
    if j >= i & j + 1 < req_n then
      req_q[j] := req_q[j + 1];
    endif;
  endfor;
  req_n := req_n - 1;
  undefine req_q[req_n];
end;

procedure push_rsp(r : Rid; s : Seq; st : Status; v : Ver);
begin
  assert rsp_n < RSP_CAP "m_rsp overflow";
  rsp_q[rsp_n].rid := r;
  rsp_q[rsp_n].seq := s;
  rsp_q[rsp_n].status := st;
  if st = ST_OK then
    rsp_q[rsp_n].value := v;
  endif;
  rsp_n := rsp_n + 1;
end;

procedure pop_rsp(i : 0..RSP_CAP - 1);
begin
  for j : 0..RSP_CAP - 2 do
    if j >= i & j + 1 < rsp_n then
      rsp_q[j] := rsp_q[j + 1];
    endif;
  endfor;
  rsp_n := rsp_n - 1;
  undefine rsp_q[rsp_n];
end;

procedure push_hreq(k : HreqType; l : Line; c : boolean; d : boolean; v : Ver);
begin
  assert hreq_n < HREQ_CAP "m_hreq overflow";
  hreq_q[hreq_n].kind := k;
  hreq_q[hreq_n].line := l;
  if k = H_ACQUIRE then
    hreq_q[hreq_n].credit := c;
  else
    hreq_q[hreq_n].dirty := d;
    if d then
      hreq_q[hreq_n].data := v;
    endif;
  endif;
  hreq_n := hreq_n + 1;
end;

procedure pop_hreq();
begin
  for j : 0..HREQ_CAP - 2 do
    if j + 1 < hreq_n then
      hreq_q[j] := hreq_q[j + 1];
    endif;
  endfor;
  hreq_n := hreq_n - 1;
  undefine hreq_q[hreq_n];
end;

procedure push_hgnt(k : HgntType; l : Line; v : Ver);
begin
  assert hgnt_n < HGNT_CAP "s_hgnt overflow";
  hgnt_q[hgnt_n].kind := k;
  hgnt_q[hgnt_n].line := l;
  if k = G_GRANT then
    hgnt_q[hgnt_n].data := v;
  endif;
  hgnt_n := hgnt_n + 1;
end;

procedure pop_hgnt();
begin
  for j : 0..HGNT_CAP - 2 do
    if j + 1 < hgnt_n then
      hgnt_q[j] := hgnt_q[j + 1];
    endif;
  endfor;
  hgnt_n := hgnt_n - 1;
  undefine hgnt_q[hgnt_n];
end;

procedure push_snprsp(l : Line; has : boolean; v : Ver);
begin
  assert snprsp_n < SNPRSP_CAP "m_snprsp overflow";
  snprsp_q[snprsp_n].line := l;
  snprsp_q[snprsp_n].has_data := has;
  if has then
    snprsp_q[snprsp_n].data := v;
  endif;
  snprsp_n := snprsp_n + 1;
end;

procedure pop_snprsp();
var j : 0..SNPRSP_CAP;
begin
  j := 0;
  while j + 1 < snprsp_n do
    snprsp_q[j] := snprsp_q[j + 1];
    j := j + 1;
  end;
  snprsp_n := snprsp_n - 1;
  undefine snprsp_q[snprsp_n];
end;

procedure chain_pop(l : Line);
begin
  for j : 0..NUM_RID * WINDOW - 2 do
    if j + 1 < chain[l].n then
      chain[l].entries[j] := chain[l].entries[j + 1];
    endif;
  endfor;
  chain[l].n := chain[l].n - 1;
  undefine chain[l].entries[chain[l].n];
end;

function holds_unique(l : Line) : boolean;
begin
  return !isundefined(way.tag) & way.tag = l & way.valid;
end;

function way_is(l : Line) : boolean;
begin
  return !isundefined(way.tag) & way.tag = l;
end;

function wb_holds(l : Line) : boolean;
begin
  return wb.state != WB_IDLE & wb.line = l;
end;

function mb_holds(l : Line) : boolean;
begin
  return mb.state != MB_IDLE & mb.line = l;
end;

procedure free_way();
begin
  undefine way;
  way.valid := false;
end;

-- Answer the held or arriving snoop from the resident way and give up the line.
procedure snoop_answer_from_way(l : Line; k : SnpType);
begin
  if k = INV_RET_DIRTY | way.dirty then
    push_snprsp(l, true, way.value);
  else
    push_snprsp(l, false, 0);
  endif;
  if chain[l].n = 0 then
    free_way();
  else
    -- tag kept and pinned, the chain acquires the line again
    way.valid := false;
    undefine way.dirty;
    undefine way.value;
  endif;
end;

procedure snoop_slot_free();
begin
  undefine snp;
  snp.state := SNP_IDLE;
end;

function min_hold(q : 0..NUM_RID * WINDOW) : 0..HOLD_OPS;
begin
  if q < HOLD_OPS then
    return q;
  else
    return HOLD_OPS;
  endif;
end;

function quiescent() : boolean;
begin
  return req_n = 0 & rsp_n = 0 & hreq_n = 0 & hgnt_n = 0 & snp_n = 0
    & snprsp_n = 0 & mb.state = MB_IDLE & wb.state = WB_IDLE
    & snp.state = SNP_IDLE & !credit_owed
    & forall l : Line do !snoop_out[l] & !wb_ack_owed[l] endforall;
end;

-- REQUESTERS
ruleset r : Rid; s : Seq; l : Line do
  rule "requester sends a new sequence"
    rq[r][s].state = RQ_IDLE & req_n < REQ_CAP
    & (r != 0 -> (s = 0 & l = AGENT_LINE))
    & (s = 0 | rq[r][s - 1].state != RQ_IDLE)
    & s < requester_ack(r) + WINDOW
  ==>
  var f : ReqFlit;
  begin
    rq[r][s].state := RQ_WAIT;
    rq[r][s].line := l;
    f.rid := r;
    f.is_ack := false;
    f.seq := s;
    f.ack := requester_ack(r);
    f.line := l;
    push_req(f);
  end;
end;

ruleset r : Rid; s : Seq do
  rule "requester timer resends"
    rq[r][s].state = RQ_WAIT & req_n < REQ_CAP & !copy_queued(r, s)
    & (resend_needed(r, s) | spare_resends < SPARE_RESENDS)
  ==>
  var f : ReqFlit;
  begin
    if !resend_needed(r, s) then
      spare_resends := spare_resends + 1;
    endif;
    f.rid := r;
    f.is_ack := false;
    f.seq := s;
    f.ack := requester_ack(r);
    f.line := rq[r][s].line;
    push_req(f);
  end;
end;

ruleset r : Rid do
  rule "requester sends ACK"
    req_n < REQ_CAP & requester_ack(r) = seq_limit(r) & base[r] < seq_limit(r)
    & !exists i : 0..REQ_CAP - 1 do i < req_n & req_q[i].rid = r endexists
  ==>
  var f : ReqFlit;
  begin
    f.rid := r;
    f.is_ack := true;
    f.ack := requester_ack(r);
    push_req(f);
  end;
end;

rule "requester takes a response"
  rsp_n > 0
==>
var r : Rid; s : Seq;
begin
  r := rsp_q[0].rid;
  s := rsp_q[0].seq;
  switch rq[r][s].state
  case RQ_IDLE:
    error "response to a sequence never sent";
  case RQ_WAIT:
    switch rsp_q[0].status
    case ST_OK:
      rq[r][s].state := RQ_DONE;
      rq[r][s].value := rsp_q[0].value;
    case ST_RETRY:
      -- resend is left to the timer
    case ST_PROT_ERR:
      error "PROTOCOL_ERROR for a well-formed request";
    endswitch;
  case RQ_DONE:
    assert rsp_q[0].status = ST_OK & rsp_q[0].value = rq[r][s].value
      "second response differs from the first";
  endswitch;
  pop_rsp(0);
end;

-- LINK FAULTS
ruleset i : 0..REQ_CAP - 1 do
  rule "s_req flit dropped"
    i < req_n & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    pop_req(i);
  end;
end;

ruleset i : 0..RSP_CAP - 1 do
  rule "m_rsp flit dropped"
    i < rsp_n & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    pop_rsp(i);
  end;
end;

-- UNIT INGRESS
-- Position 0 is the oldest flit. With FIX_REQ_ORDER off any flit may be taken.
ruleset i : 0..REQ_CAP - 1; retry : boolean do
  rule "unit takes a request"
    i < req_n & (i = 0 | !FIX_REQ_ORDER) & rsp_n < RSP_CAP
    & (retry -> (!req_q[i].is_ack & faults < FAULTS))
  ==>
  var f : ReqFlit; e : Entry;
  begin
    f := req_q[i];
    pop_req(i);

    -- cumulative ack first
    while base[f.rid] < f.ack do
      if slot[f.rid][base[f.rid]].state != SL_DONE then
        error "ack covers a sequence that is not DONE";
      endif;
      undefine slot[f.rid][base[f.rid]];
      slot[f.rid][base[f.rid]].state := SL_FREE;
      base[f.rid] := base[f.rid] + 1;
    end;

    if !f.is_ack then
      if f.seq < base[f.rid] | f.seq >= base[f.rid] + WINDOW then
        push_rsp(f.rid, f.seq, ST_PROT_ERR, 0);
      else
        switch slot[f.rid][f.seq].state
        case SL_FREE:
          if retry then
            faults := faults + 1;
            push_rsp(f.rid, f.seq, ST_RETRY, 0);
          else
            slot[f.rid][f.seq].state := SL_IN_FLIGHT;
            e.rid := f.rid;
            e.seq := f.seq;
            chain[f.line].entries[chain[f.line].n] := e;
            chain[f.line].n := chain[f.line].n + 1;
          endif;
        case SL_IN_FLIGHT:
          -- merged, the original answers it
        case SL_DONE:
          push_rsp(f.rid, f.seq, ST_OK, slot[f.rid][f.seq].value);
        endswitch;
      endif;
    endif;
  end;
end;

-- UNIT EXECUTION
ruleset l : Line do
  rule "unit executes the chain head"
    chain[l].n > 0 & holds_unique(l) & rsp_n < RSP_CAP
    & (snp.state = SNP_IDLE | snp.line != l | snp.count > 0)
  ==>
  var e : Entry;
  begin
    e := chain[l].entries[0];
    assert !executed[e.rid][e.seq] "sequence executed twice";
    assert dir[l] = OWN_UNIT "atomic without Unique at the home";
    assert way.value = latest[l] "atomic on stale data";
    executed[e.rid][e.seq] := true;
    slot[e.rid][e.seq].state := SL_DONE;
    slot[e.rid][e.seq].value := way.value;
    push_rsp(e.rid, e.seq, ST_OK, way.value);
    way.value := way.value + 1;
    way.dirty := true;
    latest[l] := latest[l] + 1;
    chain_pop(l);
    if snp.state = SNP_HOLD_OPS & snp.line = l then
      snp.count := snp.count - 1;
    endif;
  end;
end;

-- UNIT MISS AND VICTIM
ruleset l : Line do
  rule "unit starts a miss"
    chain[l].n > 0 & !holds_unique(l) & mb.state = MB_IDLE
    & !wb_holds(l) & hreq_n < HREQ_CAP
    & (isundefined(way.tag) | way.tag = l
       | (way.valid & chain[way.tag].n = 0 & wb.state = WB_IDLE
          & (snp.state = SNP_IDLE | snp.line != way.tag)))
  ==>
  begin
    if !isundefined(way.tag) & way.tag != l then
      wb.state := WB_PENDING;
      wb.line := way.tag;
      wb.dirty := way.dirty;
      wb.value := way.value;
    endif;
    free_way();
    way.tag := l;
    mb.state := MB_WAIT;
    mb.line := l;
    mb.timed_out := false;
    push_hreq(H_ACQUIRE, l, false, false, 0);
  end;
end;

rule "unit sends the writeback"
  wb.state = WB_PENDING & hreq_n < HREQ_CAP
==>
begin
  push_hreq(H_WRITEBACK, wb.line, false, wb.dirty, wb.value);
  wb.state := WB_SENT;
end;

-- UNIT MISS TIMEOUT
rule "miss buffer times out"
  mb.state != MB_IDLE & !mb.timed_out
  & rsp_n + chain[mb.line].n <= RSP_CAP
==>
var e : Entry;
begin
  while chain[mb.line].n > 0 do
    e := chain[mb.line].entries[0];
    undefine slot[e.rid][e.seq];
    slot[e.rid][e.seq].state := SL_FREE;
    push_rsp(e.rid, e.seq, ST_RETRY, 0);
    chain_pop(mb.line);
  end;
  if FIX_TIMEOUT_PIN then
    mb.timed_out := true;
  else
    -- buffer and fill pin released, the late grant is not expected
    if snp.state = SNP_HOLD_FILL & snp.line = mb.line then
      push_snprsp(mb.line, false, 0);
      snoop_slot_free();
    endif;
    free_way();
    undefine mb;
    mb.state := MB_IDLE;
  endif;
end;

-- UNIT GRANT CHANNEL
rule "unit takes s_hgnt"
  hgnt_n > 0 & (hgnt_q[0].kind = G_CREDIT -> hreq_n < HREQ_CAP)
==>
var g : HgntFlit;
begin
  g := hgnt_q[0];
  switch g.kind
  case G_GRANT:
    if mb.state != MB_WAIT | mb.line != g.line then
      error "GRANT without a waiting miss buffer";
    endif;
    assert g.data = latest[g.line] "grant carries stale data";
    assert way_is(g.line) & !way.valid "fill way lost its pin";
    way.valid := true;
    way.dirty := false;
    way.value := g.data;
    undefine mb;
    mb.state := MB_IDLE;
    if snp.state = SNP_HOLD_FILL & snp.line = g.line then
      snp.state := SNP_HOLD_OPS;
      snp.count := min_hold(chain[g.line].n);
    endif;
  case G_RETRY:
    if mb.state != MB_WAIT | mb.line != g.line then
      error "RETRY without a waiting miss buffer";
    endif;
    mb.state := MB_PARKED;
  case G_CREDIT:
    if mb.state != MB_PARKED then
      error "CREDIT_GRANT without a parked miss buffer";
    endif;
    mb.state := MB_WAIT;
    push_hreq(H_ACQUIRE, mb.line, true, false, 0);
  case G_WB_ACK:
    if wb.state != WB_SENT | wb.line != g.line then
      error "WB_ACK without a writeback";
    endif;
    undefine wb;
    wb.state := WB_IDLE;
  endswitch;
  pop_hgnt();
end;

-- UNIT SNOOP CHANNEL
rule "unit takes a snoop"
  snp_n = 1 & snp.state = SNP_IDLE & snprsp_n < SNPRSP_CAP
==>
var l : Line; k : SnpType;
begin
  l := snp_q.line;
  k := snp_q.kind;
  undefine snp_q;
  snp_n := 0;
  if wb_holds(l) then
    push_snprsp(l, k = INV_RET_DIRTY | wb.dirty, wb.value);
  elsif mb_holds(l) then
    snp.state := SNP_HOLD_FILL;
    snp.kind := k;
    snp.line := l;
  elsif holds_unique(l) then
    if chain[l].n = 0 then
      snoop_answer_from_way(l, k);
    else
      snp.state := SNP_HOLD_OPS;
      snp.kind := k;
      snp.line := l;
      snp.count := min_hold(chain[l].n);
    endif;
  else
    push_snprsp(l, false, 0);
  endif;
end;

rule "unit answers a held snoop"
  snp.state = SNP_HOLD_OPS & (snp.count = 0 | chain[snp.line].n = 0)
  & snprsp_n < SNPRSP_CAP
==>
begin
  snoop_answer_from_way(snp.line, snp.kind);
  snoop_slot_free();
end;

-- HOME NODE
ruleset retry : boolean do
  rule "home takes m_hreq"
    hreq_n > 0 & hgnt_n < HGNT_CAP
    & (hreq_q[0].kind = H_WRITEBACK | !snoop_out[hreq_q[0].line])
    & (retry -> (hreq_q[0].kind = H_ACQUIRE & !hreq_q[0].credit & !credit_owed
                 & faults < FAULTS))
  ==>
  var h : HreqFlit;
  begin
    h := hreq_q[0];
    pop_hreq();
    if h.kind = H_ACQUIRE then
      if dir[h.line] = OWN_UNIT then
        error "ACQUIRE from the recorded owner";
      endif;
      if retry then
        faults := faults + 1;
        credit_owed := true;
        push_hgnt(G_RETRY, h.line, 0);
      else
        if dir[h.line] = OWN_AGENT then
          mem[h.line] := agent_value[h.line];
          undefine agent_value[h.line];
        endif;
        dir[h.line] := OWN_UNIT;
        push_hgnt(G_GRANT, h.line, mem[h.line]);
      endif;
    else
      if dir[h.line] = OWN_UNIT then
        if h.dirty then
          mem[h.line] := h.data;
        endif;
        dir[h.line] := OWN_NONE;
      elsif !FIX_WB_DISCARD & h.dirty then
        mem[h.line] := h.data;
      endif;
      if FIX_WB_ACK_HOLD & snoop_out[h.line] then
        wb_ack_owed[h.line] := true;
      else
        push_hgnt(G_WB_ACK, h.line, 0);
      endif;
    endif;
  end;
end;

rule "home sends CREDIT_GRANT"
  credit_owed & hgnt_n < HGNT_CAP
==>
begin
  credit_owed := false;
  push_hgnt(G_CREDIT, 0, 0);
end;

rule "home takes a snoop response"
  snprsp_n > 0 & (wb_ack_owed[snprsp_q[0].line] -> hgnt_n < HGNT_CAP)
==>
var l : Line;
begin
  l := snprsp_q[0].line;
  if !snoop_out[l] then
    error "snoop response without a snoop";
  endif;
  if snprsp_q[0].has_data & dir[l] = OWN_UNIT then
    mem[l] := snprsp_q[0].data;
  endif;
  if dir[l] = OWN_UNIT then
    dir[l] := OWN_NONE;
  endif;
  snoop_out[l] := false;
  pop_snprsp();
  if wb_ack_owed[l] then
    wb_ack_owed[l] := false;
    push_hgnt(G_WB_ACK, l, 0);
  endif;

  -- the agent that caused the snoop takes the line
  if dir[l] = OWN_NONE then
    dir[l] := OWN_AGENT;
    agent_value[l] := mem[l];
  endif;
end;

-- OTHER AGENT
ruleset l : Line; k : SnpType do
  rule "agent asks for the line"
    AGENT_ON & l = AGENT_LINE & dir[l] != OWN_AGENT & !snoop_out[l]
    & (dir[l] = OWN_UNIT -> (snp_n = 0 & snp.state = SNP_IDLE))
  ==>
  begin
    if dir[l] = OWN_NONE then
      dir[l] := OWN_AGENT;
      agent_value[l] := mem[l];
    else
      snoop_out[l] := true;
      snp_q.kind := k;
      snp_q.line := l;
      snp_n := 1;
    endif;
  end;
end;

ruleset l : Line do
  rule "agent writes"
    dir[l] = OWN_AGENT & agent_writes < AGENT_WRITES
  ==>
  begin
    assert agent_value[l] = latest[l] "agent holds stale data";
    agent_value[l] := agent_value[l] + 1;
    latest[l] := latest[l] + 1;
    agent_writes := agent_writes + 1;
  end;

  rule "agent releases"
    dir[l] = OWN_AGENT
  ==>
  begin
    mem[l] := agent_value[l];
    undefine agent_value[l];
    dir[l] := OWN_NONE;
  end;
end;

-- START
startstate
begin
  for r : Rid do
    base[r] := 0;
    for s : Seq do
      rq[r][s].state := RQ_IDLE;
      slot[r][s].state := SL_FREE;
      executed[r][s] := false;
    endfor;
  endfor;
  req_n := 0;
  rsp_n := 0;
  hreq_n := 0;
  hgnt_n := 0;
  snp_n := 0;
  snprsp_n := 0;
  for l : Line do
    chain[l].n := 0;
    dir[l] := OWN_NONE;
    mem[l] := 0;
    latest[l] := 0;
    snoop_out[l] := false;
    wb_ack_owed[l] := false;
  endfor;
  credit_owed := false;
  agent_writes := 0;
  faults := 0;
  spare_resends := 0;
  way.valid := false;
  mb.state := MB_IDLE;
  wb.state := WB_IDLE;
  snp.state := SNP_IDLE;
end;

-- PROPERTIES
invariant "one Unique owner"
  forall l : Line do
    !(holds_unique(l) & dir[l] = OWN_AGENT)
  endforall;

invariant "unit Unique only where the home records it"
  forall l : Line do
    holds_unique(l) -> dir[l] = OWN_UNIT
  endforall;

invariant "latest value kept at quiescence"
  quiescent() ->
    forall l : Line do
      (holds_unique(l) -> way.value = latest[l])
      & (dir[l] = OWN_AGENT -> agent_value[l] = latest[l])
      & (dir[l] = OWN_NONE -> mem[l] = latest[l])
    endforall;

invariant "response pool matches the execution"
  forall r : Rid do forall s : Seq do
    (slot[r][s].state = SL_DONE -> executed[r][s])
    & (rq[r][s].state = RQ_DONE -> executed[r][s])
  endforall endforall;

liveness "every request is answered"
  forall r : Rid do forall s : Seq do
    s < seq_limit(r) -> rq[r][s].state = RQ_DONE
  endforall endforall;

liveness "home and unit go idle"
  quiescent();

-- REACHABILITY
cover "copy arrives while the original is in flight"
  SPARE_RESENDS = 0 |
  exists i : 0..REQ_CAP - 1 do
    i < req_n & !req_q[i].is_ack & slot[req_q[i].rid][req_q[i].seq].state = SL_IN_FLIGHT
  endexists;
cover "copy of a completed sequence"
  exists i : 0..REQ_CAP - 1 do
    i < req_n & !req_q[i].is_ack & slot[req_q[i].rid][req_q[i].seq].state = SL_DONE
  endexists;
cover "snoop meets an outstanding writeback" !AGENT_ON | snp_n = 1 & wb_holds(snp_q.line);
cover "snoop held for a fill" !AGENT_ON | snp.state = SNP_HOLD_FILL;
cover "snoop held behind queued ops" !AGENT_ON | snp.state = SNP_HOLD_OPS & snp.count > 0;
cover "WB_ACK withheld" !AGENT_ON | exists l : Line do wb_ack_owed[l] endexists;
cover "writeback from a non-owner" !AGENT_ON |
  exists i : 0..HREQ_CAP - 1 do
    i < hreq_n & hreq_q[i].kind = H_WRITEBACK & dir[hreq_q[i].line] != OWN_UNIT
  endexists;
cover "miss buffer parked on RETRY" mb.state = MB_PARKED;
cover "miss timed out" mb.state != MB_IDLE & mb.timed_out;
cover "line re-acquired after a snoop" !AGENT_ON | mb.state = MB_WAIT & way_is(mb.line) & chain[mb.line].n > 0
  & dir[mb.line] = OWN_AGENT;
