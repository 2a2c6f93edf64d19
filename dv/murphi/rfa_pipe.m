-- Cycle model of the tag stage, tracker chains, snoop hold and cache pipeline.

-- SIZES AND FIX SWITCHES
const
  NUM_TRK : 3;
  NUM_WAY : 2;
  NUM_LINE : 2;          -- both lines map to the one set
  MAX_REQ : 4;           -- requests offered in one run
  MAX_SNOOP : 2;
  MAX_TIMEOUT : 1;
  HOLD_OPS : 2;          -- snoop hold count, cut down from 4
  HOLD_DELAY : 0;        -- cycles from a snoop match to the count of its hold budget
  MAX_VER : MAX_REQ;
  HIDE_VICTIM_COVER : false;     -- no victims with two ways and two lines

  FIX_ALLOC_BYPASS : true;       -- cycle-2 to cycle-1 line bypass
  FIX_SEQ_BYPASS : true;         -- cycle-2 to cycle-1 (rid, seq) bypass
  MAX_COPY : 1;                  -- retransmitted copies in one run
  LOOKUP_FIRST : false;          -- tag stage order: lookup, snoop, victim
  VICTIM_LAST : false;           -- tag stage order: snoop, lookup, registered victim pick
                                 -- (with neither: snoop, victim, lookup)
  FIX_SNOOP_RETRY : true;        -- the pick retries on a candidate this cycle's snoop took
  FIX_LOOKUP_RETRY : true;       -- the pick retries on a candidate this cycle's lookup hit
  FIX_SAME_CYCLE_PIN : true;     -- the lookup sees the same cycle's victim pick and pins
  FIX_FORWARD : true;            -- same-granule read skip and forwarding
  FIX_TIMEOUT_PIN : true;        -- timed-out miss keeps buffer and fill pin
  FIX_SNOOP_PIN : true;          -- a snoop read-out pins its way
  FIX_MISS_SKIP_BLOCKED : true;  -- a head with no usable way does not block younger ones

type
  Trk : 0..NUM_TRK - 1;
  Way : 0..NUM_WAY - 1;
  Line : 0..NUM_LINE - 1;
  Ver : 0..MAX_VER;
  Order : 0..MAX_REQ;
  Alloc : 0..MAX_REQ + MAX_COPY;
  Stage : 0..2;          -- read, execute, write

  OpKind : enum { OP_ATOMIC, OP_FILL, OP_READOUT };
  SnpPhase : enum { SNP_IDLE, SNP_WAIT_FILL, SNP_WAIT_WB, SNP_HOLD, SNP_READOUT };
  Retry : enum { RETRY_NONE, RETRY_SNOOP, RETRY_LOOKUP };
  Input : enum { IN_NONE, IN_LINE0, IN_LINE1, IN_COPY };  -- IN_COPY resends the last request
  WayFlags : array [Way] of boolean;

  TagArray : array [Way] of record
    present : boolean;
    line : Line;
    valid : boolean;     -- holds the Unique copy
    fill_due : boolean;
    readout_due : boolean;
    lookup_pin : boolean;
  end;

  Op : record
    kind : OpKind;
    way : Way;
    line : Line;
    entry : Trk;
    skip_read : boolean;
    victim : boolean;    -- read-out of a victim rather than for a snoop
    value : Ver;
    order : Order;
  end;

var
  -- CYCLE 2 REGISTER
  c2 : record
    valid : boolean;
    line : Line;
    entry : Trk;
    prev : Trk;          -- undefined when it starts a chain
    hit_way : Way;       -- undefined on a miss
    order : Order;
    alloc : Alloc;
  end;

  -- TRACKER
  trk : array [Trk] of record
    valid : boolean;
    line : Line;
    prev : Trk;          -- undefined at the chain head
    way : Way;           -- undefined until the line has a way
    issued : boolean;
    order : Order;       -- request identity and age
    alloc : Alloc;       -- allocation serial, finds the chain tail
  end;

  -- TAGS AND DATA
  tag : TagArray;
  candidate : Way;       -- victim candidate registered from the next state, undefined if none
  data : array [Way] of Ver;
  forward_row : array [Way] of Ver;

  -- MISS BUFFER, WRITEBACK SLOT, SNOOP SLOT
  mb : record
    busy : boolean;
    way : Way;
    line : Line;
    granted : boolean;
    timed_out : boolean;
  end;
  late : record          -- grant still owed to a released miss buffer
    busy : boolean;
    way : Way;
    line : Line;
    granted : boolean;
  end;
  wb : record
    busy : boolean;
    line : Line;
  end;
  snp : record
    phase : SnpPhase;
    line : Line;
    way : Way;
    count : 0..HOLD_OPS;
    delay : 0..HOLD_DELAY;   -- budget not yet counted, issue runs unchecked
    ops : 0..NUM_TRK;        -- ghost, atomics issued on the line since the match
  end;

  -- PIPELINE
  pipe : array [Stage] of Op;
  pipe_valid : array [Stage] of boolean;

  -- HOME NODE
  mem : array [Line] of Ver;
  home_unit : array [Line] of boolean;

  -- GHOSTS
  unique : array [Line] of boolean;
  latest : array [Line] of Ver;
  written_order : array [Line] of Order;
  next_order : Order;
  next_alloc : Alloc;
  last_line : Line;
  seen : array [Order] of boolean;         -- dedupe slot not FREE
  executed : array [Order] of boolean;
  copies : 0..MAX_COPY;
  offered : 0..MAX_REQ;
  snoops : 0..MAX_SNOOP;
  timeouts : 0..MAX_TIMEOUT;
  retry : Retry;                           -- why this cycle's victim pick retried

-- HELPERS
function present_in(tags : TagArray; l : Line) : boolean;
begin
  return exists w : Way do tags[w].present & tags[w].line = l endexists;
end;

function way_in(tags : TagArray; l : Line) : Way;
begin
  for w : Way do
    if tags[w].present & tags[w].line = l then
      return w;
    endif;
  endfor;
  error "line not present";
end;

function line_present(l : Line) : boolean;
begin
  return present_in(tag, l);
end;

function way_of_line(l : Line) : Way;
begin
  return way_in(tag, l);
end;

function line_valid(l : Line) : boolean;
begin
  return exists w : Way do tag[w].present & tag[w].line = l & tag[w].valid endexists;
end;

function has_successor(t : Trk) : boolean;
begin
  return exists u : Trk do
    trk[u].valid & !isundefined(trk[u].prev) & trk[u].prev = t
  endexists;
end;

function chain_busy(l : Line) : boolean;
begin
  return exists t : Trk do trk[t].valid & trk[t].line = l endexists;
end;

function queued(l : Line) : 0..NUM_TRK;
var n : 0..NUM_TRK;
begin
  n := 0;
  for t : Trk do
    if trk[t].valid & trk[t].line = l & !trk[t].issued then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function hold_count(q : 0..NUM_TRK) : 0..HOLD_OPS;
begin
  if q < HOLD_OPS then
    return q;
  else
    return HOLD_OPS;
  endif;
end;

function in_flight_on(w : Way) : boolean;
begin
  return exists s : Stage do pipe_valid[s] & pipe[s].way = w endexists;
end;

function pinned(w : Way) : boolean;
begin
  return tag[w].fill_due | tag[w].readout_due
    | ((FIX_SAME_CYCLE_PIN | !LOOKUP_FIRST) & tag[w].lookup_pin)
    | ((FIX_SAME_CYCLE_PIN | !LOOKUP_FIRST) & c2.valid & !isundefined(c2.hit_way)
       & c2.hit_way = w)
    | (tag[w].present & chain_busy(tag[w].line))
    | (FIX_SNOOP_PIN & (snp.phase = SNP_READOUT | snp.phase = SNP_HOLD) & snp.way = w);
end;

function entry_free(t : Trk) : boolean;
begin
  return !trk[t].valid & !(c2.valid & c2.entry = t);
end;

function idle() : boolean;
begin
  return !c2.valid & !mb.busy & !late.busy & !wb.busy & snp.phase = SNP_IDLE
    & (forall t : Trk do !trk[t].valid endforall)
    & (forall s : Stage do !pipe_valid[s] endforall);
end;

function can_get_way(t : Trk) : boolean;
begin
  return !isundefined(trk[t].way)
    | (exists w : Way do
         !tag[w].present | (tag[w].valid & !pinned(w) & !wb.busy)
       endexists);
end;

-- The registered candidate stands for the set's usable flag. The writeback slot is
-- checked in the pick cycle.
function set_usable(t : Trk) : boolean;
begin
  return !isundefined(trk[t].way)
    | (!isundefined(candidate) & (!tag[candidate].present | !wb.busy));
end;

procedure free_tracker(t : Trk);
begin
  undefine trk[t];
  trk[t].valid := false;
end;

procedure drop_way(w : Way);
begin
  undefine tag[w];
  tag[w].present := false;
  tag[w].valid := false;
  tag[w].fill_due := false;
  tag[w].readout_due := false;
  tag[w].lookup_pin := false;
  undefine data[w];
  undefine forward_row[w];
end;

procedure snoop_done();
begin
  undefine snp;
  snp.phase := SNP_IDLE;
end;

procedure issue_op(var op : Op; var valid : boolean; k : OpKind; w : Way; l : Line);
begin
  undefine op;
  op.kind := k;
  op.way := w;
  op.line := l;
  op.skip_read := false;
  op.victim := false;
  valid := true;
end;

-- TAG STAGE
-- Request lookup (cycle 1) and allocation of the previous request (cycle 2). The CAM
-- sees the tracker before this cycle's allocation, and the tag compare uses seen_tags.
procedure tag_lookup(req : Input; seen_tags : TagArray);
var
  l : Line;
  t : Trk;
  best : Trk;
  best_valid : boolean;
  found : boolean;
  merged : boolean;
begin
  for v : Way do
    tag[v].lookup_pin := false;
  endfor;
  found := false;
  best_valid := false;
  merged := false;
  if req = IN_COPY then
    copies := copies + 1;
    l := last_line;
    -- window check against the stored slot and the request in cycle 2
    merged := seen[next_order]
      | (FIX_SEQ_BYPASS & c2.valid & c2.order = next_order);
  endif;
  if req != IN_NONE & !merged then
    offered := offered + 1;
    if req = IN_LINE0 then l := 0; elsif req = IN_LINE1 then l := 1; endif;
    for u : Trk do
      if !found & entry_free(u) then
        t := u;
        found := true;
      endif;
    endfor;
    if found then
      if FIX_ALLOC_BYPASS & c2.valid & c2.line = l then
        best := c2.entry;
        best_valid := true;
      else
        for u : Trk do
          if trk[u].valid & trk[u].line = l then
            if !best_valid then
              best := u;
              best_valid := true;
            elsif trk[u].alloc > trk[best].alloc then
              best := u;
            endif;
          endif;
        endfor;
      endif;
    endif;
  endif;

  -- CYCLE 2: ALLOCATE
  if c2.valid then
    seen[c2.order] := true;
    trk[c2.entry].valid := true;
    trk[c2.entry].line := c2.line;
    trk[c2.entry].issued := false;
    trk[c2.entry].order := c2.order;
    trk[c2.entry].alloc := c2.alloc;
    if !isundefined(c2.hit_way) then
      trk[c2.entry].way := c2.hit_way;
    elsif !isundefined(c2.prev) then
      if trk[c2.prev].valid & !isundefined(trk[c2.prev].way) then
        trk[c2.entry].way := trk[c2.prev].way;
      endif;
    endif;
    if !isundefined(c2.prev) then
      if trk[c2.prev].valid & !trk[c2.prev].issued then
        trk[c2.entry].prev := c2.prev;
      endif;
    endif;
  endif;
  undefine c2;
  c2.valid := false;

  -- load the new c2
  if req != IN_NONE & !merged & found then
    if req != IN_COPY then
      next_order := next_order + 1;
      last_line := l;
    endif;
    next_alloc := next_alloc + 1;
    c2.valid := true;
    c2.line := l;
    c2.entry := t;
    c2.order := next_order;
    c2.alloc := next_alloc;
    if best_valid then
      c2.prev := best;
    endif;
    if present_in(seen_tags, l) then
      c2.hit_way := way_in(seen_tags, l);
      tag[c2.hit_way].lookup_pin := true;
    endif;

  endif;
end;

-- Snoop match
procedure snoop_match(snoop : Input);
var
  l : Line;
begin
  if snoop != IN_NONE then
    snoops := snoops + 1;
    if snoop = IN_LINE0 then l := 0; else l := 1; endif;
    if wb.busy & wb.line = l then
      snp.phase := SNP_WAIT_WB;
      snp.line := l;
    elsif line_present(l) & tag[way_of_line(l)].fill_due then
      snp.phase := SNP_WAIT_FILL;
      snp.line := l;
    elsif line_valid(l) then
      snp.line := l;
      snp.way := way_of_line(l);
      snp.phase := SNP_HOLD;
      snp.ops := 0;
      snp.delay := 0;
      if pinned(snp.way) then
        snp.count := hold_count(queued(l) + ((c2.valid & c2.line = l) ? 1 : 0));
        snp.delay := HOLD_DELAY;
      else
        snp.count := 0;
      endif;
    else
      -- the grant is on its way but not yet taken
      if mb.busy & mb.line = l then
        snp.phase := SNP_WAIT_FILL;
        snp.line := l;
      else
        home_unit[l] := false;
      endif;
    endif;
  endif;
end;

procedure start_miss(l : Line; w : Way);
begin
  for u : Trk do
    if trk[u].valid & trk[u].line = l then
      trk[u].way := w;
    endif;
  endfor;
  tag[w].present := true;
  tag[w].line := l;
  tag[w].valid := false;
  tag[w].fill_due := true;
  mb.busy := true;
  mb.way := w;
  mb.line := l;
  mb.granted := false;
  mb.timed_out := false;
  home_unit[l] := true;
end;

-- Victim pick and acquire, oldest waiting head first
procedure victim_pick();
var
  l : Line;
  w : Way;
  best : Trk;
  best_valid : boolean;
  found : boolean;
begin
  if !mb.busy & !late.busy then
    best_valid := false;
    for u : Trk do
      if trk[u].valid & isundefined(trk[u].prev) & !trk[u].issued
         & (isundefined(trk[u].way)
            | (!tag[trk[u].way].valid & !tag[trk[u].way].fill_due))
         & !(wb.busy & wb.line = trk[u].line)
         & (!FIX_MISS_SKIP_BLOCKED | can_get_way(u)) then
        if !best_valid then
          best := u;
          best_valid := true;
        elsif trk[u].order < trk[best].order then
          best := u;
        endif;
      endif;
    endfor;
    if best_valid then
      l := trk[best].line;
      found := false;
      if !isundefined(trk[best].way) then
        w := trk[best].way;
        found := true;
      else
        for v : Way do
          if !found & !tag[v].present then
            w := v;
            found := true;
          endif;
        endfor;
        for v : Way do
          if !found & tag[v].valid & !pinned(v) & !wb.busy then
            w := v;
            found := true;
            wb.busy := true;
            wb.line := tag[v].line;
            tag[v].readout_due := true;
          endif;
        endfor;
      endif;
      if found then
        start_miss(l, w);
      endif;
    endif;
  endif;
end;

-- Victim pick from the candidate registered in the previous cycle, after the snoop
-- match and the lookup. Only the own REACQ way is searched in the pick cycle.
procedure victim_pick_registered(lost : WayFlags; snooped : boolean);
var
  l : Line;
  w : Way;
  best : Trk;
  best_valid : boolean;
  found : boolean;
begin
  if !mb.busy & !late.busy then
    best_valid := false;
    for u : Trk do
      if trk[u].valid & isundefined(trk[u].prev) & !trk[u].issued
         & (isundefined(trk[u].way)
            | (!tag[trk[u].way].valid & !tag[trk[u].way].fill_due & !lost[trk[u].way]))
         & !(wb.busy & wb.line = trk[u].line)
         & (!FIX_MISS_SKIP_BLOCKED | set_usable(u)) then
        if !best_valid then
          best := u;
          best_valid := true;
        elsif trk[u].order < trk[best].order then
          best := u;
        endif;
      endif;
    endfor;
    if best_valid then
      l := trk[best].line;
      found := false;
      if !isundefined(trk[best].way) then
        w := trk[best].way;
        found := true;
      elsif !isundefined(candidate) then
        if FIX_SNOOP_RETRY & snooped & snp.phase = SNP_HOLD & snp.way = candidate then
          retry := RETRY_SNOOP;
        elsif FIX_LOOKUP_RETRY & c2.valid & !isundefined(c2.hit_way)
              & c2.hit_way = candidate & c2.line != l then
          retry := RETRY_LOOKUP;
        elsif !tag[candidate].present then
          w := candidate;
          found := true;
        elsif !wb.busy then
          assert !(FIX_SNOOP_RETRY & FIX_LOOKUP_RETRY)
            | (tag[candidate].valid & !pinned(candidate))
            "registered victim candidate no longer usable";
          w := candidate;
          found := true;
          wb.busy := true;
          wb.line := tag[w].line;
          tag[w].readout_due := true;
        endif;
      endif;
      if found then
        start_miss(l, w);
      endif;
    endif;
  endif;
end;

-- Candidate for the next cycle's pick, an empty way first
procedure register_candidate();
var
  found : boolean;
begin
  undefine candidate;
  found := false;
  for v : Way do
    if !found & !tag[v].present then
      candidate := v;
      found := true;
    endif;
  endfor;
  for v : Way do
    if !found & tag[v].valid & !pinned(v) then
      candidate := v;
      found := true;
    endif;
  endfor;
end;

-- CLOCK
-- One rule firing is one cycle, the ruleset chooses the cycle's inputs.
ruleset req : Input; snoop : Input; grant : boolean; timeout : boolean do
rule "clock"
  (req != IN_NONE -> offered < MAX_REQ)
  & (req = IN_COPY -> (next_order > 0 & copies < MAX_COPY))
  & (snoop = IN_COPY -> false)
  & (snoop = IN_LINE0 -> (snoops < MAX_SNOOP & home_unit[0]))
  & (snoop = IN_LINE1 -> (snoops < MAX_SNOOP & home_unit[1]))
  & (snoop != IN_NONE -> snp.phase = SNP_IDLE)
  & (timeout -> (timeouts < MAX_TIMEOUT & mb.busy & !mb.granted & !mb.timed_out))
  & (grant -> ((mb.busy & !mb.granted) | (late.busy & !late.granted)))
==>
var
  w : Way;
  op : Op;
  issue : Op;
  issue_valid : boolean;
  best : Trk;
  best_valid : boolean;
  in_value : Ver;
  tags_before_pick : TagArray;
  lost : WayFlags;       -- own way read out this cycle, the chain sees LOST next cycle
begin
  retry := RETRY_NONE;
  for v : Way do
    lost[v] := false;
  endfor;

  -- READ STAGE (before this cycle's write)
  if pipe_valid[0] & pipe[0].kind != OP_FILL & !pipe[0].skip_read then
    pipe[0].value := data[pipe[0].way];
  endif;

  -- EXECUTE STAGE
  if pipe_valid[1] & pipe[1].kind = OP_ATOMIC then
    if pipe[1].skip_read then
      in_value := forward_row[pipe[1].way];
    else
      in_value := pipe[1].value;
    endif;
    assert in_value < MAX_VER "value out of range";
    pipe[1].value := in_value + 1;
    forward_row[pipe[1].way] := in_value + 1;
  endif;

  -- WRITE STAGE
  if pipe_valid[2] then
    op := pipe[2];
    switch op.kind
    case OP_ATOMIC:
      assert tag[op.way].present & tag[op.way].line = op.line
        & tag[op.way].valid & unique[op.line] "write to a way not held Unique";
      assert op.value = latest[op.line] + 1 "write differs from the serial replay";
      assert !executed[op.order] "sequence executed twice";
      executed[op.order] := true;
      assert op.order > written_order[op.line] "same-line order broken";
      written_order[op.line] := op.order;
      latest[op.line] := op.value;
      data[op.way] := op.value;
      free_tracker(op.entry);
    case OP_FILL:
      assert tag[op.way].present & tag[op.way].line = op.line & tag[op.way].fill_due
        "fill into a way reserved for another line";
      assert op.value = latest[op.line] "fill brings stale data";
      data[op.way] := op.value;
      tag[op.way].valid := true;
      tag[op.way].fill_due := false;
      unique[op.line] := true;
      if snp.phase = SNP_WAIT_FILL & snp.line = op.line then
        snp.phase := SNP_HOLD;
        snp.way := op.way;
        snp.count := hold_count(queued(op.line));
        snp.delay := 0;
        snp.ops := 0;
      endif;
    case OP_READOUT:
      assert unique[op.line] "read-out of a line not held";
      mem[op.line] := op.value;
      home_unit[op.line] := false;
      unique[op.line] := false;
      if !op.victim then
        snoop_done();
      endif;
      if op.victim then
        undefine wb;
        wb.busy := false;
        if snp.phase = SNP_WAIT_WB & snp.line = op.line then
          snoop_done();
        endif;
      endif;
      if tag[op.way].present & tag[op.way].line = op.line then
        if chain_busy(op.line) | (c2.valid & c2.line = op.line) then
          -- tag kept and pinned, the chain acquires the line again
          tag[op.way].valid := false;
          lost[op.way] := true;
          undefine data[op.way];
          undefine forward_row[op.way];
        else
          drop_way(op.way);
        endif;
      endif;
    endswitch;
  endif;

  -- ADVANCE
  pipe[2] := pipe[1];
  pipe_valid[2] := pipe_valid[1];
  pipe[1] := pipe[0];
  pipe_valid[1] := pipe_valid[0];
  undefine pipe[0];
  pipe_valid[0] := false;
  if !pipe_valid[1] then
    undefine pipe[1];
  endif;
  if !pipe_valid[2] then
    undefine pipe[2];
  endif;

  -- ISSUE: fills, then read-outs, then the oldest ready atomic
  issue_valid := false;
  undefine issue;
  if mb.busy & mb.granted & !tag[mb.way].readout_due then
    issue_op(issue, issue_valid, OP_FILL, mb.way, mb.line);
    issue.value := mem[mb.line];
    undefine mb;
    mb.busy := false;
  elsif late.busy & late.granted then
    issue_op(issue, issue_valid, OP_FILL, late.way, late.line);
    issue.value := mem[late.line];
    undefine late;
    late.busy := false;
  endif;
  if !issue_valid then
    for v : Way do
      if !issue_valid & tag[v].readout_due & !in_flight_on(v) then
        issue_op(issue, issue_valid, OP_READOUT, v, wb.line);
        issue.victim := true;
        tag[v].readout_due := false;
      endif;
    endfor;
  endif;
  if !issue_valid & snp.phase = SNP_HOLD & snp.delay = 0
     & (snp.count = 0 | queued(snp.line) + ((c2.valid & c2.line = snp.line) ? 1 : 0) = 0)
     & !in_flight_on(snp.way) then
    issue_op(issue, issue_valid, OP_READOUT, snp.way, snp.line);
    snp.phase := SNP_READOUT;
  endif;
  if !issue_valid then
    best_valid := false;
    for u : Trk do
      if trk[u].valid & isundefined(trk[u].prev) & !trk[u].issued
         & !isundefined(trk[u].way) & tag[trk[u].way].valid
         & !(snp.phase = SNP_HOLD & snp.way = trk[u].way & snp.count = 0 & snp.delay = 0)
         & !(snp.phase = SNP_READOUT & snp.way = trk[u].way) then
        if !best_valid then
          best := u;
          best_valid := true;
        elsif trk[u].order < trk[best].order then
          best := u;
        endif;
      endif;
    endfor;
    if best_valid then
      w := trk[best].way;
      issue_op(issue, issue_valid, OP_ATOMIC, w, trk[best].line);
      issue.entry := best;
      issue.order := trk[best].order;
      -- an older op on the granule has not written yet, so skip the read
      issue.skip_read := FIX_FORWARD
        & (exists s : Stage do s > 0 & pipe_valid[s] & pipe[s].kind = OP_ATOMIC
                               & pipe[s].way = w endexists);
      trk[best].issued := true;
      if snp.phase = SNP_HOLD & snp.line = trk[best].line then
        assert snp.ops < HOLD_OPS "more operations after the snoop than the hold count";
        snp.ops := snp.ops + 1;
        if snp.delay = 0 then
          snp.count := snp.count - 1;
        endif;
      endif;
      -- head moves on issue
      for u : Trk do
        if trk[u].valid & !isundefined(trk[u].prev) & trk[u].prev = best then
          undefine trk[u].prev;
        endif;
      endfor;
    endif;
  endif;
  if issue_valid then
    pipe[0] := issue;
    pipe_valid[0] := true;
  endif;

  -- HOLD BUDGET COUNTED LATE
  if snp.phase = SNP_HOLD & snp.delay > 0 then
    snp.delay := snp.delay - 1;
    if snp.delay = 0 then
      snp.count := hold_count(queued(snp.line));
    endif;
  endif;

  -- MISS TIMEOUT
  if timeout then
    timeouts := timeouts + 1;
    for u : Trk do
      if trk[u].valid & trk[u].line = mb.line & !trk[u].issued then
        -- answered RETRY, the slot is FREE again
        seen[trk[u].order] := false;
        free_tracker(u);
      endif;
    endfor;
    if c2.valid & c2.line = mb.line then
      -- the entry being allocated is answered RETRY as well
      seen[c2.order] := false;
      undefine c2;
      c2.valid := false;
    endif;
    if FIX_TIMEOUT_PIN then
      mb.timed_out := true;
    else
      late.busy := true;
      late.way := mb.way;
      late.line := mb.line;
      late.granted := false;
      tag[mb.way].fill_due := false;
      if !chain_busy(mb.line) then
        drop_way(mb.way);
      endif;
      undefine mb;
      mb.busy := false;
    endif;
  endif;

  -- GRANT
  if grant then
    if mb.busy & !mb.granted then
      mb.granted := true;
    else
      late.granted := true;
    endif;
  endif;

  -- TAG STAGE (fill completion was applied at the write stage)
  if VICTIM_LAST then
    snoop_match(snoop);
    tag_lookup(req, tag);
    victim_pick_registered(lost, snoop != IN_NONE);
    register_candidate();
  elsif LOOKUP_FIRST then
    tag_lookup(req, tag);
    snoop_match(snoop);
    victim_pick();
  else
    snoop_match(snoop);
    tags_before_pick := tag;
    victim_pick();
    if FIX_SAME_CYCLE_PIN then
      tag_lookup(req, tag);
    else
      tag_lookup(req, tags_before_pick);
    endif;
  endif;
end;
end;

-- START
startstate
begin
  undefine c2;
  c2.valid := false;
  for t : Trk do
    trk[t].valid := false;
  endfor;
  for w : Way do
    tag[w].present := false;
    tag[w].valid := false;
    tag[w].fill_due := false;
    tag[w].readout_due := false;
    tag[w].lookup_pin := false;
  endfor;
  mb.busy := false;
  undefine late;
  late.busy := false;
  wb.busy := false;
  snp.phase := SNP_IDLE;
  for s : Stage do
    pipe_valid[s] := false;
  endfor;
  for l : Line do
    mem[l] := 0;
    home_unit[l] := false;
    unique[l] := false;
    latest[l] := 0;
    written_order[l] := 0;
  endfor;
  next_order := 0;
  next_alloc := 0;
  for o : Order do
    seen[o] := false;
    executed[o] := false;
  endfor;
  copies := 0;
  offered := 0;
  snoops := 0;
  timeouts := 0;
  retry := RETRY_NONE;
  undefine candidate;
  if VICTIM_LAST then
    register_candidate();
  endif;
end;

-- PROPERTIES
invariant "one chain head per line"
  forall t : Trk do forall u : Trk do
    (t != u & trk[t].valid & trk[u].valid & trk[t].line = trk[u].line
     & !trk[t].issued & !trk[u].issued)
    -> !(isundefined(trk[t].prev) & isundefined(trk[u].prev))
  endforall endforall;

invariant "unit Unique only with the home record"
  forall l : Line do unique[l] -> home_unit[l] endforall;

invariant "resident data is the latest"
  forall w : Way do
    (tag[w].present & tag[w].valid) -> data[w] = latest[tag[w].line]
      | exists s : Stage do pipe_valid[s] & pipe[s].way = w & pipe[s].kind = OP_ATOMIC endexists
  endforall;

liveness "the unit drains"
  idle();

-- REACHABILITY
cover "snoop held behind queued ops" snp.phase = SNP_HOLD & snp.count > 0;
cover "snoop waits for a fill" snp.phase = SNP_WAIT_FILL;
cover "snoop waits for a victim read-out" HIDE_VICTIM_COVER | snp.phase = SNP_WAIT_WB;
cover "victim read-out pending" HIDE_VICTIM_COVER | wb.busy;
cover "read skipped for forwarding" exists s : Stage do pipe_valid[s] & pipe[s].skip_read endexists;
cover "late grant after timeout" mb.busy & mb.timed_out & mb.granted;
cover "every way valid" forall w : Way do tag[w].valid endforall;
cover "snoop hits the lookup cycle" c2.valid & snp.phase = SNP_HOLD & snp.line = c2.line;
cover "chain of three" forall t : Trk do trk[t].valid & trk[t].line = 0 endforall;
cover "copy offered" copies = MAX_COPY;
cover "request meets a snoop on an idle line"
  snp.phase = SNP_HOLD & snp.count = 0 & c2.valid & c2.line = snp.line
  & !isundefined(c2.hit_way);
cover "victim pick retries on a snoop"
  !VICTIM_LAST | HIDE_VICTIM_COVER | retry = RETRY_SNOOP;
cover "victim pick retries on a lookup hit"
  !VICTIM_LAST | HIDE_VICTIM_COVER | retry = RETRY_LOOKUP;
cover "chain acquires its own way again"
  LOOKUP_FIRST | exists t : Trk do
    trk[t].valid & !isundefined(trk[t].way) & tag[trk[t].way].present
    & tag[trk[t].way].line = trk[t].line & !tag[trk[t].way].valid
    & !tag[trk[t].way].fill_due
  endexists;
