const
  NTRK: 2;
  NLINE: 2;
  QDEPTH: 2;
  AGENT_VAL: 3;
  RESET_STEP: true;

type
  trk_id: 0..NTRK-1;
  line_id: 0..NLINE-1;
  chain_id: 0..1;
  half_id: 0..1;
  val_t: 0..3;
  qcount_t: 0..QDEPTH;
  qidx_t: 0..QDEPTH-1;
  loss_t: 0..2;

  phase_e: enum {P_NEW, P_ACT, P_REL};
  own_e: enum {OWN_IDLE, OWN_PEND, OWN_HELD};
  kind_e: enum {K_FULL, K_HOLE, K_PART};
  req_op_e: enum {REQ_OWN, REQ_OWN_D};
  sr_op_e: enum {SR_MISS, SR_INV, SR_INV_DATA, SR_WB_PEND};
  dir_e: enum {DIR_NONE, DIR_BRIDGE, DIR_AGENT};
  agent_op_e: enum {AG_OWN, AG_READ};

  line_val_t: array [half_id] of val_t;

  trk_t: record
    phase: phase_e;
    line: line_id;
    chain: chain_id;
    kind: kind_e;
    wait_pred: boolean;
    own: own_e;
    upg: boolean;
    need_d: boolean;
    old_here: boolean;
    old: line_val_t;
    data_done: boolean;
    full: boolean;
    be_only: boolean;
    losses: loss_t;
    starved: boolean;
    sreq: boolean;
    rereq_wait: boolean;
    committed: boolean;
    posted: boolean;
  end;

  req_msg_t: record
    op: req_op_e;
    tag: trk_id;
    line: line_id;
  end;

  wd_msg_t: record
    tag: trk_id;
    line: line_id;
    be: array [half_id] of boolean;
    data: line_val_t;
  end;

  cq_ent_t: record
    tag: trk_id;
    line: line_id;
    merged: boolean;
  end;

  snp_msg_t: record
    line: line_id;
  end;

  sr_msg_t: record
    op: sr_op_e;
    line: line_id;
    trk: trk_id;
    data: line_val_t;
  end;

  rsp_msg_t: record
    tag: trk_id;
  end;

  rdd_msg_t: record
    tag: trk_id;
    data: line_val_t;
  end;

  req_q_t: record cnt: qcount_t; ent: array [qidx_t] of req_msg_t; end;
  wd_q_t: record cnt: qcount_t; ent: array [qidx_t] of cq_ent_t; end;
  snp_q_t: record cnt: qcount_t; ent: array [qidx_t] of snp_msg_t; end;
  sr_q_t: record cnt: qcount_t; ent: array [qidx_t] of sr_msg_t; end;
  rsp_q_t: record cnt: qcount_t; ent: array [qidx_t] of rsp_msg_t; end;
  rdd_q_t: record cnt: qcount_t; ent: array [qidx_t] of rdd_msg_t; end;

  home_line_t: record
    dir: dir_e;
    mem: line_val_t;
    snp_open: boolean;
    snp_for: agent_op_e;
    wbp_wait: boolean;
    wr_seen: boolean;
    park: boolean;
    park_msg: req_msg_t;
  end;

  agent_line_t: record
    m: boolean;
    data: line_val_t;
  end;

var
  trk: array [trk_id] of trk_t;
  req_q: req_q_t;
  wd_q: wd_q_t;
  snp_q: snp_q_t;
  sr_q: sr_q_t;
  rsp_q: rsp_q_t;
  rdd_q: rdd_q_t;
  home: array [line_id] of home_line_t;
  agent: array [line_id] of agent_line_t;
  cur: array [line_id] of line_val_t;
  reset_done: boolean;

-- helpers

function dev_val(t: trk_id): val_t;
begin
  return t + 1;
end;

function dev_half(t: trk_id; h: half_id): boolean;
begin
  return h = 0 | trk[t].kind = K_FULL;
end;

function covered(t: trk_id): boolean;
begin
  return trk[t].kind != K_PART;
end;

function is_head(t: trk_id): boolean;
begin
  return forall u: trk_id do
    u >= t | trk[u].chain != trk[t].chain | trk[u].phase = P_REL |
    (trk[u].phase = P_ACT & trk[u].committed)
  end;
end;

function cready(t: trk_id): boolean;
begin
  return trk[t].phase = P_ACT & trk[t].own = OWN_HELD & !trk[t].upg &
    trk[t].data_done & !trk[t].committed &
    (trk[t].full | (trk[t].need_d & trk[t].old_here) | trk[t].be_only);
end;

function grant_in_flight(l: line_id): boolean;
begin
  return (exists i: qidx_t do i < rsp_q.cnt & trk[rsp_q.ent[i].tag].line = l end) |
         (exists i: qidx_t do i < rdd_q.cnt & trk[rdd_q.ent[i].tag].line = l end);
end;

procedure clear_trk(t: trk_id);
var keep_line: line_id; keep_chain: chain_id; keep_kind: kind_e;
begin
  keep_line := trk[t].line;
  keep_chain := trk[t].chain;
  keep_kind := trk[t].kind;
  undefine trk[t];
  trk[t].phase := P_REL;
  trk[t].line := keep_line;
  trk[t].chain := keep_chain;
  trk[t].kind := keep_kind;
end;

-- queues

procedure push_req(op: req_op_e; t: trk_id);
begin
  assert req_q.cnt < QDEPTH "request queue overflow";
  req_q.ent[req_q.cnt].op := op;
  req_q.ent[req_q.cnt].tag := t;
  req_q.ent[req_q.cnt].line := trk[t].line;
  req_q.cnt := req_q.cnt + 1;
end;

procedure pop_req();
begin
  for i: qidx_t do
    if i + 1 < req_q.cnt then req_q.ent[i] := req_q.ent[i + 1]; end;
  end;
  req_q.cnt := req_q.cnt - 1;
  undefine req_q.ent[req_q.cnt];
end;

procedure pop_wd();
begin
  for i: qidx_t do
    if i + 1 < wd_q.cnt then wd_q.ent[i] := wd_q.ent[i + 1]; end;
  end;
  wd_q.cnt := wd_q.cnt - 1;
  undefine wd_q.ent[wd_q.cnt];
end;

procedure pop_snp();
begin
  for i: qidx_t do
    if i + 1 < snp_q.cnt then snp_q.ent[i] := snp_q.ent[i + 1]; end;
  end;
  snp_q.cnt := snp_q.cnt - 1;
  undefine snp_q.ent[snp_q.cnt];
end;

procedure pop_sr();
begin
  for i: qidx_t do
    if i + 1 < sr_q.cnt then sr_q.ent[i] := sr_q.ent[i + 1]; end;
  end;
  sr_q.cnt := sr_q.cnt - 1;
  undefine sr_q.ent[sr_q.cnt];
end;

procedure pop_rsp();
begin
  for i: qidx_t do
    if i + 1 < rsp_q.cnt then rsp_q.ent[i] := rsp_q.ent[i + 1]; end;
  end;
  rsp_q.cnt := rsp_q.cnt - 1;
  undefine rsp_q.ent[rsp_q.cnt];
end;

procedure pop_rdd();
begin
  for i: qidx_t do
    if i + 1 < rdd_q.cnt then rdd_q.ent[i] := rdd_q.ent[i + 1]; end;
  end;
  rdd_q.cnt := rdd_q.cnt - 1;
  undefine rdd_q.ent[rdd_q.cnt];
end;

-- bridge commit and commit queue

procedure commit(t: trk_id);
begin
  assert cready(t) "commit without cready";
  assert wd_q.cnt < QDEPTH "commit queue overflow";
  trk[t].committed := true;
  wd_q.ent[wd_q.cnt].tag := t;
  wd_q.ent[wd_q.cnt].line := trk[t].line;
  wd_q.ent[wd_q.cnt].merged := trk[t].need_d & trk[t].old_here & !trk[t].full &
    !trk[t].be_only & !trk[t].starved;
  wd_q.cnt := wd_q.cnt + 1;
end;

-- the old-data slot is read at the post, the latest point the queue may read it, so any
-- change to a committed line's old data before its write shows
function cq_read(e: cq_ent_t): wd_msg_t;
var w: wd_msg_t; t: trk_id;
begin
  t := e.tag;
  w.tag := t;
  w.line := e.line;
  if e.merged then
    assert trk[t].old_here "old data lost before the commit queue read it";
  end;
  for h: half_id do
    if dev_half(t, h) then
      w.be[h] := true;
      w.data[h] := dev_val(t);
    elsif e.merged then
      w.be[h] := true;
      w.data[h] := trk[t].old[h];
    else
      w.be[h] := false;
      w.data[h] := 0;
    end;
  end;
  return w;
end;

-- home

procedure home_grant(t: trk_id; op: req_op_e);
var l: line_id;
begin
  l := trk[t].line;
  if op = REQ_OWN then
    assert rsp_q.cnt < QDEPTH "response queue overflow";
    rsp_q.ent[rsp_q.cnt].tag := t;
    rsp_q.cnt := rsp_q.cnt + 1;
  else
    assert rdd_q.cnt < QDEPTH "read data queue overflow";
    rdd_q.ent[rdd_q.cnt].tag := t;
    rdd_q.ent[rdd_q.cnt].data := home[l].mem;
    rdd_q.cnt := rdd_q.cnt + 1;
  end;
end;

procedure home_request(m: req_msg_t);
var l: line_id;
begin
  l := m.line;
  if home[l].snp_open | home[l].wbp_wait then
    -- d3: wait for the open snoop's answer
    assert !home[l].park "second bridge request parked on one line";
    home[l].park := true;
    home[l].park_msg := m;
  elsif home[l].dir = DIR_BRIDGE then
    -- d2: upgrade from the owner
    assert m.op = REQ_OWN_D "OWN from the current owner";
    home_grant(m.tag, REQ_OWN_D);
  else
    if home[l].dir = DIR_AGENT then
      home[l].mem := agent[l].data;
      agent[l].m := false;
      undefine agent[l].data;
    end;
    home[l].dir := DIR_BRIDGE;
    home_grant(m.tag, m.op);
  end;
end;

procedure home_snoop_done(l: line_id);
var m: req_msg_t;
begin
  if home[l].snp_for = AG_OWN then
    home[l].dir := DIR_AGENT;
    agent[l].m := true;
    agent[l].data := home[l].mem;
  else
    assert home[l].mem = cur[l] "agent read returns stale data";
    home[l].dir := DIR_NONE;
  end;
  home[l].snp_open := false;
  home[l].wbp_wait := false;
  home[l].wr_seen := false;
  undefine home[l].snp_for;
  if home[l].park then
    m := home[l].park_msg;
    home[l].park := false;
    undefine home[l].park_msg;
    home_request(m);
  end;
end;

procedure home_write(w: wd_msg_t);
var l: line_id; t: trk_id;
begin
  l := w.line;
  t := w.tag;
  assert trk[t].phase = P_ACT & trk[t].committed & !trk[t].posted "write from a line not committed";
  for u: trk_id do
    if u < t & trk[u].chain = trk[t].chain then
      assert trk[u].phase = P_REL "chain order: line seen before an earlier line";
    end;
  end;
  for h: half_id do
    if trk[t].starved & !trk[t].full & !dev_half(t, h) then
      assert !w.be[h] "starved line written with bytes it did not write";
    end;
    if w.be[h] then
      if !dev_half(t, h) then
        assert w.data[h] = cur[l][h] "stale merged bytes written";
      end;
      home[l].mem[h] := w.data[h];
      if dev_half(t, h) then cur[l][h] := w.data[h]; end;
    end;
  end;
  if home[l].wbp_wait then
    home[l].dir := DIR_NONE;
    home_snoop_done(l);
  elsif home[l].snp_open then
    assert home[l].dir = DIR_BRIDGE & !home[l].wr_seen "write while the bridge does not own the line";
    home[l].wr_seen := true;
    home[l].dir := DIR_NONE;
  else
    assert home[l].dir = DIR_BRIDGE "write while the bridge does not own the line";
    home[l].dir := DIR_NONE;
  end;

  -- post and release
  trk[t].posted := true;
  for u: trk_id do
    if trk[u].phase = P_ACT & u != t & trk[u].line = l & trk[u].wait_pred then
      trk[u].wait_pred := false;
    end;
  end;
  clear_trk(t);
end;

procedure home_sresp(s: sr_msg_t);
var l: line_id;
begin
  l := s.line;
  assert home[l].snp_open & !home[l].wbp_wait "snoop response without an open snoop";
  if trk[s.trk].phase = P_ACT then trk[s.trk].rereq_wait := false; end;
  if s.op = SR_INV | s.op = SR_INV_DATA then
    assert home[l].dir = DIR_BRIDGE & !home[l].wr_seen "ownership returned for a line the bridge does not hold";
    if s.op = SR_INV_DATA then
      assert s.data = home[l].mem "INV_DATA carries data other than the granted line";
    end;
    home[l].dir := DIR_NONE;
    home_snoop_done(l);
  elsif s.op = SR_MISS then
    assert home[l].dir != DIR_BRIDGE | home[l].wr_seen "MISS while the bridge owns the line";
    home_snoop_done(l);
  else
    if home[l].wr_seen then
      home_snoop_done(l);
    else
      assert home[l].dir = DIR_BRIDGE "WB_PEND for a line the bridge does not hold";
      home[l].wbp_wait := true;
    end;
  end;
end;

-- start

ruleset same_line: boolean; same_chain: boolean; k0: kind_e; k1: kind_e do
startstate "config"
  undefine trk;
  for t: trk_id do
    trk[t].phase := P_NEW;
    trk[t].chain := (same_chain ? 0 : t);
    trk[t].line := (same_line ? 0 : t);
  end;
  trk[0].kind := k0;
  trk[1].kind := k1;
  undefine req_q; req_q.cnt := 0;
  undefine wd_q; wd_q.cnt := 0;
  undefine snp_q; snp_q.cnt := 0;
  undefine sr_q; sr_q.cnt := 0;
  undefine rsp_q; rsp_q.cnt := 0;
  undefine rdd_q; rdd_q.cnt := 0;
  undefine home;
  undefine agent;
  for l: line_id do
    home[l].dir := DIR_NONE;
    for h: half_id do home[l].mem[h] := 0; cur[l][h] := 0; end;
    home[l].snp_open := false;
    home[l].wbp_wait := false;
    home[l].wr_seen := false;
    home[l].park := false;
    agent[l].m := false;
  end;
  reset_done := false;
end;
endruleset;

-- bridge: allocation

ruleset t: trk_id do
rule "alloc"
  !reset_done & trk[t].phase = P_NEW & (t = 0 | trk[t - 1].phase != P_NEW)
==>
begin
  trk[t].phase := P_ACT;
  trk[t].wait_pred := exists u: trk_id do
    u != t & trk[u].phase = P_ACT & trk[u].line = trk[t].line
  end;
  trk[t].own := OWN_IDLE;
  trk[t].upg := false;
  trk[t].need_d := !covered(t);
  trk[t].old_here := false;
  trk[t].data_done := false;
  trk[t].full := false;
  trk[t].be_only := false;
  trk[t].losses := 0;
  trk[t].starved := false;
  trk[t].sreq := false;
  trk[t].rereq_wait := false;
  trk[t].committed := false;
  trk[t].posted := false;
end;

-- bridge: segment written

rule "data done"
  trk[t].phase = P_ACT & !trk[t].data_done
==>
begin
  trk[t].data_done := true;
  trk[t].full := trk[t].kind = K_FULL;
  -- a line with a loss is written with byte enables rather than merged, so it never upgrades
  if covered(t) & !trk[t].full then
    if trk[t].losses = 0 then
      trk[t].need_d := true;
    else
      trk[t].be_only := true;
    end;
  end;
end;

-- bridge: request issue

ruleset slot: boolean do
rule "issue"
  trk[t].phase = P_ACT & !trk[t].wait_pred & !trk[t].committed &
  !trk[t].rereq_wait & trk[t].own = OWN_IDLE & req_q.cnt < QDEPTH &
  (!trk[t].starved | (is_head(t) & trk[t].data_done)) &
  (slot | !trk[t].need_d | trk[t].be_only | trk[t].starved | is_head(t))
==>
begin
  if trk[t].starved then
    trk[t].sreq := true;
    if !trk[t].full then trk[t].be_only := true; end;
    push_req(REQ_OWN, t);
  elsif trk[t].need_d & !trk[t].be_only & slot then
    trk[t].sreq := false;
    push_req(REQ_OWN_D, t);
  else
    -- head without an old-data slot falls back to OWN
    trk[t].sreq := false;
    if trk[t].need_d then trk[t].be_only := true; end;
    push_req(REQ_OWN, t);
  end;
  trk[t].own := OWN_PEND;
end;

rule "upgrade"
  trk[t].phase = P_ACT & trk[t].own = OWN_HELD & !trk[t].upg & covered(t) &
  trk[t].data_done & trk[t].need_d & !trk[t].old_here & !trk[t].be_only &
  trk[t].losses = 0 & !trk[t].committed & req_q.cnt < QDEPTH &
  (slot | is_head(t))
==>
begin
  if slot then
    push_req(REQ_OWN_D, t);
    trk[t].upg := true;
  else
    trk[t].be_only := true;
  end;
end;
endruleset;

-- bridge: commit

rule "commit"
  cready(t) & is_head(t)
==>
begin
  commit(t);
end;
endruleset;

-- bridge: inbound response channels

rule "bridge takes GRANT"
  rsp_q.cnt > 0
==>
var t: trk_id;
begin
  t := rsp_q.ent[0].tag;
  pop_rsp();
  assert trk[t].phase = P_ACT & trk[t].own = OWN_PEND "GRANT not waiting";
  trk[t].own := OWN_HELD;
  if trk[t].sreq then
    -- d6: starved grant commits in its grant cycle
    commit(t);
  end;
end;

rule "bridge takes GRANT_D"
  rdd_q.cnt > 0
==>
var t: trk_id;
begin
  t := rdd_q.ent[0].tag;
  assert trk[t].phase = P_ACT &
    (trk[t].own = OWN_PEND | (trk[t].own = OWN_HELD & trk[t].upg)) "GRANT_D not waiting";
  assert !trk[t].sreq "GRANT_D for a starved request";
  trk[t].own := OWN_HELD;
  trk[t].upg := false;
  trk[t].old_here := true;
  trk[t].old := rdd_q.ent[0].data;
  pop_rdd();
end;

-- bridge: snoop

rule "bridge takes SNP"
  snp_q.cnt > 0 & sr_q.cnt < QDEPTH & !grant_in_flight(snp_q.ent[0].line)
==>
var l: line_id; found: boolean; m: trk_id; op: sr_op_e;
begin
  l := snp_q.ent[0].line;
  pop_snp();
  found := false;
  for t: trk_id do
    if trk[t].phase = P_ACT & trk[t].line = l & !trk[t].wait_pred then
      assert !found "two matching trackers";
      found := true;
      m := t;
    end;
  end;
  op := SR_MISS;
  if found then
    if trk[m].committed then
      op := SR_WB_PEND;
    elsif trk[m].own = OWN_HELD then
      op := (trk[m].old_here ? SR_INV_DATA : SR_INV);
    end;
  end;
  sr_q.ent[sr_q.cnt].op := op;
  sr_q.ent[sr_q.cnt].line := l;
  if op = SR_INV_DATA then
    sr_q.ent[sr_q.cnt].data := trk[m].old;
  end;
  if found then
    sr_q.ent[sr_q.cnt].trk := m;
  else
    sr_q.ent[sr_q.cnt].trk := 0;
  end;
  sr_q.cnt := sr_q.cnt + 1;

  -- loss
  if op = SR_INV | op = SR_INV_DATA then
    assert trk[m].losses < 2 "third loss of ownership";
    assert !(trk[m].upg & trk[m].losses = 1) "second loss during an upgrade";
    trk[m].own := (trk[m].upg ? OWN_PEND : OWN_IDLE);
    trk[m].upg := false;
    trk[m].old_here := false;
    undefine trk[m].old;
    trk[m].losses := trk[m].losses + 1;
    trk[m].starved := trk[m].losses = 2;
    trk[m].rereq_wait := true;
  end;
end;

-- home: accept from the bridge

rule "home accepts request"
  req_q.cnt > 0
==>
var m: req_msg_t;
begin
  m := req_q.ent[0];
  pop_req();
  home_request(m);
end;

rule "home accepts write"
  wd_q.cnt > 0
==>
var w: wd_msg_t;
begin
  w := cq_read(wd_q.ent[0]);
  pop_wd();
  home_write(w);
end;

rule "home accepts snoop response"
  sr_q.cnt > 0
==>
var s: sr_msg_t;
begin
  s := sr_q.ent[0];
  pop_sr();
  home_sresp(s);
end;

-- agent

ruleset l: line_id; op: agent_op_e do
rule "agent request"
  !home[l].snp_open & !home[l].wbp_wait & !agent[l].m & snp_q.cnt < QDEPTH
==>
begin
  if home[l].dir = DIR_BRIDGE then
    home[l].snp_open := true;
    home[l].snp_for := op;
    home[l].wr_seen := false;
    snp_q.ent[snp_q.cnt].line := l;
    snp_q.cnt := snp_q.cnt + 1;
  else
    assert home[l].dir = DIR_NONE "directory names the agent without M";
    if op = AG_OWN then
      home[l].dir := DIR_AGENT;
      agent[l].m := true;
      agent[l].data := home[l].mem;
    else
      assert home[l].mem = cur[l] "agent read returns stale data";
    end;
  end;
end;
endruleset;

ruleset l: line_id; h: half_id do
rule "agent write"
  agent[l].m & agent[l].data[h] != AGENT_VAL
==>
begin
  agent[l].data[h] := AGENT_VAL;
  cur[l][h] := AGENT_VAL;
end;
endruleset;

ruleset l: line_id do
rule "agent evict"
  agent[l].m
==>
begin
  home[l].mem := agent[l].data;
  home[l].dir := DIR_NONE;
  agent[l].m := false;
  undefine agent[l].data;
end;
endruleset;

-- bridge reset

rule "bridge reset"
  RESET_STEP & !reset_done
==>
begin
  reset_done := true;
  for t: trk_id do
    if trk[t].phase != P_REL then clear_trk(t); end;
  end;
  undefine req_q; req_q.cnt := 0;
  undefine wd_q; wd_q.cnt := 0;
  undefine sr_q; sr_q.cnt := 0;
  undefine snp_q; snp_q.cnt := 0;
  undefine rsp_q; rsp_q.cnt := 0;
  undefine rdd_q; rdd_q.cnt := 0;
  for l: line_id do
    home[l].park := false;
    undefine home[l].park_msg;
    if home[l].dir = DIR_BRIDGE then home[l].dir := DIR_NONE; end;
    if home[l].snp_open then
      home[l].dir := (home[l].dir = DIR_AGENT ? DIR_AGENT : DIR_NONE);
      home_snoop_done(l);
    end;
  end;
end;

-- checks

invariant "one owner per line"
  forall l: line_id do
    (agent[l].m -> home[l].dir = DIR_AGENT &
      forall t: trk_id do
        !(trk[t].phase = P_ACT & trk[t].line = l & trk[t].own = OWN_HELD)
      end)
  end;

invariant "one bridge request or owner per line"
  forall t: trk_id do forall u: trk_id do
    (t < u & trk[t].phase = P_ACT & trk[u].phase = P_ACT & trk[t].line = trk[u].line) ->
    (trk[t].own = OWN_IDLE | trk[u].own = OWN_IDLE)
  end end;

invariant "memory or owner holds the current value"
  forall l: line_id do
    (agent[l].m -> agent[l].data = cur[l]) &
    (!agent[l].m -> home[l].mem = cur[l])
  end;

invariant "granted old data is current"
  forall t: trk_id do
    (trk[t].phase = P_ACT & trk[t].own = OWN_HELD & trk[t].old_here & !trk[t].committed) ->
    trk[t].old = cur[trk[t].line]
  end;

invariant "starved line holds no old data"
  forall t: trk_id do
    (trk[t].phase = P_ACT & trk[t].starved) -> !trk[t].old_here
  end;

-- a reset is enabled from every state until it happens and drops every write, so the
-- liveness and deadlock checks are made by the run with RESET_STEP false
liveness "every write posts"
  RESET_STEP | forall t: trk_id do trk[t].phase = P_REL end;
