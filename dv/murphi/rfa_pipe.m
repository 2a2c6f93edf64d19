-- Cycle model of the request stage, tag stage, tracker chains, misses and snoop hold.

-- SIZES AND FIX SWITCHES
const
  NUM_TRK : 3;
  NUM_CHAIN : 2;
  NUM_WAY : 2;
  NUM_LINE : 2;          -- every line maps to the one set, 2 or 3
  NUM_MB : 1;            -- miss buffers, each with its writeback slot
  WB_ACK_LATE : false;   -- a writeback slot waits for WB_ACK after its read-out
  MAX_REQ : 4;           -- requests offered in one run
  MAX_COPY : 1;          -- retransmitted copies in one run
  MAX_SNOOP : 2;
  MAX_TIMEOUT : 1;
  HOLD_OPS : 2;          -- snoop hold count, cut down from 4
  MAX_VER : MAX_REQ;
  HIDE_VICTIM_COVER : false;     -- no victims with two ways and two lines
  HIDE_RECORD_VETO_COVER : false;  -- three lines in two ways need a fourth request for it

  FIX_LINK_BEHIND : true;        -- I2 joins the chain that the I3 allocation starts
  FIX_ALLOC_BYPASS : true;       -- I1 CAM compares with the I3 allocation
  FIX_COMMIT_BYPASS : true;      -- dedupe classifies against the I3 commit
  FIX_MERGE_CORRECTION : true;   -- I2 turns NEW into MERGE against the I3 commit
  FIX_END_GUARD : true;          -- no chain end while an admitted request in I2 names it
  FIX_END_RESTART : true;        -- I2 starts a new chain when its chain ended in its I1
  FIX_RECORD_UPDATE : true;      -- the lookup record follows its way through I2
  FIX_RECORD_VETO : true;        -- no victim on the way of an allocating I3 record
  FIX_RECORD_PIN : true;         -- the snoop match counts an allocating I3 record as a chain pin
  FIX_I3_EVENTS : true;          -- events of I3 reach the chain that I3 starts
  FIX_READ_PIN : true;           -- no I3 pin on a way that a read-out read of the cycle empties
  FIX_WAIT_CARRY : true;         -- a snoop wait on a PEND way reaches a chain that starts on it
  WAIT_AS_HELD : true;           -- the record reports that way HELD, else the chain starts held
  FIX_SNOOP_VETO : true;         -- no victim on a way whose tag is the line of the cycle's snoop
  FIX_TAKE_VETO : true;          -- no victim on a way taken by the snoop match of the cycle before
  FIX_USABLE_VETO : true;        -- no victim while ca_set_usable is low
  FIX_MISS_NEW : true;           -- no acknowledge while tr_miss_new
  FIX_ACK_GAP : true;            -- no acknowledge in the cycle after one
  FIX_SNOOP_PIN : true;          -- a HELD or SNOOPED way is never a victim
  FIX_FORWARD : true;            -- same-granule read skip and forwarding
  FIX_TIMEOUT_PIN : true;        -- a timed-out miss keeps its buffer and fill pin
  FIX_MISS_SKIP_BLOCKED : true;  -- a head with no usable way does not block younger ones

type
  Trk : 0..NUM_TRK - 1;
  Chain : 0..NUM_CHAIN - 1;
  Way : 0..NUM_WAY - 1;
  Line : 0..NUM_LINE - 1;
  Mb : 0..NUM_MB - 1;
  MbPick : 0..NUM_MB;    -- NUM_MB names none
  Ver : 0..MAX_VER;
  Order : 0..MAX_REQ;
  Stage : 0..2;          -- read, execute, write
  Budget : 0..HOLD_OPS;

  WayState : enum { W_INV, W_PEND, W_VALID, W_HELD, W_SNOOPED, W_REACQ };
  LineState : enum { L_HOLDS, L_WAIT_FILL, L_WAIT_LOST, L_NEED };
  SnpKind : enum { K_MISS, K_IDLE, K_CHAIN, K_PEND, K_GONE };
  SnpPhase : enum { SNP_IDLE, SNP_MATCH, SNP_WAIT_FILL, SNP_WAIT_WB, SNP_HOLD, SNP_READOUT };
  OpKind : enum { OP_ATOMIC, OP_FILL, OP_READOUT };
  Input : enum { IN_NONE, IN_LINE0, IN_LINE1, IN_LINE2,
                 IN_COPY };  -- IN_COPY resends the last request
  GrantPick : 0..NUM_MB + 1;  -- NUM_MB names none, NUM_MB + 1 the late grant
  Mark : enum { MARK_NONE, MARK_LINK_BEHIND, MARK_ALLOC_BYPASS, MARK_COMMIT_BYPASS,
                MARK_MERGE_CORRECTION, MARK_RECORD_VETO, MARK_SNOOP_VETO, MARK_TAKE_VETO,
                MARK_I3_EVENT, MARK_RECORD_DROP, MARK_RECORD_PIN, MARK_END_HELD,
                MARK_OWN_WAY, MARK_END_RESTART };

  WayRecord : record
    state : WayState;
    line : Line;         -- undefined when INV
    chain_pin : boolean;
    snoop_wait : boolean;
    rdo_due : boolean;   -- victim read-out still to be accepted
  end;
  WayArray : array [Way] of WayRecord;

  WayUpdate : record     -- one update record of the tag stage
    valid : boolean;
    way : Way;
  end;

  Lookup : record
    hit : boolean;
    way : Way;
    state : WayState;
  end;

  Op : record
    kind : OpKind;
    way : Way;
    line : Line;
    entry : Trk;
    skip_read : boolean;
    victim : Mb;         -- writeback slot of a victim read-out, undefined for a snoop
    value : Ver;
    order : Order;
  end;

var
  -- REQUEST STAGE
  i2 : record
    valid : boolean;
    line : Line;
    order : Order;
    merge : boolean;     -- dedupe class is not NEW
    cam_hit : boolean;
    cam_chain : Chain;
    rec : Lookup;
  end;
  i3 : record
    valid : boolean;     -- allocated, committed, lk_alloc
    line : Line;
    order : Order;
    join : boolean;
    chain : Chain;       -- chain joined, undefined when it starts one
    rec : Lookup;
  end;

  -- TRACKER
  trk : array [Trk] of record
    valid : boolean;
    chain : Chain;
    prev : Trk;          -- undefined at the chain head
    issued : boolean;
    order : Order;       -- request identity and age
  end;
  ch : array [Chain] of record
    valid : boolean;
    line : Line;
    way : Way;           -- undefined until the chain has a way
    state : LineState;
    held : boolean;      -- the snoop hold is armed on the chain
  end;
  alloc_ok : boolean;    -- tr_alloc_ok
  alloc_two_ok : boolean;
  miss : record          -- tr_miss_*
    valid : boolean;
    chain : Chain;
    line : Line;
    new : boolean;
  end;
  last : record          -- the miss presented in the cycle before
    valid : boolean;
    chain : Chain;
  end;
  chain_end : WayUpdate; -- tr_chain_end

  -- TAG STAGE
  way : WayArray;        -- state registers
  data : array [Way] of Ver;
  forward_row : array [Way] of Ver;
  candidate : Way;       -- undefined when the set has none
  set_usable : boolean;  -- ca_set_usable
  rec_end : WayUpdate;
  rec_accept : WayUpdate;
  rec_read : WayUpdate;
  rec_fill : WayUpdate;
  ack : record           -- ca_miss_*, ca_vic_*, ca_mb_alloc
    valid : boolean;
    way : Way;
    line : Line;
    victim : boolean;
    victim_line : Line;
  end;

  -- COHERENCE AGENT
  mb_ok : boolean;       -- co_mb_ok
  mb : array [Mb] of record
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
  wb : array [Mb] of record
    busy : boolean;
    way : Way;
    line : Line;
    taken : boolean;     -- read-out taken by the cache
    written : boolean;   -- data out, WB_ACK owed
  end;
  snp : record
    phase : SnpPhase;
    line : Line;
    kind : SnpKind;      -- registered match result
    way : Way;
    armed : boolean;     -- a hold budget runs on the way
    count : Budget;
    limit : Budget;      -- ghost, atomics allowed after the match
    ops : 0..NUM_TRK;    -- ghost, atomics issued on the line since the match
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
  last_line : Line;
  seen : array [Order] of boolean;         -- dedupe slot not FREE
  executed : array [Order] of boolean;
  copies : 0..MAX_COPY;
  offered : 0..MAX_REQ;
  snoops : 0..MAX_SNOOP;
  timeouts : 0..MAX_TIMEOUT;
  mark : Mark;                             -- a case reached in this cycle, for the covers

-- HELPERS
function way_of(ways : WayArray; l : Line; var w : Way) : boolean;
begin
  for v : Way do
    if ways[v].state != W_INV then
      if ways[v].line = l then
        w := v;
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function line_of(i : Input) : Line;
begin
  switch i
  case IN_LINE0:
    return 0;
  case IN_LINE1:
    return 1;
  else
    return NUM_LINE - 1;
  endswitch;
end;

function chain_of_line(l : Line; var c : Chain) : boolean;
begin
  for d : Chain do
    if ch[d].valid then
      if ch[d].line = l then
        c := d;
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function on_way(c : Chain; w : Way) : boolean;
begin
  return ch[c].valid & !isundefined(ch[c].way) & ch[c].way = w;
end;

function queued_on(w : Way) : 0..NUM_TRK;
var n : 0..NUM_TRK;
begin
  n := 0;
  for t : Trk do
    if trk[t].valid & !trk[t].issued then
      if on_way(trk[t].chain, w) then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

-- Entries waiting on the chains of way w that the snoop hold is armed on
function queued_held(w : Way) : 0..NUM_TRK;
var n : 0..NUM_TRK;
begin
  n := 0;
  for t : Trk do
    if trk[t].valid & !trk[t].issued then
      if on_way(trk[t].chain, w) & ch[trk[t].chain].held then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function live(c : Chain) : boolean;
begin
  return exists t : Trk do trk[t].valid & trk[t].chain = c endexists;
end;

function budget(q : 0..NUM_TRK) : Budget;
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

function pinned(r : WayRecord) : boolean;
begin
  return r.chain_pin | r.state = W_PEND | (FIX_SNOOP_PIN & r.state = W_SNOOPED);
end;

function holds_line(r : WayRecord) : boolean;
begin
  return r.state = W_VALID | r.state = W_HELD | r.state = W_SNOOPED;
end;

function usable(r : WayRecord) : boolean;
begin
  return (r.state = W_INV | r.state = W_REACQ
          | (FIX_SNOOP_PIN & r.state = W_VALID) | (!FIX_SNOOP_PIN & holds_line(r)))
    & !pinned(r);
end;

function empty(r : WayRecord) : boolean;
begin
  return r.state = W_INV | (r.state = W_REACQ & !r.chain_pin);
end;

function hold_blocks(c : Chain) : boolean;
begin
  return ch[c].held & snp.phase != SNP_IDLE & snp.armed & snp.count = 0;
end;

function hold_done() : boolean;
begin
  return !snp.armed | snp.count = 0 | queued_held(snp.way) = 0;
end;

function idle() : boolean;
begin
  return !i2.valid & !i3.valid & !ack.valid & !late.busy & snp.phase = SNP_IDLE
    & (forall m : Mb do !mb[m].busy & !wb[m].busy endforall)
    & (forall t : Trk do !trk[t].valid endforall)
    & (forall s : Stage do !pipe_valid[s] endforall);
end;

procedure clear_update(var u : WayUpdate);
begin
  undefine u;
  u.valid := false;
end;

procedure set_update(var u : WayUpdate; w : Way);
begin
  u.valid := true;
  u.way := w;
end;

procedure clear_way(var r : WayRecord);
begin
  undefine r;
  r.state := W_INV;
  r.chain_pin := false;
  r.snoop_wait := false;
  r.rdo_due := false;
end;

procedure free_entry(t : Trk);
begin
  undefine trk[t];
  trk[t].valid := false;
end;

procedure free_chain(c : Chain);
begin
  undefine ch[c];
  ch[c].valid := false;
end;

procedure snoop_done();
begin
  undefine snp;
  snp.phase := SNP_IDLE;
  for c : Chain do
    if ch[c].valid then
      ch[c].held := false;
    endif;
  endfor;
end;

-- Arm the hold on every chain of way w, and on the chain that I3 starts on it
procedure arm_way(w : Way; var arm_start : boolean);
begin
  for c : Chain do
    if on_way(c, w) then
      ch[c].held := true;
    endif;
  endfor;
  if i3.valid & !i3.join & i3.rec.hit then
    if i3.rec.way = w then
      arm_start := true;
    endif;
  endif;
end;

procedure issue_op(var op : Op; var valid : boolean; k : OpKind; w : Way; l : Line);
begin
  undefine op;
  op.kind := k;
  op.way := w;
  op.line := l;
  op.skip_read := false;
  valid := true;
end;

-- Waiting entries of the chain on way w, answered RETRY
procedure retry_waiting(w : Way);
begin
  for t : Trk do
    if trk[t].valid & !trk[t].issued then
      if on_way(trk[t].chain, w) & ch[trk[t].chain].state = L_WAIT_FILL then
        seen[trk[t].order] := false;
        free_entry(t);
      endif;
    endif;
  endfor;
end;

-- Line state of a chain that starts from an I3 lookup record
procedure start_state(c : Chain; r : Lookup);
begin
  ch[c].held := false;
  if !r.hit then
    undefine ch[c].way;
    ch[c].state := L_NEED;
  else
    ch[c].way := r.way;
    switch r.state
    case W_VALID:
      ch[c].state := L_HOLDS;
    case W_PEND:
      ch[c].state := L_WAIT_FILL;
    case W_HELD, W_SNOOPED:
      ch[c].state := L_WAIT_LOST;
    else
      ch[c].state := L_NEED;
    endswitch;
  endif;
end;


-- CLOCK
-- One rule firing is one cycle, and the ruleset chooses the cycle's inputs. The request
-- input is the flit in I1. Decisions read registers and the corrected state, and their
-- results are written behind them.
ruleset req : Input; snoop : Input; grant : GrantPick; timeout : MbPick; wb_ack : MbPick do
rule "clock"
  (req != IN_NONE -> offered < MAX_REQ)
  & (req = IN_COPY -> (next_order > 0 & copies < MAX_COPY))
  & (req = IN_LINE2 -> NUM_LINE > 2)
  & (snoop = IN_COPY -> false)
  & (snoop = IN_LINE2 -> NUM_LINE > 2)
  & (snoop != IN_NONE -> (snoops < MAX_SNOOP & home_unit[line_of(snoop)]))
  & (snoop != IN_NONE -> snp.phase = SNP_IDLE)
  & (timeout != NUM_MB -> (timeouts < MAX_TIMEOUT & mb[timeout].busy
                           & !mb[timeout].granted & !mb[timeout].timed_out))
  & (grant < NUM_MB -> (mb[grant].busy & !mb[grant].granted))
  & (grant = NUM_MB + 1 -> (late.busy & !late.granted))
  & (wb_ack != NUM_MB -> (WB_ACK_LATE & wb[wb_ack].busy & wb[wb_ack].written))
==>
var
  raw : WayArray;        -- state registers
  view : WayArray;       -- corrected state, as the tag decisions read it
  ev_fill : WayUpdate;   -- FILL_DONE
  ev_lost : WayUpdate;   -- LOST
  ack_in : boolean;      -- acknowledge of the miss presented in the cycle before
  was_match : boolean;
  new_accept : WayUpdate;
  new_read : WayUpdate;
  new_fill : WayUpdate;
  done_valid : boolean;
  done_entry : Trk;      -- entry whose atomic is written
  op : Op;
  issue : Op;
  issue_valid : boolean;
  best : Trk;
  best_valid : boolean;
  in_value : Ver;
  w : Way;
  found : boolean;
  l : Line;
  order : Order;
  i1_merge : boolean;
  cam_hit : boolean;
  cam_chain : Chain;
  i1_rec : Lookup;
  kind : SnpKind;
  snp_way : Way;
  i3_pin_way : Way;      -- way of the allocating I3 record, undefined if none
  ack_now : boolean;
  victim_way : Way;
  victim_valid : boolean;
  victim_line : Line;
  own : boolean;
  end_chain : Chain;
  end_valid : boolean;
  end_way : Way;         -- undefined when the ended chain has no way
  i2_kept_way : Way;     -- way of the registered I2 record, left out of the next candidate
  took_way : Way;        -- way that the snoop match of the cycle before took
  pin_view : WayArray;   -- corrected state with the lookup pin of I3, for the candidate
  start_chain : Chain;   -- chain pick register
  entry : Trk;
  c : Chain;
  pick : Chain;
  pick_valid : boolean;
  pick_order : Order;
  admitted : boolean;
  room : boolean;
  arm_start : boolean;   -- the snoop arms the chain that I3 starts
  cam_live : boolean;    -- the chain of the I2 lookup is still valid
  next_i3_join : boolean;
  next_i3_chain : Chain;
  tail : boolean;
  n : 0..NUM_TRK;
  free_trk : 0..NUM_TRK;
  free_chain_count : 0..NUM_CHAIN;
begin
  mark := MARK_NONE;
  arm_start := false;
  done_valid := false;
  undefine done_entry;
  clear_update(new_accept);
  clear_update(new_read);
  clear_update(new_fill);
  raw := way;
  ev_fill := rec_fill;
  ev_lost := rec_read;
  ack_in := ack.valid;
  was_match := snp.phase = SNP_MATCH;
  undefine start_chain;
  for d : Chain do
    if !ch[d].valid & isundefined(start_chain) then
      start_chain := d;
    endif;
  endfor;

  undefine i3_pin_way;
  if i3.valid & i3.rec.hit then
    i3_pin_way := i3.rec.way;
  endif;
  undefine i2_kept_way;
  if i2.valid & i2.rec.hit then
    i2_kept_way := i2.rec.way;
  endif;
  undefine took_way;
  if snp.phase = SNP_MATCH & (snp.kind = K_IDLE | (snp.kind = K_CHAIN & snp.armed)) then
    took_way := snp.way;      -- a CHAIN match on a way already HELD takes nothing
  endif;

  -- I2 admission (lk_admit), from registers
  if i3.valid then
    room := alloc_two_ok;
  else
    room := alloc_ok;
  endif;
  admitted := i2.valid & !i2.merge & room
    & !(FIX_MERGE_CORRECTION & i3.valid & i3.order = i2.order);
  cam_live := false;
  if i2.valid & i2.cam_hit then
    cam_live := ch[i2.cam_chain].valid;
  endif;

  -- UPDATE RECORDS OF THE CYCLE BEFORE, AHEAD OF THE DECISIONS
  if rec_end.valid then
    way[rec_end.way].chain_pin := false;
  endif;
  if rec_accept.valid then
    if way[rec_accept.way].state = W_PEND then
      way[rec_accept.way].rdo_due := false;
    else
      way[rec_accept.way].state := W_SNOOPED;
    endif;
  endif;
  if rec_read.valid then
    undefine data[rec_read.way];
    undefine forward_row[rec_read.way];
    if way[rec_read.way].chain_pin then
      way[rec_read.way].state := W_REACQ;
    else
      clear_way(way[rec_read.way]);
    endif;
  endif;
  if rec_fill.valid then
    assert way[rec_fill.way].state = W_PEND "fill done on a way that is not PEND";
    if way[rec_fill.way].snoop_wait then
      -- the tracker counts the budget of the held chain when FILL_DONE arrives
      way[rec_fill.way].state := W_HELD;
      way[rec_fill.way].snoop_wait := false;
      snp.armed := true;
      snp.count := budget(queued_held(rec_fill.way));
      snp.limit := snp.count;
      snp.ops := 0;
      if snp.phase = SNP_WAIT_FILL then
        snp.phase := SNP_HOLD;
      endif;
    else
      way[rec_fill.way].state := W_VALID;
    endif;
  endif;
  clear_update(rec_accept);
  clear_update(rec_read);
  clear_update(rec_fill);
  view := way;
  pin_view := view;
  if !isundefined(i3_pin_way) then
    if !(FIX_READ_PIN & ev_lost.valid & ev_lost.way = i3_pin_way) then
      pin_view[i3_pin_way].chain_pin := true;
    endif;
  endif;

  -- READ STAGE (before this cycle's write)
  if pipe_valid[0] then
    if pipe[0].kind = OP_READOUT then
      assert unique[pipe[0].line] "read-out of a line not held";
      pipe[0].value := data[pipe[0].way];
      if isundefined(pipe[0].victim) then
        set_update(new_read, pipe[0].way);
      endif;
    elsif pipe[0].kind = OP_ATOMIC & !pipe[0].skip_read then
      pipe[0].value := data[pipe[0].way];
    endif;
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
      assert (view[op.way].state = W_VALID | view[op.way].state = W_HELD
              | view[op.way].state = W_SNOOPED) "write to a way not held Unique";
      assert view[op.way].line = op.line & unique[op.line] "write to a way not held Unique";
      assert op.value = latest[op.line] + 1 "write differs from the serial replay";
      assert !executed[op.order] "sequence executed twice";
      executed[op.order] := true;
      assert op.order > written_order[op.line] "same-line order broken";
      written_order[op.line] := op.order;
      latest[op.line] := op.value;
      data[op.way] := op.value;
      done_valid := true;
      done_entry := op.entry;
    case OP_FILL:
      assert view[op.way].state = W_PEND & view[op.way].line = op.line
        "fill into a way reserved for another line";
      assert op.value = latest[op.line] "fill brings stale data";
      data[op.way] := op.value;
      unique[op.line] := true;
      set_update(new_fill, op.way);
    case OP_READOUT:
      assert unique[op.line] "read-out of a line not held";
      assert op.value = latest[op.line] "read-out of stale data";
      mem[op.line] := op.value;
      home_unit[op.line] := false;
      unique[op.line] := false;
      if isundefined(op.victim) then
        snoop_done();
      else
        if WB_ACK_LATE then
          wb[op.victim].written := true;
        else
          undefine wb[op.victim];
          wb[op.victim].busy := false;
        endif;
        if snp.phase = SNP_WAIT_WB & snp.line = op.line then
          snoop_done();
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

  -- SNOOP MATCH
  if snoop != IN_NONE then
    snoops := snoops + 1;
    l := line_of(snoop);
    undefine snp;
    snp.phase := SNP_MATCH;
    snp.line := l;
    snp.armed := false;
    snp.limit := 0;
    snp.ops := 0;
    if !way_of(view, l, snp_way) then
      kind := K_MISS;
    else
      snp.way := snp_way;
      switch view[snp_way].state
      case W_PEND:
        kind := K_PEND;
        way[snp_way].snoop_wait := true;
        arm_way(snp_way, arm_start);
      case W_VALID:
        if view[snp_way].chain_pin
           | (FIX_RECORD_PIN & !isundefined(i3_pin_way) & i3_pin_way = snp_way) then
          if !view[snp_way].chain_pin then
            mark := MARK_RECORD_PIN;
          endif;
          kind := K_CHAIN;
          way[snp_way].state := W_HELD;
          n := queued_on(snp_way);
          if !isundefined(i3_pin_way) & i3_pin_way = snp_way & !i3.join then
            n := n + 1;
          elsif i3.valid & i3.join then
            if on_way(i3.chain, snp_way) then
              n := n + 1;
            endif;
          endif;
          arm_way(snp_way, arm_start);
          snp.armed := true;
          snp.count := budget(n);
          snp.limit := snp.count;
        else
          kind := K_IDLE;
          way[snp_way].state := W_SNOOPED;
        endif;
      case W_HELD:
        kind := K_CHAIN;
      else
        kind := K_GONE;
      endswitch;
    endif;
    snp.kind := kind;
  endif;

  -- ISSUE: fills, then read-outs, then the oldest ready atomic, from the way state at the
  -- start of the cycle
  issue_valid := false;
  undefine issue;
  for b : Mb do
    if !issue_valid & mb[b].busy & mb[b].granted & !view[mb[b].way].rdo_due then
      issue_op(issue, issue_valid, OP_FILL, mb[b].way, mb[b].line);
      issue.value := mem[mb[b].line];
      undefine mb[b];
      mb[b].busy := false;
    endif;
  endfor;
  if !issue_valid & late.busy & late.granted then
    issue_op(issue, issue_valid, OP_FILL, late.way, late.line);
    issue.value := mem[late.line];
    undefine late;
    late.busy := false;
  endif;
  for b : Mb do
    if !issue_valid & wb[b].busy & !wb[b].taken & !in_flight_on(wb[b].way) then
      issue_op(issue, issue_valid, OP_READOUT, wb[b].way, wb[b].line);
      issue.victim := b;
      wb[b].taken := true;
      set_update(new_accept, wb[b].way);
    endif;
  endfor;
  if !issue_valid & snp.phase = SNP_HOLD & !was_match & hold_done()
     & !in_flight_on(snp.way) then
    issue_op(issue, issue_valid, OP_READOUT, snp.way, snp.line);
    snp.phase := SNP_READOUT;
    set_update(new_accept, snp.way);
  endif;
  if !issue_valid then
    best_valid := false;
    for t : Trk do
      if trk[t].valid & isundefined(trk[t].prev) & !trk[t].issued then
        c := trk[t].chain;
        if ch[c].valid & ch[c].state = L_HOLDS & !hold_blocks(c) then
          if !best_valid then
            best := t;
            best_valid := true;
          elsif trk[t].order < trk[best].order then
            best := t;
          endif;
        endif;
      endif;
    endfor;
    if best_valid then
      c := trk[best].chain;
      w := ch[c].way;
      issue_op(issue, issue_valid, OP_ATOMIC, w, ch[c].line);
      issue.entry := best;
      issue.order := trk[best].order;
      -- an older op on the granule has not written yet, so skip the read
      issue.skip_read := FIX_FORWARD
        & (exists s : Stage do pipe_valid[s] & pipe[s].kind = OP_ATOMIC
                               & pipe[s].way = w endexists);
      trk[best].issued := true;
      if snp.phase != SNP_IDLE & snp.line = ch[c].line then
        snp.ops := snp.ops + 1;
        assert snp.ops <= snp.limit "more operations after the snoop than the hold count";
        if snp.armed & ch[c].held then
          snp.count := snp.count - 1;
        endif;
      endif;
      for u : Trk do
        if trk[u].valid & !isundefined(trk[u].prev) then
          if trk[u].prev = best then
            undefine trk[u].prev;
          endif;
        endif;
      endfor;
    endif;
  endif;
  if issue_valid then
    pipe[0] := issue;
    pipe_valid[0] := true;
  endif;

  -- SNOOP RESULT, read by rfa_coh one cycle after the match
  if was_match then
    switch snp.kind
    case K_MISS, K_GONE:
      found := false;
      for b : Mb do
        if wb[b].busy & wb[b].line = snp.line then
          found := true;
          if !wb[b].written then
            snp.phase := SNP_WAIT_WB;
          endif;
        endif;
      endfor;
      if !found then
        home_unit[snp.line] := false;
      endif;
      if snp.phase = SNP_MATCH then
        snoop_done();
      endif;
    case K_IDLE, K_CHAIN:
      snp.phase := SNP_HOLD;
    case K_PEND:
      if snp.armed then
        snp.phase := SNP_HOLD;
      else
        snp.phase := SNP_WAIT_FILL;
      endif;
    endswitch;
  endif;

  -- VICTIM PICK for the miss presented in this cycle
  ack_now := false;
  victim_valid := false;
  own := false;
  if miss.valid & mb_ok & !(FIX_MISS_NEW & miss.new) & !(FIX_ACK_GAP & ack.valid) then
    if way_of(view, miss.line, w) then
      own := view[w].state = W_REACQ;
    endif;
    if own then
      ack_now := true;
      victim_way := w;
      mark := MARK_OWN_WAY;
    elsif !isundefined(candidate) then
      -- The snoop of the cycle is compared by line, because its match is too late for the
      -- pick. An INV way keeps no tag in the model, so it is never refused this way.
      if FIX_SNOOP_VETO & snoop != IN_NONE & view[candidate].state != W_INV
         & view[candidate].line = line_of(snoop) then
        mark := MARK_SNOOP_VETO;
      elsif FIX_TAKE_VETO & !isundefined(took_way) & took_way = candidate then
        mark := MARK_TAKE_VETO;
      elsif FIX_RECORD_VETO & !isundefined(i3_pin_way) & i3_pin_way = candidate then
        mark := MARK_RECORD_VETO;
      elsif set_usable | !FIX_USABLE_VETO then
        assert !(FIX_SNOOP_VETO & FIX_TAKE_VETO & FIX_RECORD_VETO & FIX_ACK_GAP)
               | usable(view[candidate])
          "victim not usable in the corrected state";
        ack_now := true;
        victim_way := candidate;
        if holds_line(view[candidate]) then
          victim_valid := true;
          victim_line := view[candidate].line;
        endif;
      endif;
    endif;
  endif;

  -- I1: DEDUPE CLASS, TAG LOOKUP AND LINE CAM
  i1_merge := false;
  cam_hit := false;
  undefine cam_chain;
  undefine i1_rec;
  i1_rec.hit := false;
  if req != IN_NONE then
    offered := offered + 1;
    if req = IN_COPY then
      copies := copies + 1;
      l := last_line;
      order := next_order;
    else
      l := line_of(req);
      next_order := next_order + 1;
      order := next_order;
      last_line := l;
    endif;
    i1_merge := seen[order] | (FIX_COMMIT_BYPASS & i3.valid & i3.order = order);
    if !seen[order] & i1_merge then
      mark := MARK_COMMIT_BYPASS;
    endif;
    if way_of(view, l, w) then
      i1_rec.hit := true;
      i1_rec.way := w;
      i1_rec.state := view[w].state;
    endif;
    cam_hit := chain_of_line(l, cam_chain);
    if FIX_ALLOC_BYPASS & i3.valid & !i3.join & i3.line = l then
      cam_hit := true;
      cam_chain := start_chain;
      mark := MARK_ALLOC_BYPASS;
    endif;
  endif;

  -- NEXT STATE OF THE DECISIONS
  if ack_now then
    way[victim_way].state := W_PEND;
    way[victim_way].line := miss.line;
    way[victim_way].chain_pin := true;
    way[victim_way].snoop_wait := false;
    way[victim_way].rdo_due := victim_valid;
    if !victim_valid then
      undefine data[victim_way];
      undefine forward_row[victim_way];
    endif;
  endif;
  if !isundefined(i3_pin_way) then
    if !(FIX_READ_PIN & ev_lost.valid & ev_lost.way = i3_pin_way) then
      way[i3_pin_way].chain_pin := true;
    endif;
  endif;

  -- the I2 record takes the next state of its way
  if i2.valid & FIX_RECORD_UPDATE then
    if i2.rec.hit then
      if way[i2.rec.way].state = W_INV then
        undefine i2.rec;
        i2.rec.hit := false;
        mark := MARK_RECORD_DROP;
      elsif way[i2.rec.way].line != i2.line then
        undefine i2.rec;
        i2.rec.hit := false;
        mark := MARK_RECORD_DROP;
      else
        i2.rec.state := way[i2.rec.way].state;
        if FIX_WAIT_CARRY & WAIT_AS_HELD & way[i2.rec.way].state = W_PEND
           & way[i2.rec.way].snoop_wait then
          i2.rec.state := W_HELD;
        endif;
      endif;
    endif;
    if !i2.rec.hit & ack_now & miss.line = i2.line then
      i2.rec.hit := true;
      i2.rec.way := victim_way;
      i2.rec.state := W_PEND;
    elsif !i2.rec.hit & ack.valid & ack.line = i2.line then
      i2.rec.hit := true;
      i2.rec.way := ack.way;
      i2.rec.state := way[ack.way].state;
    endif;
  endif;

  -- TRACKER DECISIONS, from its registers
  -- chain end, not while an admitted request in I2 or the allocation in I3 names the chain
  end_valid := false;
  for d : Chain do
    if !end_valid & ch[d].valid & !live(d) & !(i3.valid & i3.join & i3.chain = d)
       & !(FIX_END_GUARD & admitted & i2.cam_hit & i2.cam_chain = d) then
      end_chain := d;
      end_valid := true;
    endif;
  endfor;
  undefine end_way;
  if end_valid & !isundefined(ch[end_chain].way) then
    end_way := ch[end_chain].way;
    if view[end_way].state = W_HELD then
      mark := MARK_END_HELD;
    endif;
  endif;

  -- miss for the next cycle. A new miss is kept one more cycle, and an acknowledged one
  -- is left out.
  pick_valid := false;
  if miss.valid & miss.new & !(ack_in & last.chain = miss.chain) then
    if ch[miss.chain].valid & ch[miss.chain].state = L_NEED then
      pick := miss.chain;
      pick_valid := true;
    endif;
  endif;
  if !pick_valid then
    for t : Trk do
      if trk[t].valid & isundefined(trk[t].prev) & !trk[t].issued then
        c := trk[t].chain;
        if ch[c].valid & ch[c].state = L_NEED & !(ack_in & last.chain = c)
           & (!FIX_MISS_SKIP_BLOCKED | set_usable | !isundefined(ch[c].way)) then
          if !pick_valid then
            pick := c;
            pick_order := trk[t].order;
            pick_valid := true;
          elsif trk[t].order < pick_order then
            pick := c;
            pick_order := trk[t].order;
          endif;
        endif;
      endif;
    endfor;
  endif;

  -- TRACKER UPDATES
  -- entry of I3, and the state of a chain it starts
  if i3.valid then
    undefine entry;
    for t : Trk do
      if !trk[t].valid & isundefined(entry) then
        entry := t;
      endif;
    endfor;
    assert !isundefined(entry) "allocation without a free entry";
    if i3.join then
      c := i3.chain;
      assert ch[c].valid & ch[c].line = i3.line "join of a released chain";
    else
      assert !isundefined(start_chain) "allocation without a free chain";
      c := start_chain;
      ch[c].valid := true;
      ch[c].line := i3.line;
      start_state(c, i3.rec);
      if arm_start then
        ch[c].held := true;
      endif;
      if FIX_WAIT_CARRY & !WAIT_AS_HELD & i3.rec.hit then
        if raw[i3.rec.way].state = W_PEND & raw[i3.rec.way].snoop_wait then
          ch[c].held := true;
        endif;
      endif;
      if FIX_I3_EVENTS & !isundefined(ch[c].way) then
        if ev_fill.valid & ev_fill.way = ch[c].way & ch[c].state = L_WAIT_FILL then
          ch[c].state := L_HOLDS;
          mark := MARK_I3_EVENT;
        endif;
        if ev_lost.valid & ev_lost.way = ch[c].way
           & (ch[c].state = L_HOLDS | ch[c].state = L_WAIT_LOST) then
          -- the read-out found no pin, so the way is empty
          ch[c].state := L_NEED;
          undefine ch[c].way;
          mark := MARK_I3_EVENT;
        endif;
      endif;
    endif;
    for t : Trk do
      if trk[t].valid & !trk[t].issued & trk[t].chain = c then
        tail := true;
        for u : Trk do
          if trk[u].valid & !isundefined(trk[u].prev) then
            if trk[u].prev = t then
              tail := false;
            endif;
          endif;
        endfor;
        if tail then
          trk[entry].prev := t;
        endif;
      endif;
    endfor;
    trk[entry].valid := true;
    trk[entry].chain := c;
    trk[entry].issued := false;
    trk[entry].order := i3.order;
    seen[i3.order] := true;
  endif;

  -- events and the acknowledge on chains already in the table
  for d : Chain do
    if ch[d].valid & !isundefined(ch[d].way) & !(i3.valid & !i3.join & d = start_chain) then
      if ev_fill.valid & ev_fill.way = ch[d].way & ch[d].state = L_WAIT_FILL then
        ch[d].state := L_HOLDS;
      endif;
      if ev_lost.valid & ev_lost.way = ch[d].way
         & (ch[d].state = L_HOLDS | ch[d].state = L_WAIT_LOST) then
        ch[d].state := L_NEED;
      endif;
    endif;
  endfor;
  if ack_in then
    assert last.valid "acknowledge without a presented miss";
    assert ch[last.chain].valid & ch[last.chain].state = L_NEED
      "acknowledge of a chain that needs no line";
    ch[last.chain].way := ack.way;
    ch[last.chain].state := L_WAIT_FILL;
  endif;

  -- miss timeout: the waiting entries are answered RETRY
  if timeout != NUM_MB then
    timeouts := timeouts + 1;
    retry_waiting(mb[timeout].way);
    if FIX_TIMEOUT_PIN then
      mb[timeout].timed_out := true;
    else
      late.busy := true;
      late.way := mb[timeout].way;
      late.line := mb[timeout].line;
      late.granted := false;
      w := mb[timeout].way;
      if way[w].chain_pin then
        way[w].state := W_REACQ;
      else
        clear_way(way[w]);
      endif;
      for d : Chain do
        if on_way(d, w) & ch[d].state = L_WAIT_FILL then
          ch[d].state := L_NEED;
        endif;
      endfor;
      undefine mb[timeout];
      mb[timeout].busy := false;
    endif;
  endif;

  if done_valid then
    free_entry(done_entry);
  endif;
  if end_valid then
    free_chain(end_chain);
  endif;

  -- COHERENCE AGENT
  if ack_in then
    found := false;
    for b : Mb do
      assert !(wb[b].busy & wb[b].line = ack.line)
        "acquire of a line whose writeback is outstanding";
    endfor;
    for b : Mb do
      if !found & !mb[b].busy & !wb[b].busy then
        found := true;
        mb[b].busy := true;
        mb[b].way := ack.way;
        mb[b].line := ack.line;
        mb[b].granted := false;
        mb[b].timed_out := false;
        if ack.victim then
          wb[b].busy := true;
          wb[b].way := ack.way;
          wb[b].line := ack.victim_line;
          wb[b].taken := false;
          wb[b].written := false;
        endif;
      endif;
    endfor;
    assert found "miss buffer taken twice";
    home_unit[ack.line] := true;
  endif;
  if grant < NUM_MB then
    mb[grant].granted := true;
  elsif grant = NUM_MB + 1 then
    late.granted := true;
  endif;
  if wb_ack != NUM_MB then
    undefine wb[wb_ack];
    wb[wb_ack].busy := false;
  endif;
  -- co_mb_ok for the next cycle, against the line presented in this one
  mb_ok := !late.busy & (exists b : Mb do !mb[b].busy & !wb[b].busy endexists)
    & !(miss.valid & (exists b : Mb do wb[b].busy & wb[b].line = miss.line endexists));

  -- REQUEST STAGE
  -- I2 link behind the I3 allocation
  next_i3_join := false;
  undefine next_i3_chain;
  if i2.valid & !i2.merge then
    if FIX_MERGE_CORRECTION & i3.valid & i3.order = i2.order then
      mark := MARK_MERGE_CORRECTION;
    endif;
    if FIX_LINK_BEHIND & i3.valid & !i3.join & i3.line = i2.line then
      next_i3_join := true;
      next_i3_chain := start_chain;
      mark := MARK_LINK_BEHIND;
    elsif i2.cam_hit & (cam_live | !FIX_END_RESTART) then
      next_i3_join := true;
      next_i3_chain := i2.cam_chain;
    elsif i2.cam_hit then
      mark := MARK_END_RESTART;
    endif;
  endif;
  if admitted then
    i3.valid := true;
    i3.line := i2.line;
    i3.order := i2.order;
    i3.join := next_i3_join;
    if next_i3_join then
      i3.chain := next_i3_chain;
    else
      undefine i3.chain;
    endif;
    i3.rec := i2.rec;
  else
    undefine i3;
    i3.valid := false;
  endif;
  if req != IN_NONE then
    i2.valid := true;
    i2.line := l;
    i2.order := order;
    i2.merge := i1_merge;
    i2.cam_hit := cam_hit;
    if cam_hit then
      i2.cam_chain := cam_chain;
    else
      undefine i2.cam_chain;
    endif;
    i2.rec := i1_rec;
  else
    undefine i2;
    i2.valid := false;
  endif;

  -- TAG STAGE REGISTERS
  -- The candidate reads no decision of the cycle but the lookup pin, and the pick of the next
  -- cycle vetoes what it misses. An empty way goes first, and the way of the I2 record is
  -- taken only when nothing else is usable.
  undefine candidate;
  for pass : 0..1 do
    for v : Way do
      if isundefined(candidate) & empty(pin_view[v]) & usable(pin_view[v])
         & (pass = 1 | isundefined(i2_kept_way) | i2_kept_way != v) then
        candidate := v;
      endif;
    endfor;
    for v : Way do
      if isundefined(candidate) & usable(pin_view[v])
         & (pass = 1 | isundefined(i2_kept_way) | i2_kept_way != v) then
        candidate := v;
      endif;
    endfor;
  endfor;
  set_usable := exists v : Way do usable(way[v]) endexists;
  rec_end := chain_end;
  clear_update(chain_end);
  if !isundefined(end_way) then
    set_update(chain_end, end_way);
  endif;
  rec_accept := new_accept;
  rec_read := new_read;
  rec_fill := new_fill;
  if ack_now then
    ack.valid := true;
    ack.way := victim_way;
    ack.line := miss.line;
    ack.victim := victim_valid;
    if victim_valid then
      ack.victim_line := victim_line;
    else
      undefine ack.victim_line;
    endif;
  else
    undefine ack;
    ack.valid := false;
  endif;

  -- TRACKER REGISTERS
  last.valid := miss.valid;
  if miss.valid then
    last.chain := miss.chain;
  else
    undefine last.chain;
  endif;
  if pick_valid then
    miss.new := !miss.valid | miss.chain != pick;
    miss.valid := true;
    miss.chain := pick;
    miss.line := ch[pick].line;
  else
    undefine miss;
    miss.valid := false;
  endif;
  free_trk := 0;
  for t : Trk do
    if !trk[t].valid then
      free_trk := free_trk + 1;
    endif;
  endfor;
  free_chain_count := 0;
  for d : Chain do
    if !ch[d].valid then
      free_chain_count := free_chain_count + 1;
    endif;
  endfor;
  alloc_ok := free_trk >= 1 & free_chain_count >= 1;
  alloc_two_ok := free_trk >= 2 & free_chain_count >= 2;
end;
end;

-- START
startstate
begin
  undefine i2;
  i2.valid := false;
  undefine i3;
  i3.valid := false;
  for t : Trk do
    undefine trk[t];
    trk[t].valid := false;
  endfor;
  for c : Chain do
    undefine ch[c];
    ch[c].valid := false;
  endfor;
  alloc_ok := true;
  alloc_two_ok := true;
  undefine miss;
  miss.valid := false;
  undefine last;
  last.valid := false;
  clear_update(chain_end);
  for w : Way do
    clear_way(way[w]);
  endfor;
  undefine data;
  undefine forward_row;
  candidate := 0;
  set_usable := true;
  clear_update(rec_end);
  clear_update(rec_accept);
  clear_update(rec_read);
  clear_update(rec_fill);
  undefine ack;
  ack.valid := false;
  mb_ok := true;
  for m : Mb do
    undefine mb[m];
    mb[m].busy := false;
    undefine wb[m];
    wb[m].busy := false;
  endfor;
  undefine late;
  late.busy := false;
  undefine snp;
  snp.phase := SNP_IDLE;
  undefine pipe;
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
  undefine last_line;
  for o : Order do
    seen[o] := false;
    executed[o] := false;
  endfor;
  copies := 0;
  offered := 0;
  snoops := 0;
  timeouts := 0;
  mark := MARK_NONE;
end;

-- PROPERTIES
invariant "one chain per line"
  forall c : Chain do forall d : Chain do
    (c != d & ch[c].valid & ch[d].valid) -> ch[c].line != ch[d].line
  endforall endforall;

invariant "two chains on one way"
  forall c : Chain do forall d : Chain do
    (c != d & ch[c].valid & ch[d].valid & !isundefined(ch[c].way)
     & !isundefined(ch[d].way)) -> ch[c].way != ch[d].way
  endforall endforall;

invariant "line in two ways"
  forall v : Way do forall w : Way do
    (v != w & way[v].state != W_INV & way[w].state != W_INV) -> way[v].line != way[w].line
  endforall endforall;

invariant "unit Unique only with the home record"
  forall l : Line do unique[l] -> home_unit[l] endforall;

invariant "resident data is the latest"
  forall w : Way do
    (way[w].state = W_VALID | way[w].state = W_HELD | way[w].state = W_SNOOPED)
    -> (data[w] = latest[way[w].line]
        | exists s : Stage do pipe_valid[s] & pipe[s].way = w & pipe[s].kind = OP_ATOMIC
          endexists)
  endforall;

liveness "the unit drains"
  idle();

-- REACHABILITY
cover "snoop held behind queued ops" snp.phase = SNP_HOLD & snp.armed & snp.count > 0;
cover "snoop waits for a fill" snp.phase = SNP_WAIT_FILL;
cover "snoop waits for a victim read-out" HIDE_VICTIM_COVER | snp.phase = SNP_WAIT_WB;
cover "victim read-out pending" HIDE_VICTIM_COVER | exists m : Mb do wb[m].busy endexists;
cover "read skipped for forwarding"
  exists s : Stage do pipe_valid[s] & pipe[s].skip_read endexists;
cover "late grant after timeout" MAX_TIMEOUT = 0 |
  exists m : Mb do mb[m].busy & mb[m].timed_out & mb[m].granted endexists;
cover "every way valid" forall w : Way do way[w].state = W_VALID endforall;
cover "chain of three" forall t : Trk do trk[t].valid & trk[t].chain = trk[0].chain endforall;
cover "copy offered" copies = MAX_COPY;
cover "I2 links behind the I3 allocation" mark = MARK_LINK_BEHIND;
cover "I1 finds the chain of the I3 allocation" mark = MARK_ALLOC_BYPASS;
cover "copy merged by the commit bypass" mark = MARK_COMMIT_BYPASS;
cover "copy merged by the I2 correction" mark = MARK_MERGE_CORRECTION;
cover "victim pick held back by a lookup record"
  HIDE_VICTIM_COVER | HIDE_RECORD_VETO_COVER | mark = MARK_RECORD_VETO;
cover "victim pick held back by the snoop's line"
  HIDE_VICTIM_COVER | mark = MARK_SNOOP_VETO;
cover "victim pick held back by the snoop take of the cycle before"
  HIDE_VICTIM_COVER | !FIX_TAKE_VETO | mark = MARK_TAKE_VETO;
cover "event of I3 applied to a new chain" !FIX_I3_EVENTS | mark = MARK_I3_EVENT;
cover "lookup record dropped in I2" mark = MARK_RECORD_DROP;
cover "snoop match counts the I3 record as a pin" mark = MARK_RECORD_PIN;
cover "chain ends while its way is held" mark = MARK_END_HELD;
cover "chain takes its own way again" mark = MARK_OWN_WAY;
cover "request starts a new chain when its chain ended in its I1"
  !FIX_END_RESTART | mark = MARK_END_RESTART;
