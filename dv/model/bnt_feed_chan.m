const
  SEQ_END: 4;
  ANS_DEPTH: 1;
  HOLD_CAP: 2;
  HOLD_LIMIT: 2;
  RETRY_LIMIT: 1;
  MAX_REQ: 2;
  EXPIRY_BOUND: RETRY_LIMIT + 2;

type
  seq_t: 0..SEQ_END;
  count_t: 0..MAX_REQ;
  size_t: 1..2;
  line_id: 0..1;
  part_t: 0..4;
  ans_cnt_t: 0..ANS_DEPTH;
  ans_idx_t: 0..ANS_DEPTH-1;
  hold_cnt_t: 0..HOLD_CAP;
  hold_idx_t: 0..HOLD_CAP-1;
  cells_t: 0..2 * HOLD_CAP * 2;
  retry_t: 0..RETRY_LIMIT;
  expiry_t: 0..EXPIRY_BOUND;

  kind_e: enum {K_DATA, K_HEARTBEAT, K_END};
  mode_e: enum {M_OFF, M_ARMED, M_RUN, M_WAIT, M_RECOVER, M_ENDED};

  pkt_t: record
    kind: kind_e;
    s: seq_t;
    n: seq_t;
  end;

  span_t: record
    s: seq_t;
    n: seq_t;
  end;

  hold_t: record
    cnt: hold_cnt_t;
    ent: array [hold_idx_t] of span_t;
  end;

  request_t: record
    s: seq_t;
    cnt: count_t;
  end;

var
  -- the session's packets, and the next one each line carries
  part: part_t;
  pos: array [line_id] of seq_t;

  -- retransmission server
  req_waiting: boolean;
  req: request_t;
  srv_busy: boolean;
  srv_cur: seq_t;
  srv_stop: seq_t;
  ans_q: record cnt: ans_cnt_t; ent: array [ans_idx_t] of span_t; end;

  -- channel
  retx_on: boolean;
  learn: boolean;
  mode: mode_e;
  e: seq_t;
  l: array [line_id] of seq_t;
  end_seen: boolean;
  retry: retry_t;
  pending: boolean;
  hold: array [line_id] of hold_t;
  held: cells_t;

  -- checker
  rec_next: seq_t;
  expiries: expiry_t;

-- helpers

-- packet boundaries of the five ways to cut four messages into packets of one or two
function cut(at: seq_t): boolean;
begin
  switch part
  case 0: return true;
  case 1: return at != 3;
  case 2: return at != 2;
  case 3: return at != 1;
  else return at = 2;
  endswitch;
end;

function pkt_end(s: seq_t): seq_t;
begin
  if s + 1 = SEQ_END | cut(s + 1) then return s + 1; else return s + 2; end;
end;

function running(): boolean;
begin
  return mode = M_RUN | mode = M_WAIT | mode = M_RECOVER;
end;

function past(x: line_id): boolean;
begin
  return l[x] > e;
end;

function lists_empty(): boolean;
begin
  return hold[0].cnt = 0 & hold[1].cnt = 0;
end;

function min_seq(a: seq_t; b: seq_t): seq_t;
begin
  if a < b then return a; else return b; end;
end;

-- smallest first sequence number a line past e can still offer
function gap_end(): seq_t;
var g: seq_t; c: seq_t;
begin
  g := SEQ_END;
  for x: line_id do
    if past(x) then
      if hold[x].cnt > 0 then c := hold[x].ent[0].s; else c := l[x]; end;
      g := min_seq(g, c);
    end;
  end;
  return g;
end;

procedure hold_pop(x: line_id);
begin
  assert hold[x].cnt > 0 "pop of an empty hold list";
  held := held - (hold[x].ent[0].n - hold[x].ent[0].s);
  for i: hold_idx_t do
    if i + 1 < hold[x].cnt then hold[x].ent[i] := hold[x].ent[i + 1]; end;
  end;
  hold[x].cnt := hold[x].cnt - 1;
  undefine hold[x].ent[hold[x].cnt];
end;

-- records and the tiling check

procedure push_data(s: seq_t; n: seq_t; skip: seq_t);
begin
  assert running() "data record from a channel that is not running";
  assert s + skip = rec_next "data record does not start at the next message";
  assert n > rec_next "data record without a new message";
  rec_next := n;
end;

procedure push_gap(first: seq_t; stop: seq_t);
begin
  assert running() "gap record from a channel that is not running";
  assert first = rec_next "gap record does not start at the next message";
  assert stop > first "empty gap record";
  for x: line_id do
    if hold[x].cnt > 0 then
      assert hold[x].ent[0].s >= stop "gap record over a held message";
    elsif l[x] > first then
      assert l[x] >= stop "gap record over a message a line can still offer";
    end;
  end;
  rec_next := stop;
end;

procedure push_end();
begin
  assert rec_next = SEQ_END "end record before the last message";
end;

-- requests

-- a newer request replaces one that still waits to be sent
procedure send_request(g: seq_t);
begin
  req_waiting := true;
  req.s := e;
  req.cnt := min_seq(g - e, MAX_REQ);
end;

-- gap rules

-- after every move of e
procedure moved();
begin
  expiries := 0;
  if mode = M_RECOVER then retry := 0; end;
  if end_seen & e = SEQ_END then
    push_end();
    mode := M_ENDED;
    undefine retry;
    undefine expiries;
    pending := !lists_empty();
  elsif !lists_empty() then
    pending := true;
  end;
end;

-- a report is the event's one gap decision, so the channel only settles afterwards
procedure report_gap(g: seq_t);
begin
  assert g > e "gap decision with G <= E";
  push_gap(e, g);
  e := g;
  mode := M_WAIT;
  undefine retry;
  moved();
  if running() & !pending & !past(0) & !past(1) then mode := M_RUN; end;
end;

procedure gap_rules();
var g: seq_t;
begin
  if running() & !pending then
    if !past(0) & !past(1) then
      mode := M_RUN;
      undefine retry;
    elsif held > HOLD_LIMIT | (past(0) & past(1) & mode != M_RECOVER & !retx_on) then
      report_gap(gap_end());
    elsif mode = M_RECOVER then
      -- the request stays outstanding
    elsif past(0) & past(1) then
      g := gap_end();
      assert g > e "gap decision with G <= E";
      send_request(g);
      mode := M_RECOVER;
      retry := 0;
    else
      mode := M_WAIT;
    end;
  end;
end;

procedure advance(n: seq_t);
begin
  e := n;
  moved();
  gap_rules();
end;

-- decisions

procedure arm(s: seq_t);
begin
  e := s;
  l[0] := s;
  l[1] := s;
  rec_next := s;
  expiries := 0;
  pending := false;
  end_seen := false;
  mode := M_RUN;
end;

procedure line_arrival(x: line_id; p: pkt_t);
begin
  if mode = M_ARMED then arm(p.s); end;
  switch mode
  case M_OFF, M_ENDED:
    -- dropped and counted
  case M_RUN, M_WAIT, M_RECOVER:
    switch p.kind
    case K_DATA:
      if p.n > l[x] then l[x] := p.n; end;
      if p.n <= e then
        -- duplicate
      elsif p.s <= e then
        push_data(p.s, p.n, e - p.s);
        advance(p.n);
      else
        if hold[x].cnt > 0 then
          assert hold[x].ent[hold[x].cnt - 1].n <= p.s "line delivered out of order";
        end;
        if hold[x].cnt < HOLD_CAP then
          hold[x].ent[hold[x].cnt].s := p.s;
          hold[x].ent[hold[x].cnt].n := p.n;
          hold[x].cnt := hold[x].cnt + 1;
          held := held + (p.n - p.s);
        end;
        gap_rules();
      end;
    case K_HEARTBEAT:
      if p.s > l[x] then l[x] := p.s; end;
      gap_rules();
    case K_END:
      if p.s > l[x] then l[x] := p.s; end;
      end_seen := true;
      if e = p.s then
        push_end();
        mode := M_ENDED;
        undefine retry;
        undefine expiries;
      else
        gap_rules();
      end;
    else
      error "unknown packet kind";
    endswitch;
  else
    error "line arrival in an unexpected mode";
  endswitch;
end;

procedure retx_arrival(p: span_t);
begin
  switch mode
  case M_OFF, M_ARMED, M_ENDED:
    -- no gap: dropped and counted
  case M_RUN, M_WAIT, M_RECOVER:
    if p.s <= e & e < p.n then
      push_data(p.s, p.n, e - p.s);
      advance(p.n);
    end;
  else
    error "retransmission in an unexpected mode";
  endswitch;
end;

procedure expiry();
var g: seq_t;
begin
  assert !pending "expiry taken while a re-examination is pending";
  assert past(0) | past(1) "expiry without a line past E";
  assert expiries < EXPIRY_BOUND "gap outlives the skew window and every retry";
  expiries := expiries + 1;
  g := gap_end();
  assert g > e "gap decision with G <= E";
  switch mode
  case M_WAIT:
    if retx_on then
      send_request(g);
      mode := M_RECOVER;
      retry := 0;
    else
      report_gap(g);
    end;
  case M_RECOVER:
    if retry < RETRY_LIMIT then
      retry := retry + 1;
      send_request(g);
    else
      report_gap(g);
    end;
  else
    error "timer expiry in a mode without a timer";
  endswitch;
end;

-- one head per event, and the event that finds no head at or below E clears the bit
procedure reexamine();
var x: line_id; found: boolean; n: seq_t;
begin
  found := false;
  for y: line_id do
    if !found & hold[y].cnt > 0 & hold[y].ent[0].s <= e then
      found := true;
      x := y;
    end;
  end;
  if !found then
    pending := false;
    if running() then gap_rules(); end;
    return;
  end;
  if hold[x].ent[0].n <= e then
    hold_pop(x);
  else
    switch mode
    case M_RUN, M_WAIT, M_RECOVER:
      push_data(hold[x].ent[0].s, hold[x].ent[0].n, e - hold[x].ent[0].s);
      n := hold[x].ent[0].n;
      hold_pop(x);
      advance(n);
    else
      error "held packet covers E in a channel that is not running";
    endswitch;
  end;
end;

-- start

ruleset pt: part_t; retx: boolean; lrn: boolean do
startstate "config"
  part := pt;
  retx_on := retx;
  learn := lrn;
  for x: line_id do pos[x] := 0; end;
  req_waiting := false;
  undefine req;
  srv_busy := false;
  undefine srv_cur;
  undefine srv_stop;
  undefine ans_q;
  ans_q.cnt := 0;
  undefine hold;
  for x: line_id do hold[x].cnt := 0; end;
  held := 0;
  undefine retry;
  undefine e;
  undefine l;
  undefine rec_next;
  undefine expiries;
  pending := false;
  end_seen := false;
  if learn then mode := M_ARMED; else arm(0); end;
end;
endruleset;

-- lines

-- each line carries every packet in order and loses any of them
ruleset x: line_id; lose: boolean do
rule "line packet"
  pos[x] < SEQ_END
==>
var p: pkt_t;
begin
  p.kind := K_DATA;
  p.s := pos[x];
  p.n := pkt_end(pos[x]);
  pos[x] := p.n;
  if !lose then line_arrival(x, p); end;
end;
endruleset;

-- a heartbeat carries the next sequence number, and once the session is over the
-- end-of-session packet does. One that would change nothing is not offered.
ruleset x: line_id do
rule "line control"
  mode = M_ARMED | (running() & (pos[x] > l[x] | (pos[x] = SEQ_END & !end_seen)))
==>
var p: pkt_t;
begin
  p.kind := (pos[x] = SEQ_END ? K_END : K_HEARTBEAT);
  p.s := pos[x];
  p.n := pos[x];
  line_arrival(x, p);
end;
endruleset;

-- server

ruleset lose: boolean do
rule "server takes request"
  req_waiting & (lose | !srv_busy)
==>
begin
  if !lose then
    srv_busy := true;
    srv_cur := req.s;
    srv_stop := req.s + req.cnt;
  end;
  req_waiting := false;
  undefine req;
end;
endruleset;

ruleset k: size_t; lose: boolean do
rule "server answers"
  srv_busy & srv_cur + k <= srv_stop & (lose | ans_q.cnt < ANS_DEPTH)
==>
begin
  if !lose then
    ans_q.ent[ans_q.cnt].s := srv_cur;
    ans_q.ent[ans_q.cnt].n := srv_cur + k;
    ans_q.cnt := ans_q.cnt + 1;
  end;
  srv_cur := srv_cur + k;
  if srv_cur = srv_stop then
    srv_busy := false;
    undefine srv_cur;
    undefine srv_stop;
  end;
end;
endruleset;

rule "server stops short"
  srv_busy
==>
begin
  srv_busy := false;
  undefine srv_cur;
  undefine srv_stop;
end;

rule "retransmission arrival"
  ans_q.cnt > 0
==>
var p: span_t;
begin
  p := ans_q.ent[0];
  for i: ans_idx_t do
    if i + 1 < ans_q.cnt then ans_q.ent[i] := ans_q.ent[i + 1]; end;
  end;
  ans_q.cnt := ans_q.cnt - 1;
  undefine ans_q.ent[ans_q.cnt];
  retx_arrival(p);
end;

-- channel

rule "timer expiry"
  (mode = M_WAIT | mode = M_RECOVER) & !pending
==>
begin
  expiry();
end;

rule "re-examination"
  pending
==>
begin
  reexamine();
end;

rule "turn off"
  mode != M_OFF
==>
begin
  mode := M_OFF;
  pending := false;
  end_seen := false;
  undefine retry;
  undefine e;
  undefine l;
  undefine rec_next;
  undefine expiries;
end;

ruleset x: line_id do
rule "drain"
  mode = M_OFF & hold[x].cnt > 0
==>
begin
  hold_pop(x);
end;
endruleset;

rule "arm"
  mode = M_OFF & lists_empty()
==>
begin
  if learn then mode := M_ARMED; else arm(0); end;
end;

-- checks

invariant "held count matches the hold lists"
  held = (hold[0].cnt > 0 ? hold[0].ent[0].n - hold[0].ent[0].s : 0) +
         (hold[0].cnt > 1 ? hold[0].ent[1].n - hold[0].ent[1].s : 0) +
         (hold[1].cnt > 0 ? hold[1].ent[0].n - hold[1].ent[0].s : 0) +
         (hold[1].cnt > 1 ? hold[1].ent[1].n - hold[1].ent[1].s : 0);

invariant "held packets lie within their line's end"
  forall x: line_id do
    (hold[x].cnt > 0 & mode != M_OFF & mode != M_ARMED) ->
    (hold[x].ent[hold[x].cnt - 1].n <= l[x])
  end;

invariant "held heads start above E unless a re-examination is pending"
  running() & !pending ->
  forall x: line_id do hold[x].cnt > 0 -> hold[x].ent[0].s > e end;

invariant "a line past E has a timer or a pending re-examination"
  (running() & (past(0) | past(1))) -> (pending | mode = M_WAIT | mode = M_RECOVER);

invariant "the skew window runs for exactly one line past E"
  (mode = M_WAIT & !pending) -> (past(0) != past(1));

invariant "nothing is held once the session has ended"
  (mode = M_ENDED & !pending) -> lists_empty();

invariant "a channel whose E reaches the session end has ended"
  (running() & end_seen) -> e < SEQ_END;

invariant "records match E"
  running() -> rec_next = e;

liveness "the session ends with nothing held"
  mode = M_ENDED & lists_empty();
