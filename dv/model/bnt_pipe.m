const
  NTRK: 3;
  NSEG: 3;
  NLINE: 2;
  NCHAIN: 2;
  CQ_DEPTH: 2;
  SR_CREDITS: 2;

type
  trk_id: 0..NTRK-1;
  trk_opt: 0..NTRK;
  seg_id: 0..NSEG-1;
  seg_cnt: 0..NSEG;
  line_id: 0..NLINE-1;
  line_opt: 0..NLINE;
  chain_id: 0..NCHAIN-1;
  val_t: 0..3;
  cq_cnt_t: 0..CQ_DEPTH;
  cq_idx_t: 0..CQ_DEPTH-1;
  sr_cnt_t: 0..SR_CREDITS;
  sr_idx_t: 0..SR_CREDITS-1;
  loss_t: 0..2;

  own_e: enum {OWN_IDLE, OWN_PEND, OWN_HELD};
  req_op_e: enum {REQ_OWN, REQ_OWN_D};
  sr_op_e: enum {SR_MISS, SR_INV, SR_INV_DATA, SR_WB_PEND};
  dir_e: enum {DIR_NONE, DIR_BRIDGE};

  trk_t: record
    act: boolean;
    seg: seg_id;
    tail: boolean;
    wait_pred: boolean;
    pred: trk_id;
    own: own_e;
    need_d: boolean;
    old_here: boolean;
    oval: val_t;
    data_done: boolean;
    be_only: boolean;
    losses: loss_t;
    starved: boolean;
    sreq: boolean;
    rereq_wait: boolean;
    committed: boolean;
    posted: boolean;
  end;

  seg_t: record
    line: line_id;
    chain: chain_id;
    part: boolean;
  end;

  cam_t: record
    vld: boolean;
    trk: trk_id;
    hit: boolean;
    hit_trk: trk_id;
  end;

  snp1_t: record
    vld: boolean;
    line: line_id;
    match: array [trk_id] of boolean;
  end;

  sr_t: record
    op: sr_op_e;
    line: line_id;
    hit: boolean;
    trk: trk_id;
    data: val_t;
  end;

  snp2_t: record
    vld: boolean;
    rsp: sr_t;
  end;

  home_line_t: record
    dir: dir_e;
    mem: val_t;
    snp_open: boolean;
    wbp_wait: boolean;
    wr_seen: boolean;
  end;

var
  seg: array [seg_id] of seg_t;
  nseg: seg_cnt;
  seg_posted: array [seg_id] of boolean;
  trk: array [trk_id] of trk_t;

  -- cam stage 2 input
  cam: cam_t;

  -- ordering
  chain_q: array [chain_id] of record cnt: 0..NTRK; ent: array [trk_id] of trk_id; end;
  head_rdy: array [chain_id] of boolean;
  cready_r: array [trk_id] of boolean;
  sgrant: trk_opt;
  cq: record
    cnt: cq_cnt_t;
    ent: array [cq_idx_t] of trk_id;
    merged: array [cq_idx_t] of boolean;
  end;
  resv: array [chain_id] of boolean;

  -- request output register
  req: record vld: boolean; op: req_op_e; trk: trk_id; end;

  -- snoop pipeline and response queue
  snp1: snp1_t;
  snp2: snp2_t;
  srq: record cnt: sr_cnt_t; ent: array [sr_idx_t] of sr_t; end;

  -- home
  home: array [line_id] of home_line_t;
  hpend: array [trk_id] of record vld: boolean; op: req_op_e; end;

-- helpers

function tline(t: trk_id): line_id;
begin
  return seg[trk[t].seg].line;
end;

function tchain(t: trk_id): chain_id;
begin
  return seg[trk[t].seg].chain;
end;

function tfull(t: trk_id): boolean;
begin
  return !seg[trk[t].seg].part;
end;

function cready(t: trk_id): boolean;
begin
  return trk[t].act & trk[t].own = OWN_HELD & trk[t].data_done & !trk[t].committed &
    (tfull(t) | (trk[t].need_d & trk[t].old_here) | trk[t].be_only);
end;

function has_head(c: chain_id): boolean;
begin
  return chain_q[c].cnt > 0;
end;

function is_head(t: trk_id): boolean;
begin
  return trk[t].act & !trk[t].committed & chain_q[tchain(t)].cnt > 0 &
    chain_q[tchain(t)].ent[0] = t;
end;

function cq_room(): boolean;
var n: 0..CQ_DEPTH + NCHAIN;
begin
  n := cq.cnt;
  for c: chain_id do if resv[c] then n := n + 1; end; end;
  return n < CQ_DEPTH;
end;

function flag_ok(t: trk_id; blk: array [trk_id] of boolean): boolean;
begin
  return cready_r[t] & !trk[t].committed & trk[t].own = OWN_HELD & !blk[t];
end;

function sr_busy(): 0..SR_CREDITS + 2;
begin
  return srq.cnt + (snp1.vld ? 1 : 0) + (snp2.vld ? 1 : 0);
end;

function issue_ok(t: trk_id): boolean;
begin
  return trk[t].act & !trk[t].wait_pred & trk[t].own = OWN_IDLE & !trk[t].rereq_wait &
    !trk[t].committed &
    (trk[t].starved -> (is_head(t) & trk[t].data_done & !resv[tchain(t)] & cq_room()));
end;

function wseg_next(): trk_opt;
var n: trk_opt; best: seg_cnt;
begin
  n := NTRK;
  best := NSEG;
  for t: trk_id do
    if trk[t].act & !trk[t].data_done & trk[t].seg < best then
      n := t;
      best := trk[t].seg;
    end;
  end;
  return n;
end;

procedure chain_pop(c: chain_id);
begin
  for i: trk_id do
    if i + 1 < chain_q[c].cnt then chain_q[c].ent[i] := chain_q[c].ent[i + 1]; end;
  end;
  chain_q[c].cnt := chain_q[c].cnt - 1;
  undefine chain_q[c].ent[chain_q[c].cnt];
end;

procedure cq_push(t: trk_id);
begin
  assert cq.cnt < CQ_DEPTH "commit queue overflow";
  cq.ent[cq.cnt] := t;
  cq.merged[cq.cnt] := trk[t].need_d & trk[t].old_here & !tfull(t) & !trk[t].be_only &
    !trk[t].starved;
  cq.cnt := cq.cnt + 1;
end;

-- start

-- segment 2 stays on line 1, which keeps the run within its time limit
ruleset l1: line_id; c1: chain_id; c2: chain_id do
startstate "config"
  undefine seg;
  seg[0].line := 0; seg[0].chain := 0; seg[0].part := true;
  seg[1].line := l1; seg[1].chain := c1; seg[1].part := false;
  seg[2].line := NLINE - 1; seg[2].chain := c2; seg[2].part := false;
  nseg := 0;
  for s: seg_id do seg_posted[s] := false; end;
  undefine trk;
  for t: trk_id do trk[t].act := false; end;
  undefine cam; cam.vld := false;
  undefine chain_q;
  for c: chain_id do chain_q[c].cnt := 0; head_rdy[c] := false; resv[c] := false; end;
  for t: trk_id do cready_r[t] := false; end;
  sgrant := NTRK;
  undefine cq; cq.cnt := 0;
  undefine req; req.vld := false;
  undefine snp1; snp1.vld := false;
  undefine snp2; snp2.vld := false;
  undefine srq; srq.cnt := 0;
  for l: line_id do
    home[l].dir := DIR_NONE;
    home[l].mem := 0;
    home[l].snp_open := false;
    home[l].wbp_wait := false;
    home[l].wr_seen := false;
  end;
  undefine hpend;
  for t: trk_id do hpend[t].vld := false; end;
end;
endruleset;

-- one clock cycle

ruleset
  alloc: boolean; wbeat: boolean; grant: trk_opt; snoop: line_opt;
  req_rdy: boolean; sr_rdy: boolean; wd_rdy: boolean
do
rule "cycle"
  (alloc -> (nseg < NSEG & exists t: trk_id do !trk[t].act end)) &
  (wbeat -> wseg_next() < NTRK) &
  (grant < NTRK -> (hpend[grant].vld & !home[tline(grant)].snp_open &
                    !home[tline(grant)].wbp_wait & home[tline(grant)].dir = DIR_NONE)) &
  (snoop < NLINE -> (!home[snoop].snp_open & !home[snoop].wbp_wait &
                     (home[snoop].dir = DIR_BRIDGE |
                      (grant < NTRK & tline(grant) = snoop)) &
                     sr_busy() < SR_CREDITS)) &
  (req_rdy -> req.vld) & (sr_rdy -> srq.cnt > 0) & (wd_rdy -> cq.cnt > 0)
==>
var
  nt: trk_opt;
  rel: trk_opt;
  blk: array [trk_id] of boolean;
  loss: trk_opt;
  rsp: sr_t;
  link: boolean;
  p: trk_id;
  cmt: trk_opt;
  cmt_starved: boolean;
  iss: trk_opt;
  iss_op: req_op_e;
  iss_beonly: boolean;
  rereq: trk_opt;
  post: trk_opt;
  w: trk_id;
  l: line_id;
  cnew: chain_id;
  hd: trk_id;
  done: boolean;
  wseg: trk_opt;
  s1_hit: boolean;
  hr_nxt: array [chain_id] of boolean;
  cr_nxt: array [trk_id] of boolean;
  picked: boolean;
  s1_trk: trk_id;
begin
  wseg := (wbeat ? wseg_next() : NTRK);
  for t: trk_id do cr_nxt[t] := cready(t); end;

  -- release
  rel := NTRK;
  for t: trk_id do
    if rel = NTRK & trk[t].act & trk[t].posted then rel := t; end;
  end;

  -- allocation handshake, cam stage 1
  nt := NTRK;
  s1_hit := false;
  if alloc then
    for t: trk_id do
      if nt = NTRK & !trk[t].act then nt := t; end;
    end;
    if cam.vld & tline(cam.trk) = seg[nseg].line then
      -- the allocation in stage 2 wins over the older tail
      s1_hit := true;
      s1_trk := cam.trk;
    else
      for t: trk_id do
        if trk[t].act & trk[t].tail & tline(t) = seg[nseg].line then
          assert !s1_hit "two tails on one line";
          s1_hit := true;
          s1_trk := t;
        end;
      end;
    end;
  end;

  -- snoop decision, live state with this cycle's events not yet applied
  for t: trk_id do blk[t] := false; end;
  loss := NTRK;
  undefine rsp;
  if snp1.vld then
    rsp.op := SR_MISS;
    rsp.line := snp1.line;
    rsp.hit := false;
    for t: trk_id do
      if snp1.match[t] then
        blk[t] := true;
        if trk[t].act & !trk[t].wait_pred then
          assert !rsp.hit "two trackers answer one snoop";
          rsp.hit := true;
          rsp.trk := t;
          if trk[t].posted then
            rsp.op := SR_MISS;
          elsif trk[t].committed | t = sgrant then
            -- the starved commit of this cycle is not blocked
            rsp.op := SR_WB_PEND;
          elsif trk[t].own = OWN_HELD then
            loss := t;
            if trk[t].old_here then
              rsp.op := SR_INV_DATA;
              rsp.data := trk[t].oval;
            else
              rsp.op := SR_INV;
            end;
          end;
        end;
      end;
    end;
    if !rsp.hit then undefine rsp.trk; end;
  end;

  -- commit selection
  cmt := NTRK;
  cmt_starved := false;
  if sgrant < NTRK then
    -- d6: starved line commits in the cycle after its grant
    assert trk[sgrant].own = OWN_HELD & trk[sgrant].data_done & is_head(sgrant) &
      resv[tchain(sgrant)] "starved grant not ready";
    cmt := sgrant;
    cmt_starved := true;
  end;
  if cmt = NTRK & wseg < NTRK then
    -- cut-through on the last beat
    if is_head(wseg) & trk[wseg].own = OWN_HELD & tfull(wseg) & !blk[wseg] & cq.cnt = 0 & cq_room() then
      cmt := wseg;
    end;
  end;
  -- one chain picked by its registered flag, then checked against live state
  if cmt = NTRK & cq_room() then
    picked := false;
    for c: chain_id do
      if !picked & head_rdy[c] & has_head(c) then
        picked := true;
        hd := chain_q[c].ent[0];
        if cready(hd) & !blk[hd] then cmt := hd; end;
      end;
    end;
  end;

  -- head-ready from the registered cready vector, cleared for a line committed, not held
  -- or blocked now, next head prefetched past a commit
  for c: chain_id do
    if cmt < NTRK & chain_q[c].cnt > 0 & chain_q[c].ent[0] = cmt then
      hr_nxt[c] := chain_q[c].cnt > 1 & flag_ok(chain_q[c].ent[1], blk);
    else
      hr_nxt[c] := chain_q[c].cnt > 0 & flag_ok(chain_q[c].ent[0], blk);
    end;
  end;

  -- request issue
  iss := NTRK;
  iss_beonly := false;
  if !req.vld | req_rdy then
    for t: trk_id do
      if iss = NTRK & issue_ok(t) then
        iss := t;
        if trk[t].starved then
          iss_op := REQ_OWN;
          iss_beonly := !tfull(t);
        elsif trk[t].need_d & !trk[t].be_only then
          iss_op := REQ_OWN_D;
        else
          iss_op := REQ_OWN;
        end;
      end;
    end;
  end;

  -- home accepts a snoop response
  rereq := NTRK;
  if sr_rdy then
    l := srq.ent[0].line;
    assert home[l].snp_open & !home[l].wbp_wait "snoop response without an open snoop";
    if srq.ent[0].op = SR_INV | srq.ent[0].op = SR_INV_DATA then
      assert home[l].dir = DIR_BRIDGE & !home[l].wr_seen "ownership returned for a line the bridge does not hold";
      if srq.ent[0].op = SR_INV_DATA then
        assert srq.ent[0].data = home[l].mem "INV_DATA carries stale data";
      end;
      rereq := srq.ent[0].trk;
      done := true;
    elsif srq.ent[0].op = SR_MISS then
      assert home[l].dir != DIR_BRIDGE | home[l].wr_seen "MISS while the bridge owns the line";
      done := true;
    else
      done := home[l].wr_seen;
      if !done then
        assert home[l].dir = DIR_BRIDGE "WB_PEND for a line the bridge does not hold";
        home[l].wbp_wait := true;
      end;
    end;
    if done then
      -- agent takes the line, writes it and evicts
      home[l].dir := DIR_NONE;
      home[l].mem := (home[l].mem + 1) % 4;
      home[l].snp_open := false;
      home[l].wr_seen := false;
    end;
    for i: sr_idx_t do
      if i + 1 < srq.cnt then srq.ent[i] := srq.ent[i + 1]; end;
    end;
    srq.cnt := srq.cnt - 1;
    undefine srq.ent[srq.cnt];
  end;

  -- home accepts a write
  post := NTRK;
  if wd_rdy then
    w := cq.ent[0];
    post := w;
    l := tline(w);
    assert trk[w].act & trk[w].committed & !trk[w].posted "write from a line not committed";
    for s: seg_id do
      if s < trk[w].seg & seg[s].chain = tchain(w) then
        assert seg_posted[s] "chain order: line seen before an earlier line";
      end;
    end;
    -- old-data slot read at the post, the latest point the queue may read it
    if cq.merged[0] then
      assert trk[w].old_here "old data lost before the commit queue read it";
      assert trk[w].oval = home[l].mem "stale merged bytes written";
    end;
    if trk[w].starved & !tfull(w) then
      assert !cq.merged[0] "starved line written with bytes it did not write";
    end;
    seg_posted[trk[w].seg] := true;
    if home[l].wbp_wait then
      home[l].wbp_wait := false;
      home[l].snp_open := false;
      home[l].dir := DIR_NONE;
      home[l].mem := (home[l].mem + 1) % 4;
    elsif home[l].snp_open then
      assert home[l].dir = DIR_BRIDGE & !home[l].wr_seen "write while the bridge does not own the line";
      home[l].wr_seen := true;
      home[l].dir := DIR_NONE;
    else
      assert home[l].dir = DIR_BRIDGE "write while the bridge does not own the line";
      home[l].dir := DIR_NONE;
    end;
    for i: cq_idx_t do
      if i + 1 < cq.cnt then
        cq.ent[i] := cq.ent[i + 1];
        cq.merged[i] := cq.merged[i + 1];
      end;
    end;
    cq.cnt := cq.cnt - 1;
    undefine cq.ent[cq.cnt];
    undefine cq.merged[cq.cnt];
  end;

  -- home accepts a request
  if req_rdy then
    for t: trk_id do
      if hpend[t].vld then
        assert tline(t) != tline(req.trk) "two bridge requests for one line at the home";
      end;
    end;
    hpend[req.trk].vld := true;
    hpend[req.trk].op := req.op;
    req.vld := false;
    undefine req.op;
    undefine req.trk;
  end;

  -- home grants
  if grant < NTRK then
    assert trk[grant].act & trk[grant].own = OWN_PEND "grant not waiting";
    home[tline(grant)].dir := DIR_BRIDGE;
  end;

  -- home presents a snoop, compared in the handshake cycle
  if snp2.vld then
    assert srq.cnt < SR_CREDITS "snoop response queue overflow";
    srq.ent[srq.cnt] := snp2.rsp;
    srq.cnt := srq.cnt + 1;
  end;
  if snp1.vld then
    snp2.vld := true;
    snp2.rsp := rsp;
  else
    snp2.vld := false;
    undefine snp2.rsp;
  end;
  if snoop < NLINE then
    home[snoop].snp_open := true;
    home[snoop].wr_seen := false;
    snp1.vld := true;
    snp1.line := snoop;
    for t: trk_id do
      snp1.match[t] := trk[t].act & tline(t) = snoop;
    end;
  else
    snp1.vld := false;
    undefine snp1.line;
    undefine snp1.match;
  end;

  -- tracker updates

  -- cam stage 2: forward, check identity, link
  if cam.vld then
    link := false;
    if cam.hit then
      p := cam.hit_trk;
      link := trk[p].act & trk[p].tail & tline(p) = tline(cam.trk) & rel != p & !trk[p].posted;
    end;
    if link then
      trk[cam.trk].wait_pred := true;
      trk[cam.trk].pred := p;
      trk[p].tail := false;
    else
      trk[cam.trk].wait_pred := false;
    end;
  end;

  if grant < NTRK then
    trk[grant].own := OWN_HELD;
    if hpend[grant].op = REQ_OWN_D then
      trk[grant].old_here := true;
      trk[grant].oval := home[tline(grant)].mem;
    end;
    hpend[grant].vld := false;
    undefine hpend[grant].op;
  end;

  if wseg < NTRK then
    trk[wseg].data_done := true;
  end;

  if rereq < NTRK then
    if trk[rereq].act then trk[rereq].rereq_wait := false; end;
  end;

  if loss < NTRK then
    assert trk[loss].losses < 2 "third loss of ownership";
    trk[loss].own := OWN_IDLE;
    trk[loss].old_here := false;
    undefine trk[loss].oval;
    trk[loss].losses := trk[loss].losses + 1;
    trk[loss].starved := trk[loss].losses = 2;
    trk[loss].rereq_wait := true;
  end;

  if iss < NTRK then
    req.vld := true;
    req.op := iss_op;
    req.trk := iss;
    trk[iss].own := OWN_PEND;
    trk[iss].sreq := trk[iss].starved;
    if iss_beonly then trk[iss].be_only := true; end;
    if trk[iss].starved then resv[tchain(iss)] := true; end;
  end;

  if cmt < NTRK then
    trk[cmt].committed := true;
    cq_push(cmt);
    if cmt_starved then resv[tchain(cmt)] := false; end;
    chain_pop(tchain(cmt));
  end;

  if post < NTRK then
    trk[post].posted := true;
  end;

  if rel < NTRK then
    for t: trk_id do
      if trk[t].act & trk[t].wait_pred & t != rel then
        if trk[t].pred = rel then
          trk[t].wait_pred := false;
          undefine trk[t].pred;
        end;
      end;
    end;
    undefine trk[rel];
    trk[rel].act := false;
  end;

  -- allocation, cam stage 1
  if nt < NTRK then
    assert rel != nt "allocation of a releasing tracker";
    undefine trk[nt];
    trk[nt].act := true;
    trk[nt].seg := nseg;
    trk[nt].tail := true;
    trk[nt].wait_pred := true;
    trk[nt].own := OWN_IDLE;
    trk[nt].need_d := seg[nseg].part;
    trk[nt].old_here := false;
    trk[nt].data_done := false;
    trk[nt].be_only := false;
    trk[nt].losses := 0;
    trk[nt].starved := false;
    trk[nt].sreq := false;
    trk[nt].rereq_wait := false;
    trk[nt].committed := false;
    trk[nt].posted := false;
    cnew := seg[nseg].chain;
    chain_q[cnew].ent[chain_q[cnew].cnt] := nt;
    chain_q[cnew].cnt := chain_q[cnew].cnt + 1;
    cam.vld := true;
    cam.trk := nt;
    cam.hit := s1_hit;
    if s1_hit then cam.hit_trk := s1_trk; else undefine cam.hit_trk; end;
    nseg := nseg + 1;
  else
    undefine cam;
    cam.vld := false;
  end;

  for c: chain_id do head_rdy[c] := hr_nxt[c]; end;
  for t: trk_id do cready_r[t] := cr_nxt[t]; end;
  sgrant := NTRK;
  if grant < NTRK then
    if trk[grant].sreq then sgrant := grant; end;
  end;
end;
endruleset;

-- checks

invariant "one bridge request or owner per line"
  forall t: trk_id do forall u: trk_id do
    (t < u & trk[t].act & trk[u].act & tline(t) = tline(u)) ->
    (trk[t].own = OWN_IDLE | trk[u].own = OWN_IDLE)
  end end;

invariant "bridge owns only what the home granted"
  forall t: trk_id do
    (trk[t].act & trk[t].own = OWN_HELD & !trk[t].posted) ->
    (home[tline(t)].dir = DIR_BRIDGE | home[tline(t)].snp_open)
  end;

invariant "granted old data is current"
  forall t: trk_id do
    (trk[t].act & trk[t].old_here & !trk[t].committed) -> trk[t].oval = home[tline(t)].mem
  end;

liveness "every write posts"
  forall s: seg_id do seg_posted[s] end;
