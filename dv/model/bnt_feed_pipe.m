const
  NUM_CH: 2;
  SEQ_END: 3;
  OTHER_END: 2;
  HOLD_DESC: 2;
  HOLD_LIMIT: 2;
  RETRY_LIMIT: 1;
  BYPASS_STATE: true;
  BYPASS_POP: true;
  BYPASS_PUSH: true;
  PENDING_RULE: true;
  FR3_STIMULUS: false;

type
  ch_id: 0..NUM_CH-1;
  line_id: 0..1;
  seq_t: 0..SEQ_END;
  size_t: 1..2;
  desc_id: 0..HOLD_DESC-1;
  desc_opt: 0..HOLD_DESC;
  cells_t: 0..2 * HOLD_DESC * 2;
  retry_t: 0..RETRY_LIMIT;

  mode_e: enum {M_RUN, M_WAIT, M_RECOVER, M_ENDED};
  src_e: enum {SRC_NONE, SRC_LINE, SRC_REEXAM, SRC_EXPIRY};
  kind_e: enum {K_DATA, K_CONTROL, K_RETX};

  list_t: record
    head: desc_opt;
    tail: desc_opt;
  end;

  chan_t: record
    mode: mode_e;
    e: seq_t;
    l: array [line_id] of seq_t;
    end_seen: boolean;
    retry: retry_t;
    pending: boolean;
    held: cells_t;
    list: array [line_id] of list_t;
  end;

  desc_t: record
    used: boolean;
    s: seq_t;
    n: seq_t;
    next: desc_opt;
  end;

  event_t: record
    valid: boolean;
    src: src_e;
    ch: ch_id;
    line: line_id;
    kind: kind_e;
    s: seq_t;
    n: seq_t;
    same: boolean;
    snap: chan_t;
    head_read: array [line_id] of desc_opt;
  end;

var
  -- configuration and lines
  retx_on: array [ch_id] of boolean;
  pos: array [line_id] of array [ch_id] of seq_t;

  -- sequencer tables
  chan: array [ch_id] of chan_t;
  expired: array [ch_id] of boolean;
  store: array [line_id] of array [desc_id] of desc_t;

  -- decide stage
  dec: event_t;

  -- checker
  rec_next: array [ch_id] of seq_t;

-- helpers

-- channel 0 carries three messages and channel 1 two, on line A only, in packets of one
-- message each
function seq_end(c: ch_id): seq_t;
begin
  if c = 0 then return SEQ_END; else return OTHER_END; end;
end;

function carries(x: line_id; c: ch_id): boolean;
begin
  return c = 0 | x = 0;
end;

function running(m: mode_e): boolean;
begin
  return m = M_RUN | m = M_WAIT | m = M_RECOVER;
end;

function min_seq(a: seq_t; b: seq_t): seq_t;
begin
  if a < b then return a; else return b; end;
end;

function lists_empty(v: chan_t): boolean;
begin
  return v.list[0].head = HOLD_DESC & v.list[1].head = HOLD_DESC;
end;

-- occurrences of descriptor d on the lists of line x
function occurrences(x: line_id; d: desc_id): 0..NUM_CH * (HOLD_DESC + 1);
var k: 0..HOLD_DESC + 1; p: desc_opt; m: 0..NUM_CH * (HOLD_DESC + 1);
begin
  m := 0;
  for c: ch_id do
    k := 0;
    p := chan[c].list[x].head;
    while p != HOLD_DESC & k <= HOLD_DESC do
      if p = d then m := m + 1; end;
      k := k + 1;
      if store[x][p].used then p := store[x][p].next; else p := HOLD_DESC; end;
    end;
  end;
  return m;
end;

function list_cells(x: line_id; h: desc_opt): cells_t;
var k: 0..HOLD_DESC + 1; p: desc_opt; m: cells_t;
begin
  k := 0;
  m := 0;
  p := h;
  while p != HOLD_DESC & k < HOLD_DESC do
    k := k + 1;
    if store[x][p].used then
      m := m + store[x][p].n - store[x][p].s;
      p := store[x][p].next;
    else
      p := HOLD_DESC;
    end;
  end;
  return m;
end;

-- records and the tiling check

procedure push_data(c: ch_id; s: seq_t; n: seq_t; skip: seq_t);
begin
  assert s + skip = rec_next[c] "data record does not start at the next message";
  assert n > rec_next[c] "data record without a new message";
  rec_next[c] := n;
end;

procedure push_gap(c: ch_id; first: seq_t; stop: seq_t);
var h: desc_opt;
begin
  assert first = rec_next[c] "gap record does not start at the next message";
  assert stop > first "empty gap record";
  for x: line_id do
    h := chan[c].list[x].head;
    if h != HOLD_DESC then
      assert store[x][h].s >= stop "gap record over a held message";
    end;
  end;
  rec_next[c] := stop;
end;

procedure push_end(c: ch_id);
begin
  assert rec_next[c] = seq_end(c) "end record before the last message";
end;

-- hold store

function head_desc(x: line_id; h: desc_opt): desc_t;
begin
  assert store[x][h].used "decision on a freed hold descriptor";
  return store[x][h];
end;

procedure free_desc(x: line_id; d: desc_id);
begin
  assert store[x][d].used "hold descriptor freed twice";
  undefine store[x][d];
  store[x][d].used := false;
end;

-- the decision of one event, on the view v of channel c with list heads hd

procedure moved(c: ch_id; var v: chan_t);
begin
  expired[c] := false;
  if v.mode = M_RECOVER then v.retry := 0; end;
  if v.end_seen & v.e = seq_end(c) then
    push_end(c);
    v.mode := M_ENDED;
    undefine v.retry;
    v.pending := !lists_empty(v);
  elsif !lists_empty(v) then
    v.pending := true;
  end;
end;

function gap_end(v: chan_t; hd: array [line_id] of desc_opt; e: seq_t): seq_t;
var g: seq_t; d: desc_t;
begin
  g := SEQ_END;
  for x: line_id do
    if v.l[x] > e then
      if hd[x] != HOLD_DESC then
        d := head_desc(x, hd[x]);
        g := min_seq(g, d.s);
      else
        g := min_seq(g, v.l[x]);
      end;
    end;
  end;
  return g;
end;

-- a report is the event's one gap decision, so the channel only settles afterwards
procedure report_gap(c: ch_id; var v: chan_t; g: seq_t);
begin
  assert g > v.e "gap decision with G <= E";
  push_gap(c, v.e, g);
  v.e := g;
  v.mode := M_WAIT;
  undefine v.retry;
  moved(c, v);
  if running(v.mode) & !v.pending & v.l[0] <= v.e & v.l[1] <= v.e then v.mode := M_RUN; end;
end;

procedure gap_rules(c: ch_id; var v: chan_t; hd: array [line_id] of desc_opt);
var g: seq_t; pa: boolean; pb: boolean;
begin
  if running(v.mode) & !(PENDING_RULE & v.pending) then
    pa := v.l[0] > v.e;
    pb := v.l[1] > v.e;
    if !pa & !pb then
      v.mode := M_RUN;
      undefine v.retry;
      expired[c] := false;
    elsif v.held > HOLD_LIMIT | (pa & pb & v.mode != M_RECOVER & !retx_on[c]) then
      report_gap(c, v, gap_end(v, hd, v.e));
    elsif v.mode = M_RECOVER then
      -- the request stays outstanding
    elsif pa & pb then
      g := gap_end(v, hd, v.e);
      assert g > v.e "gap decision with G <= E";
      v.mode := M_RECOVER;
      v.retry := 0;
      expired[c] := false;
    else
      v.mode := M_WAIT;
    end;
  end;
end;

procedure decide();
var
  c: ch_id;
  v: chan_t;
  hd: array [line_id] of desc_opt;
  d: desc_t;
  x: line_id;
  found: boolean;
  f: desc_opt;
  g: seq_t;
begin
  c := dec.ch;
  if BYPASS_STATE then v := chan[c]; elsif dec.same then v := dec.snap; else v := chan[c]; end;
  for y: line_id do
    hd[y] := v.list[y].head;
    if !BYPASS_POP & dec.same & dec.head_read[y] != HOLD_DESC then hd[y] := dec.head_read[y]; end;
    if !BYPASS_PUSH & dec.same & dec.head_read[y] = HOLD_DESC then hd[y] := HOLD_DESC; end;
  end;

  switch dec.src
  case SRC_LINE:
    x := dec.line;
    if v.mode = M_ENDED then
      -- dropped
    elsif dec.kind = K_RETX then
      if dec.s <= v.e & v.e < dec.n then
        push_data(c, dec.s, dec.n, v.e - dec.s);
        v.e := dec.n;
        moved(c, v);
        gap_rules(c, v, hd);
      end;
    elsif dec.kind = K_CONTROL then
      if dec.s > v.l[x] then v.l[x] := dec.s; end;
      if dec.s = seq_end(c) then v.end_seen := true; end;
      if v.end_seen & v.e = seq_end(c) then
        moved(c, v);
      else
        gap_rules(c, v, hd);
      end;
    else
      if dec.n > v.l[x] then v.l[x] := dec.n; end;
      if dec.n <= v.e then
        -- duplicate
      elsif dec.s <= v.e then
        push_data(c, dec.s, dec.n, v.e - dec.s);
        v.e := dec.n;
        moved(c, v);
        gap_rules(c, v, hd);
      else
        f := HOLD_DESC;
        for i: desc_id do
          if f = HOLD_DESC & !store[x][i].used then f := i; end;
        end;
        if f != HOLD_DESC then
          store[x][f].used := true;
          store[x][f].s := dec.s;
          store[x][f].n := dec.n;
          store[x][f].next := HOLD_DESC;
          if v.list[x].head = HOLD_DESC then
            v.list[x].head := f;
            hd[x] := f;
          else
            assert store[x][v.list[x].tail].used "link from a freed hold descriptor";
            assert store[x][v.list[x].tail].next = HOLD_DESC "link from a descriptor that is not the tail";
            store[x][v.list[x].tail].next := f;
          end;
          v.list[x].tail := f;
          v.held := v.held + dec.n - dec.s;
        end;
        gap_rules(c, v, hd);
      end;
    end;

  case SRC_REEXAM:
    if v.pending then
      found := false;
      for y: line_id do
        if !found & hd[y] != HOLD_DESC then
          d := head_desc(y, hd[y]);
          if d.s <= v.e then
            found := true;
            x := y;
          end;
        end;
      end;
      if !found then
        v.pending := false;
        gap_rules(c, v, hd);
      else
        d := head_desc(x, hd[x]);
        if d.n > v.e then
          assert running(v.mode) "held packet covers E in a channel that is not running";
          push_data(c, d.s, d.n, v.e - d.s);
        end;
        v.held := v.held - (d.n - d.s);
        v.list[x].head := d.next;
        if d.next = HOLD_DESC then v.list[x].tail := HOLD_DESC; end;
        free_desc(x, hd[x]);
        if d.n > v.e then
          v.e := d.n;
          moved(c, v);
        end;
      end;
    end;

  case SRC_EXPIRY:
    if expired[c] & !(PENDING_RULE & v.pending) then
      expired[c] := false;
      g := gap_end(v, hd, v.e);
      assert g > v.e "gap decision with G <= E";
      switch v.mode
      case M_WAIT:
        if retx_on[c] then
          v.mode := M_RECOVER;
          v.retry := 0;
        else
          report_gap(c, v, g);
        end;
      case M_RECOVER:
        if v.retry < RETRY_LIMIT then
          v.retry := v.retry + 1;
        else
          report_gap(c, v, g);
        end;
      else
        error "timer expiry in a mode without a timer";
      endswitch;
    end;

  else
    error "decide stage holds an unknown event";
  endswitch;

  chan[c] := v;
end;

-- start

startstate "config"
  retx_on[0] := false;
  retx_on[1] := true;
  for x: line_id do for c: ch_id do pos[x][c] := 0; end; end;
  undefine chan;
  for c: ch_id do
    chan[c].mode := M_RUN;
    chan[c].e := 0;
    chan[c].l[0] := 0;
    chan[c].l[1] := 0;
    chan[c].end_seen := false;
    chan[c].pending := false;
    chan[c].held := 0;
    for x: line_id do
      chan[c].list[x].head := HOLD_DESC;
      chan[c].list[x].tail := HOLD_DESC;
    end;
    expired[c] := false;
    rec_next[c] := 0;
  end;
  undefine store;
  for x: line_id do for i: desc_id do store[x][i].used := false; end; end;
  undefine dec;
  dec.valid := false;
end;

-- lines and timers, between cycles

ruleset x: line_id; c: ch_id do
rule "line loses a packet"
  carries(x, c) & pos[x][c] < seq_end(c) &
  (FR3_STIMULUS -> c = 0 & pos[x][c] = (x = 0 ? 0 : 2))
==>
begin
  pos[x][c] := pos[x][c] + 1;
end;
endruleset;

ruleset c: ch_id do
rule "timer runs out"
  (chan[c].mode = M_WAIT | chan[c].mode = M_RECOVER) & !expired[c] & !FR3_STIMULUS
==>
begin
  expired[c] := true;
end;
endruleset;

-- one clock cycle: pick an event and read for it, decide the event picked in the cycle before

procedure cycle(src: src_e; c: ch_id; x: line_id; kind: kind_e; s: seq_t; n: seq_t);
var nxt: event_t;
begin
  -- pick and read
  undefine nxt;
  nxt.valid := src != SRC_NONE;
  if nxt.valid then
    nxt.src := src;
    nxt.ch := c;
    if !BYPASS_STATE | !BYPASS_POP | !BYPASS_PUSH then nxt.same := dec.valid & dec.ch = c; end;
    if !BYPASS_STATE & nxt.same then nxt.snap := chan[c]; end;
    if (!BYPASS_POP | !BYPASS_PUSH) & nxt.same then
      for y: line_id do nxt.head_read[y] := chan[c].list[y].head; end;
    end;
    if src = SRC_LINE then
      nxt.line := x;
      nxt.kind := kind;
      nxt.s := s;
      nxt.n := n;
      if kind = K_DATA then pos[x][c] := n; end;
    end;
  end;

  -- decide and write
  if dec.valid then decide(); end;

  dec := nxt;
end;

rule "cycle, no event"
  true
==>
begin
  cycle(SRC_NONE, 0, 0, K_DATA, 0, 0);
end;

ruleset c: ch_id; x: line_id do
rule "cycle, data packet"
  carries(x, c) & pos[x][c] < seq_end(c) & (FR3_STIMULUS -> c = 0)
==>
begin
  cycle(SRC_LINE, c, x, K_DATA, pos[x][c], pos[x][c] + 1);
end;

-- a heartbeat or end packet that would change nothing is not offered
rule "cycle, control packet"
  carries(x, c) & chan[c].mode != M_ENDED & (FR3_STIMULUS -> c = 0 & pos[x][c] = seq_end(c)) &
  (pos[x][c] > chan[c].l[x] | (pos[x][c] = seq_end(c) & !chan[c].end_seen))
==>
begin
  cycle(SRC_LINE, c, x, K_CONTROL, pos[x][c], pos[x][c]);
end;
endruleset;

-- the server's answer to the request for the gap at E, of one or two messages
ruleset c: ch_id; x: line_id; k: size_t do
rule "cycle, retransmission"
  retx_on[c] & chan[c].mode = M_RECOVER & chan[c].e + k <= seq_end(c)
==>
begin
  cycle(SRC_LINE, c, x, K_RETX, chan[c].e, chan[c].e + k);
end;
endruleset;

ruleset c: ch_id do
rule "cycle, re-examination"
  chan[c].pending
==>
begin
  cycle(SRC_REEXAM, c, 0, K_DATA, 0, 0);
end;

rule "cycle, expiry"
  expired[c] & !(PENDING_RULE & chan[c].pending)
==>
begin
  cycle(SRC_EXPIRY, c, 0, K_DATA, 0, 0);
end;
endruleset;

-- checks

invariant "every used hold descriptor is on exactly one list, and only used ones are"
  forall x: line_id do forall i: desc_id do
    occurrences(x, i) = (store[x][i].used ? 1 : 0)
  end end;

invariant "list tails end their lists"
  forall c: ch_id do forall x: line_id do
    (chan[c].list[x].head = HOLD_DESC) = (chan[c].list[x].tail = HOLD_DESC) &
    (chan[c].list[x].tail != HOLD_DESC ->
      (store[x][chan[c].list[x].tail].used & store[x][chan[c].list[x].tail].next = HOLD_DESC))
  end end;

invariant "held count matches the hold lists"
  forall c: ch_id do
    chan[c].held = list_cells(0, chan[c].list[0].head) + list_cells(1, chan[c].list[1].head)
  end;

invariant "held heads start above E unless a re-examination is pending"
  forall c: ch_id do
    (running(chan[c].mode) & !chan[c].pending) ->
    forall x: line_id do
      chan[c].list[x].head != HOLD_DESC -> store[x][chan[c].list[x].head].s > chan[c].e
    end
  end;

invariant "a line past E has a timer or a pending re-examination"
  forall c: ch_id do
    (running(chan[c].mode) & (chan[c].l[0] > chan[c].e | chan[c].l[1] > chan[c].e)) ->
    (chan[c].pending | chan[c].mode = M_WAIT | chan[c].mode = M_RECOVER)
  end;

invariant "nothing is held once the session has ended"
  forall c: ch_id do
    (chan[c].mode = M_ENDED & !chan[c].pending) -> lists_empty(chan[c])
  end;

invariant "a channel whose E reaches the session end has ended"
  forall c: ch_id do
    (running(chan[c].mode) & chan[c].end_seen) -> chan[c].e < seq_end(c)
  end;

invariant "records match E"
  forall c: ch_id do rec_next[c] = chan[c].e end;

-- the stimulus of row FR3 of the feed handler design review runs no timer and leaves channel 1 idle, so
-- progress is checked only without it
liveness "every session ends with nothing held"
  FR3_STIMULUS | forall c: ch_id do chan[c].mode = M_ENDED & lists_empty(chan[c]) end;
