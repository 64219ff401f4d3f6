const
  NUM_SYM: 2;
  NUM_SLOT: 4;
  NUM_REF: 4;
  QTY_MAX: 1;
  LIMIT_MAX: 2;
  MERGE_DELAY: 3;
  AGE_MAX: 15;
  QUEUE_DEPTH: 2;
  PAUSE_CYCLES: 5;
  -- stages R1 to D are 1 to 6; entry 0 is not used
  NUM_STAGE: 7;
  ST_R1: 1;
  ST_R3: 3;
  ST_D: 6;
  -- forwarding windows of the architecture: decisions of the last cycles before D
  ENTRY_WINDOW: 4;
  STATE_WINDOW: 2;
  HISTORY: 4;
  NUM_CASE: 7;
  CASE_MAX: 4;

type
  sym_t: 0..NUM_SYM-1;
  slot_t: 0..NUM_SLOT-1;
  ref_t: 0..NUM_REF;
  user_ref_t: 1..NUM_REF;
  qty_t: 0..QTY_MAX;
  room_t: -6..6;
  pos_t: -4..4;
  limit_t: 0..LIMIT_MAX;
  age_t: 0..AGE_MAX;
  stage_t: 0..NUM_STAGE-1;
  qcnt_t: 0..QUEUE_DEPTH;
  qidx_t: 0..QUEUE_DEPTH-1;
  pause_t: 0..PAUSE_CYCLES;
  hist_t: 0..HISTORY-1;
  case_t: 0..NUM_CASE-1;
  step_t: 0..CASE_MAX;

  side_e: enum {BUY, SELL};
  src_e: enum {SRC_RSP, SRC_CMD, SRC_ORD};
  kind_e: enum {
    ENTER, REPLACE,
    ACCEPTED, CANCELED, EXECUTED, REJECTED, REPLACED_ORIG, REPLACED_NEW,
    POS_WRITE, LIMIT_WRITE
  };

  -- a is the order's UserRefNum (a Replace's original), b a Replace's new one; sym and side are
  -- the message's for an Enter and the command's symbol for a write
  event_t: record
    kind: kind_e;
    a: user_ref_t;
    b: user_ref_t;
    sym: sym_t;
    side: side_e;
    qty: qty_t;
    value: pos_t;
    age: age_t;
  end;

  queue_t: record
    cnt: qcnt_t;
    ent: array [qidx_t] of event_t;
  end;

  -- the part of an order entry that sits in the macro
  entry_t: record
    user_ref: ref_t;
    sym: sym_t;
    side: side_e;
    qty: qty_t;
  end;

  state_t: record
    long_room: room_t;
    short_room: room_t;
    position: pos_t;
  end;

  stage_rec_t: record
    valid: boolean;
    ev: event_t;
    replayed: boolean;
    read_entry: entry_t;
    guess_sym: sym_t;
    guess_side: side_e;
    read_state: state_t;
  end;

  write_t: record
    valid: boolean;
    entry_written: boolean;
    slot: slot_t;
    entry: entry_t;
    state_written: boolean;
    sym: sym_t;
    state: state_t;
  end;

var
  run_case: case_t;
  run_x: 0..1;
  step: step_t;
  queue: array [src_e] of queue_t;
  pushed: array [src_e] of boolean;
  stage: array [stage_t] of stage_rec_t;
  replay_cnt: 0..NUM_STAGE;
  replay: array [0..NUM_STAGE-1] of event_t;
  replay_flag: array [0..NUM_STAGE-1] of boolean;
  pause: pause_t;

  -- tables, as written by every decision so far
  table: array [slot_t] of entry_t;
  valid: array [slot_t] of boolean;
  open: array [slot_t] of boolean;
  replacing: array [slot_t] of boolean;
  replaced_by: array [slot_t] of slot_t;
  has_orig: array [slot_t] of boolean;
  orig_slot: array [slot_t] of slot_t;
  sym_state: array [sym_t] of state_t;
  max_long: array [sym_t] of limit_t;
  max_short: array [sym_t] of limit_t;
  last_ref: ref_t;

  -- writes of the last decisions, newest first
  hist: array [hist_t] of write_t;

-- helpers

function slot_of(r: user_ref_t): slot_t;
begin
  return r % NUM_SLOT;
end;

function src_of(k: kind_e): src_e;
begin
  switch k
  case ENTER, REPLACE: return SRC_ORD;
  case POS_WRITE, LIMIT_WRITE: return SRC_CMD;
  else return SRC_RSP;
  endswitch;
end;

function rank(src: src_e): 0..2;
begin
  switch src
  case SRC_RSP: return 0;
  case SRC_CMD: return 1;
  else return 2;
  endswitch;
end;

function matches(r: user_ref_t): boolean;
begin
  return valid[slot_of(r)] & table[slot_of(r)].user_ref = r;
end;

function room(sym: sym_t; side: side_e): room_t;
begin
  if side = BUY then return sym_state[sym].long_room; else return sym_state[sym].short_room; end;
end;

procedure take_room(sym: sym_t; side: side_e; q: qty_t);
begin
  if side = BUY then
    sym_state[sym].long_room := sym_state[sym].long_room - q;
    assert sym_state[sym].long_room >= 0 "passed order takes the long room below zero";
  else
    sym_state[sym].short_room := sym_state[sym].short_room - q;
    assert sym_state[sym].short_room >= 0 "passed order takes the short room below zero";
  end;
end;

procedure give_room(sym: sym_t; side: side_e; q: qty_t);
begin
  if side = BUY then
    sym_state[sym].long_room := sym_state[sym].long_room + q;
  else
    sym_state[sym].short_room := sym_state[sym].short_room + q;
  end;
end;

procedure free_slot(s: slot_t);
begin
  valid[s] := false;
  open[s] := false;
  replacing[s] := false;
  undefine replaced_by[s];
  has_orig[s] := false;
  undefine orig_slot[s];
end;

-- a decision that creates an order with this UserRefNum in its slot, if it passes
function creates(ev: event_t; r: user_ref_t): boolean;
begin
  if ev.kind = ENTER then return ev.a = r; end;
  if ev.kind = REPLACE then return ev.b = r; end;
  return false;
end;

-- the UserRefNum whose order an event reads at R1 and guesses at R3
function named(ev: event_t): user_ref_t;
begin
  return ev.a;
end;

function reads_order(ev: event_t): boolean;
begin
  return ev.kind != ENTER & ev.kind != POS_WRITE & ev.kind != LIMIT_WRITE;
end;

-- the symbol whose state the event reads at R3, from the message or the guess
function state_sym(st: stage_t): sym_t;
begin
  if reads_order(stage[st].ev) then return stage[st].guess_sym; else return stage[st].ev.sym; end;
end;

-- decision: applies one event to the tables in stamp order, and records what it wrote
procedure decide(ev: event_t; var w: write_t);
var s: slot_t; n: slot_t; o: slot_t; q: qty_t; e: entry_t; old: pos_t;
begin
  undefine w;
  w.valid := true;
  w.entry_written := false;
  w.state_written := false;
  switch ev.kind
  case ENTER:
    s := slot_of(ev.a);
    if ev.a > last_ref & !valid[s] & ev.qty > 0 & ev.qty <= room(ev.sym, ev.side) then
      e.user_ref := ev.a;
      e.sym := ev.sym;
      e.side := ev.side;
      e.qty := ev.qty;
      table[s] := e;
      valid[s] := true;
      open[s] := false;
      replacing[s] := false;
      has_orig[s] := false;
      take_room(ev.sym, ev.side, ev.qty);
      last_ref := ev.a;
      w.entry_written := true;
      w.slot := s;
      w.entry := e;
      w.state_written := true;
      w.sym := ev.sym;
    end;
  case REPLACE:
    s := slot_of(ev.a);
    n := slot_of(ev.b);
    if ev.b > last_ref & !valid[n] & matches(ev.a) & !replacing[s] & ev.qty > 0
       & ev.qty <= room(table[s].sym, table[s].side) then
      e.user_ref := ev.b;
      e.sym := table[s].sym;
      e.side := table[s].side;
      e.qty := ev.qty;
      table[n] := e;
      valid[n] := true;
      open[n] := false;
      replacing[n] := false;
      has_orig[n] := true;
      orig_slot[n] := s;
      replacing[s] := true;
      replaced_by[s] := n;
      take_room(e.sym, e.side, ev.qty);
      last_ref := ev.b;
      w.entry_written := true;
      w.slot := n;
      w.entry := e;
      w.state_written := true;
      w.sym := e.sym;
    end;
  case ACCEPTED, CANCELED, EXECUTED, REJECTED, REPLACED_ORIG, REPLACED_NEW:
    s := slot_of(ev.a);
    -- an unmatched response is counted and changes nothing
    if matches(ev.a) then
      e := table[s];
      switch ev.kind
      case ACCEPTED, REPLACED_NEW:
        open[s] := true;
        if ev.qty < e.qty then
          give_room(e.sym, e.side, e.qty - ev.qty);
          e.qty := ev.qty;
        end;
      case CANCELED:
        q := ev.qty;
        if q > e.qty then q := e.qty; end;
        give_room(e.sym, e.side, q);
        e.qty := e.qty - q;
      case EXECUTED:
        q := ev.qty;
        if q > e.qty then q := e.qty; end;
        if e.side = BUY then
          sym_state[e.sym].position := sym_state[e.sym].position + q;
          sym_state[e.sym].short_room := sym_state[e.sym].short_room + q;
        else
          sym_state[e.sym].position := sym_state[e.sym].position - q;
          sym_state[e.sym].long_room := sym_state[e.sym].long_room + q;
        end;
        e.qty := e.qty - q;
      case REJECTED, REPLACED_ORIG:
        give_room(e.sym, e.side, e.qty);
        e.qty := 0;
        if ev.kind = REJECTED & has_orig[s] then
          o := orig_slot[s];
          if valid[o] & replacing[o] & replaced_by[o] = s then
            replacing[o] := false;
            undefine replaced_by[o];
          end;
        end;
      endswitch;
      table[s] := e;
      w.entry_written := true;
      w.slot := s;
      w.entry := e;
      w.state_written := true;
      w.sym := e.sym;
      if e.qty = 0 then free_slot(s); end;
    end;
  case POS_WRITE:
    old := sym_state[ev.sym].position;
    sym_state[ev.sym].long_room := sym_state[ev.sym].long_room + old - ev.value;
    sym_state[ev.sym].short_room := sym_state[ev.sym].short_room + ev.value - old;
    sym_state[ev.sym].position := ev.value;
    w.state_written := true;
    w.sym := ev.sym;
  case LIMIT_WRITE:
    sym_state[ev.sym].long_room := sym_state[ev.sym].long_room + ev.value - max_long[ev.sym];
    max_long[ev.sym] := ev.value;
    w.state_written := true;
    w.sym := ev.sym;
  endswitch;
  if w.state_written then w.state := sym_state[w.sym]; else undefine w.sym; end;
  if !w.entry_written then undefine w.slot; undefine w.entry; end;
end;

-- what D sees of the order entry: the newest write of the window to the slot, else the read
function seen_entry(st: stage_t; s: slot_t): entry_t;
begin
  for h: hist_t do
    if h < ENTRY_WINDOW & hist[h].valid & hist[h].entry_written then
      if hist[h].slot = s then return hist[h].entry; end;
    end;
  end;
  return stage[st].read_entry;
end;

function seen_state(st: stage_t; sym: sym_t): state_t;
begin
  for h: hist_t do
    if h < STATE_WINDOW & hist[h].valid & hist[h].state_written then
      if hist[h].sym = sym then return hist[h].state; end;
    end;
  end;
  return stage[st].read_state;
end;

procedure push_history(w: write_t);
begin
  for h: hist_t do
    if h < HISTORY - 1 then hist[HISTORY - 1 - h] := hist[HISTORY - 2 - h]; end;
  end;
  hist[0] := w;
end;

procedure queue_pop(src: src_e);
begin
  for i: qidx_t do
    if i + 1 < queue[src].cnt then queue[src].ent[i] := queue[src].ent[i + 1]; end;
  end;
  queue[src].cnt := queue[src].cnt - 1;
  undefine queue[src].ent[queue[src].cnt];
end;

procedure push_event(ev: event_t);
var src: src_e;
begin
  src := src_of(ev.kind);
  assert queue[src].cnt < QUEUE_DEPTH "queue overflow";
  queue[src].ent[queue[src].cnt] := ev;
  queue[src].cnt := queue[src].cnt + 1;
end;

procedure age_all();
begin
  for src: src_e do
    for i: qidx_t do
      if i < queue[src].cnt then
        assert queue[src].ent[i].age < AGE_MAX "event waited past the stamp window";
        queue[src].ent[i].age := queue[src].ent[i].age + 1;
      end;
    end;
  end;
end;

function idle(): boolean;
begin
  if replay_cnt != 0 then return false; end;
  for src: src_e do
    if queue[src].cnt != 0 then return false; end;
  end;
  for i: stage_t do
    if stage[i].valid then return false; end;
  end;
  for h: hist_t do
    if hist[h].valid then return false; end;
  end;
  return true;
end;

-- inputs: a run is one of the meeting cases below, its events pushed in the order given, each
-- in any cycle from the one of the event before it; a source pushes at most one a cycle, and
-- Order Replaced pushes its two events together

function make(k: kind_e; a: user_ref_t; b: user_ref_t; sym: sym_t; q: qty_t): event_t;
var ev: event_t;
begin
  undefine ev;
  ev.kind := k;
  ev.a := a;
  if k = REPLACE | k = REPLACED_ORIG then ev.b := b; end;
  if k = ENTER | k = POS_WRITE | k = LIMIT_WRITE then ev.sym := sym; end;
  if k = ENTER then ev.side := BUY; end;
  if k = POS_WRITE | k = LIMIT_WRITE then ev.value := 1; else ev.qty := q; end;
  ev.age := 0;
  return ev;
end;

function case_len(c: case_t): step_t;
begin
  switch c
  case 0: return 4;
  else return 3;
  endswitch;
end;

-- event i of case c; x picks a symbol or a variant
function case_event(c: case_t; i: step_t; x: 0..1): event_t;
begin
  switch c
  case 0:
    -- a Replace right behind its original's Enter, then the exchange's answers
    switch i
    case 0: return make(ENTER, 3, 3, x, 1);
    case 1: return make(REPLACE, 3, 4, 0, 1);
    case 2: return make(ACCEPTED, 3, 3, 0, 1);
    else return make(REPLACED_ORIG, 3, 4, 0, 1);
    endswitch;
  case 1:
    -- a stale Enter repeats the UserRefNum of an open order on another symbol, and a
    -- response to that order follows it
    switch i
    case 0: return make(ENTER, 1, 1, x, 1);
    case 1: return make(EXECUTED, 1, 1, 0, 1);
    else return make(ENTER, 3, 3, x, 1);
    endswitch;
  case 2:
    -- Order Replaced's two events against an order on the same symbol
    switch i
    case 0: return make(REPLACE, 1, 3, 0, 1);
    case 1: return make(REPLACED_ORIG, 1, 3, 0, 1);
    else return make(ENTER, 4, 4, x, 1);
    endswitch;
  case 3:
    -- a limit write against orders on the same symbol
    switch i
    case 0: return make(LIMIT_WRITE, 1, 1, x, 0);
    case 1: return make(ENTER, 3, 3, 0, 1);
    else return make(ENTER, 4, 4, 0, 1);
    endswitch;
  case 4:
    -- a position write against an order and its fill
    switch i
    case 0: return make(POS_WRITE, 1, 1, x, 0);
    case 1: return make(ENTER, 3, 3, 0, 1);
    else return make(EXECUTED, 3, 3, 0, 1);
    endswitch;
  case 5:
    -- a response for an order still in the pipeline, and an order behind it
    switch i
    case 0: return make(ENTER, 3, 3, 0, 1);
    case 1: if x = 0 then return make(REJECTED, 3, 3, 0, 0); else return make(CANCELED, 3, 3, 0, 1); end;
    else return make(ENTER, 4, 4, 0, 1);
    endswitch;
  else
    -- a replacement rejected while the original is replaced again
    switch i
    case 0: return make(REPLACE, x + 1, 3, 0, 1);
    case 1: return make(REJECTED, 3, 3, 0, 0);
    else return make(REPLACE, x + 1, 4, 0, 1);
    endswitch;
  endswitch;
end;

rule "push"
  step < case_len(run_case)
==>
var ev: event_t; src: src_e;
begin
  ev := case_event(run_case, step, run_x);
  src := src_of(ev.kind);
  if !pushed[src] & queue[src].cnt = 0 then
    push_event(ev);
    if ev.kind = REPLACED_ORIG then
      ev.kind := REPLACED_NEW;
      ev.a := ev.b;
      push_event(ev);
    end;
    pushed[src] := true;
    step := step + 1;
  end;
end;

-- one clock cycle of the pipeline: stage[i] holds the event in R1 to D (1 to 6) this cycle
rule "clock"
  step < case_len(run_case) | !idle()
==>
var
  w: write_t;
  ev: event_t;
  e: entry_t;
  st: state_t;
  best: src_e;
  found: boolean;
  flush: boolean;
  s: slot_t;
  guess_set: boolean;
  pick: stage_rec_t;
  back: array [0..NUM_STAGE] of event_t;
  back_cnt: 0..NUM_STAGE + 1;
begin
  undefine w;
  w.valid := false;
  flush := false;

  -- guess at R3: a creator ahead (R4, R5, D, newest first), the decision of the last cycle,
  -- else the entry read at R1
  if stage[ST_R3].valid & reads_order(stage[ST_R3].ev) then
    guess_set := false;
    for i: ST_R3 + 1..ST_D do
      if !guess_set & stage[i].valid then
        if creates(stage[i].ev, named(stage[ST_R3].ev)) then
          if stage[i].ev.kind = ENTER then
            stage[ST_R3].guess_sym := stage[i].ev.sym;
            stage[ST_R3].guess_side := stage[i].ev.side;
          else
            stage[ST_R3].guess_sym := stage[i].guess_sym;
            stage[ST_R3].guess_side := stage[i].guess_side;
          end;
          guess_set := true;
        end;
      end;
    end;
    if !guess_set & hist[0].valid & hist[0].entry_written then
      if hist[0].slot = slot_of(named(stage[ST_R3].ev)) then
        stage[ST_R3].guess_sym := hist[0].entry.sym;
        stage[ST_R3].guess_side := hist[0].entry.side;
        guess_set := true;
      end;
    end;
    if !guess_set then
      if stage[ST_R3].read_entry.user_ref != 0 then
        stage[ST_R3].guess_sym := stage[ST_R3].read_entry.sym;
        stage[ST_R3].guess_side := stage[ST_R3].read_entry.side;
      else
        stage[ST_R3].guess_sym := 0;
        stage[ST_R3].guess_side := BUY;
      end;
    end;
  end;

  -- decision
  if stage[ST_D].valid then
    ev := stage[ST_D].ev;
    if reads_order(ev) then
      s := slot_of(named(ev));
      e := seen_entry(ST_D, s);
      if valid[s] then
        assert e.user_ref = table[s].user_ref "order entry at D differs from the table";
        if e.user_ref = table[s].user_ref then
          assert e.sym = table[s].sym & e.side = table[s].side & e.qty = table[s].qty
            "order entry at D differs from the table";
        end;
      end;
      if matches(named(ev)) then
        if stage[ST_D].guess_sym != table[s].sym | stage[ST_D].guess_side != table[s].side then
          assert !stage[ST_D].replayed "event replayed twice";
          flush := true;
        end;
      end;
    end;
    if !flush then
      st := seen_state(ST_D, state_sym(ST_D));
      assert st.long_room = sym_state[state_sym(ST_D)].long_room
             & st.short_room = sym_state[state_sym(ST_D)].short_room
             & st.position = sym_state[state_sym(ST_D)].position
        "symbol state at D differs from the table";
      decide(ev, w);
    end;
  end;
  push_history(w);

  -- reads of this cycle see its write
  if stage[ST_R1].valid & reads_order(stage[ST_R1].ev) then
    s := slot_of(named(stage[ST_R1].ev));
    if valid[s] then
      stage[ST_R1].read_entry := table[s];
    else
      undefine stage[ST_R1].read_entry;
      stage[ST_R1].read_entry.user_ref := 0;
    end;
  end;
  if stage[ST_R3].valid then
    stage[ST_R3].read_state := sym_state[state_sym(ST_R3)];
  end;

  -- pick: a replayed event first, else the oldest eligible head, response before command
  -- before order on equal stamps
  undefine pick;
  pick.valid := false;
  if replay_cnt > 0 then
    pick.valid := true;
    pick.ev := replay[0];
    pick.replayed := replay_flag[0];
    for i: 0..NUM_STAGE-2 do
      if i + 1 < replay_cnt then
        replay[i] := replay[i + 1];
        replay_flag[i] := replay_flag[i + 1];
      end;
    end;
    replay_cnt := replay_cnt - 1;
    undefine replay[replay_cnt];
    undefine replay_flag[replay_cnt];
  elsif pause > 0 then
    pause := pause - 1;
  else
    found := false;
    for src: src_e do
      if queue[src].cnt > 0 then
        if queue[src].ent[0].age >= MERGE_DELAY then
          if !found then
            best := src;
            found := true;
          elsif queue[src].ent[0].age > queue[best].ent[0].age then
            best := src;
          end;
        end;
      end;
    end;
    if found then
      pick.valid := true;
      pick.ev := queue[best].ent[0];
      pick.replayed := false;
      queue_pop(best);
      undefine pick.ev.age;
      if pick.ev.kind = LIMIT_WRITE then pause := PAUSE_CYCLES; end;
    end;
  end;

  -- replay: the event at D, every event behind it and the event picked in this cycle go back
  -- in their order, ahead of the events still waiting in the replay buffer
  if flush then
    undefine back;
    back_cnt := 0;
    for i: ST_R1..ST_D do
      if stage[ST_D + ST_R1 - i].valid then
        back[back_cnt] := stage[ST_D + ST_R1 - i].ev;
        back_cnt := back_cnt + 1;
      end;
    end;
    if pick.valid then
      back[back_cnt] := pick.ev;
      back_cnt := back_cnt + 1;
      undefine pick;
      pick.valid := false;
    end;
    for i: 0..NUM_STAGE-1 do
      if i < replay_cnt then
        assert back_cnt < NUM_STAGE + 1 "replay buffer overflow";
        back[back_cnt] := replay[i];
        back_cnt := back_cnt + 1;
      end;
    end;
    assert back_cnt <= NUM_STAGE "replay buffer overflow";
    undefine replay;
    undefine replay_flag;
    replay_cnt := back_cnt;
    for i: 0..NUM_STAGE-1 do
      if i < back_cnt then
        replay[i] := back[i];
        replay_flag[i] := true;
      end;
    end;
    for i: ST_R1..ST_D do
      undefine stage[i];
      stage[i].valid := false;
    end;
  end;

  -- shift
  for i: ST_R1..ST_D-1 do
    stage[ST_D + ST_R1 - i] := stage[ST_D + ST_R1 - i - 1];
  end;
  stage[ST_R1] := pick;

  age_all();
  for src: src_e do
    pushed[src] := false;
  end;
end;

procedure init(c1: 0..NUM_SYM; c2: 0..NUM_SYM; c: case_t; x: 0..1);
var e: entry_t;
begin
  run_case := c;
  run_x := x;
  step := 0;
  for src: src_e do
    undefine queue[src];
    queue[src].cnt := 0;
    pushed[src] := false;
  end;
  for i: stage_t do
    undefine stage[i];
    stage[i].valid := false;
  end;
  replay_cnt := 0;
  undefine replay;
  undefine replay_flag;
  pause := 0;
  for s: slot_t do
    undefine table[s];
    free_slot(s);
  end;
  for y: sym_t do
    max_long[y] := LIMIT_MAX;
    max_short[y] := LIMIT_MAX;
    sym_state[y].long_room := LIMIT_MAX;
    sym_state[y].short_room := LIMIT_MAX;
    sym_state[y].position := 0;
  end;
  -- orders 1 and 2 open on a symbol each, or not there
  for r: 1..2 do
    if (r = 1 & c1 > 0) | (r = 2 & c2 > 0) then
      e.user_ref := r;
      if r = 1 then e.sym := c1 - 1; else e.sym := c2 - 1; end;
      e.side := BUY;
      e.qty := 1;
      table[r] := e;
      valid[r] := true;
      open[r] := true;
      sym_state[e.sym].long_room := sym_state[e.sym].long_room - 1;
    end;
  end;
  last_ref := 2;
  for h: hist_t do
    undefine hist[h];
    hist[h].valid := false;
  end;
end;

-- once a run's events are decided, a new run starts from one of the start states
-- a run ends with every event decided; the state stays as it is
rule "run ended"
  step = case_len(run_case) & idle()
==>
begin
end;

liveness "every run ends with its events decided"
  step = case_len(run_case) & idle();

ruleset c1: 0..NUM_SYM; c2: 0..NUM_SYM; c: case_t; x: 0..1 do
  startstate
  begin
    init(c1, c2, c, x);
  end;
endruleset;

