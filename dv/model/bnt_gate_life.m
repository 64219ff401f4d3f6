const
  NUM_REF: 3;
  NUM_SLOT: 2;
  QTY_MAX: 3;
  PRICE_MAX: 2;
  MAX_LONG: 3;
  MAX_SHORT: 2;
  CREDIT_LIMIT: 5;
  LINK_DEPTH: 2;
  NOTIONAL_MAX: QTY_MAX * PRICE_MAX;

type
  ref_t: 0..NUM_REF;
  user_ref_t: 1..NUM_REF;
  slot_t: 0..NUM_SLOT-1;
  qty_t: 0..QTY_MAX;
  price_t: 1..PRICE_MAX;
  notional_t: 0..NOTIONAL_MAX;
  room_t: -8..8;
  pos_t: -4..4;
  credit_t: -16..16;
  link_cnt_t: 0..LINK_DEPTH;
  link_idx_t: 0..LINK_DEPTH-1;

  side_e: enum {BUY, SELL};
  state_e: enum {PENDING, OPEN};
  kind_e: enum {
    ENTER, REPLACE, CANCEL,
    ACCEPTED, REPLACED, CANCELED, EXECUTED, REJECTED
  };

  -- a is the message's UserRefNum, or the original's for REPLACE and REPLACED, and b the new one
  msg_t: record
    kind: kind_e;
    a: user_ref_t;
    b: user_ref_t;
    side: side_e;
    qty: qty_t;
    price: price_t;
  end;

  link_t: record
    cnt: link_cnt_t;
    ent: array [link_idx_t] of msg_t;
  end;

  entry_t: record
    valid: boolean;
    user_ref: user_ref_t;
    state: state_e;
    side: side_e;
    price: price_t;
    open_qty: qty_t;
    notional: notional_t;
    replacing: boolean;
    orig: ref_t;
  end;

  book_t: record
    live: boolean;
    side: side_e;
    price: price_t;
    qty: qty_t;
  end;

var
  -- gate
  entry: array [slot_t] of entry_t;
  long_room: room_t;
  short_room: room_t;
  position: pos_t;
  credit_room: credit_t;
  executed: credit_t;
  last_ref: ref_t;

  -- session links, in order each way
  to_exchange: link_t;
  to_gate: link_t;

  -- exchange
  book: array [user_ref_t] of book_t;
  true_position: pos_t;
  true_executed: credit_t;

-- helpers

function slot_of(r: user_ref_t): slot_t;
begin
  return r % NUM_SLOT;
end;

function holds(r: user_ref_t): boolean;
begin
  return entry[slot_of(r)].valid & entry[slot_of(r)].user_ref = r;
end;

procedure push(var link: link_t; m: msg_t);
begin
  assert link.cnt < LINK_DEPTH "link overflow";
  link.ent[link.cnt] := m;
  link.cnt := link.cnt + 1;
end;

procedure pop(var link: link_t);
begin
  for i: link_idx_t do
    if i + 1 < link.cnt then link.ent[i] := link.ent[i + 1]; end;
  end;
  link.cnt := link.cnt - 1;
  undefine link.ent[link.cnt];
end;

procedure respond(kind: kind_e; a: user_ref_t; b: user_ref_t; qty: qty_t);
var m: msg_t;
begin
  undefine m;
  m.kind := kind;
  m.a := a;
  m.qty := qty;
  if kind = REPLACED then m.b := b; end;
  push(to_gate, m);
end;

procedure send(kind: kind_e; a: user_ref_t; b: user_ref_t; side: side_e; qty: qty_t; price: price_t);
var m: msg_t;
begin
  undefine m;
  m.kind := kind;
  m.a := a;
  m.qty := qty;
  if kind != CANCEL then
    m.side := side;
    m.price := price;
  end;
  if kind = REPLACE then m.b := b; end;
  push(to_exchange, m);
end;

procedure book_open(r: user_ref_t; side: side_e; price: price_t; qty: qty_t);
begin
  book[r].live := true;
  book[r].side := side;
  book[r].price := price;
  book[r].qty := qty;
end;

-- the exchange takes qty off a live order, which ends at 0
procedure book_reduce(r: user_ref_t; qty: qty_t);
begin
  book[r].qty := book[r].qty - qty;
  if book[r].qty = 0 then
    undefine book[r];
    book[r].live := false;
  end;
end;

-- reservations

procedure reserve(side: side_e; qty: qty_t; notional: notional_t);
begin
  if side = BUY then long_room := long_room - qty; else short_room := short_room - qty; end;
  credit_room := credit_room - notional;
  assert long_room >= 0 & short_room >= 0 "passed order takes a room below zero";
  assert credit_room >= 0 "passed order takes the credit room below zero";
end;

procedure release(side: side_e; qty: qty_t; notional: notional_t);
begin
  if side = BUY then long_room := long_room + qty; else short_room := short_room + qty; end;
  credit_room := credit_room + notional;
end;

procedure free_slot(s: slot_t);
begin
  assert entry[s].open_qty = 0 & entry[s].notional = 0 "slot freed with a reservation";
  undefine entry[s];
  entry[s].valid := false;
end;

-- first failing check, as in the decision table; true when the order passes
function room_of(side: side_e): room_t;
begin
  if side = BUY then return long_room; else return short_room; end;
end;

function order_passes(new_ref: user_ref_t; side: side_e; qty: qty_t; price: price_t): boolean;
begin
  if new_ref <= last_ref then return false; end;
  if entry[slot_of(new_ref)].valid then return false; end;
  if qty = 0 then return false; end;
  if qty > room_of(side) then return false; end;
  if qty * price > credit_room then return false; end;
  return true;
end;

procedure enter_entry(r: user_ref_t; side: side_e; qty: qty_t; price: price_t; orig: ref_t);
var s: slot_t;
begin
  s := slot_of(r);
  entry[s].valid := true;
  entry[s].user_ref := r;
  entry[s].state := PENDING;
  entry[s].side := side;
  entry[s].price := price;
  entry[s].open_qty := qty;
  entry[s].notional := qty * price;
  entry[s].replacing := false;
  entry[s].orig := orig;
  reserve(side, qty, qty * price);
  last_ref := r;
end;

-- exposure the exchange can still reach on a side: its position, every live order and every
-- order still on its way to it, each as if filled
function reach(side: side_e): room_t;
var total: room_t;
begin
  total := 0;
  for r: user_ref_t do
    if book[r].live & book[r].side = side then total := total + book[r].qty; end;
  end;
  for i: link_idx_t do
    if i < to_exchange.cnt & to_exchange.ent[i].kind != CANCEL then
      if to_exchange.ent[i].side = side then total := total + to_exchange.ent[i].qty; end;
    end;
  end;
  return total;
end;

function reach_notional(): credit_t;
var total: credit_t;
begin
  total := true_executed;
  for r: user_ref_t do
    if book[r].live then total := total + book[r].qty * book[r].price; end;
  end;
  for i: link_idx_t do
    if i < to_exchange.cnt & to_exchange.ent[i].kind != CANCEL then
      total := total + to_exchange.ent[i].qty * to_exchange.ent[i].price;
    end;
  end;
  return total;
end;

function reserved(side: side_e): room_t;
var total: room_t;
begin
  total := 0;
  for s: slot_t do
    if entry[s].valid & entry[s].side = side then total := total + entry[s].open_qty; end;
  end;
  return total;
end;

function reserved_notional(): credit_t;
var total: credit_t;
begin
  total := 0;
  for s: slot_t do
    if entry[s].valid then total := total + entry[s].notional; end;
  end;
  return total;
end;

function quiet(): boolean;
begin
  if to_exchange.cnt != 0 | to_gate.cnt != 0 then return false; end;
  for r: user_ref_t do
    if book[r].live then return false; end;
  end;
  return true;
end;

-- host: every message is decided by the gate as it is sent

-- the host numbers its orders in turn; a stale or skipped UserRefNum is not modelled
ruleset side: side_e; qty: qty_t; price: price_t do
  rule "enter order"
    to_exchange.cnt < LINK_DEPTH & last_ref < NUM_REF
  ==>
  var r: user_ref_t;
  begin
    r := last_ref + 1;
    if order_passes(r, side, qty, price) then
      enter_entry(r, side, qty, price, 0);
      send(ENTER, r, r, side, qty, price);
    end;
  end;
endruleset;

ruleset o: user_ref_t; qty: qty_t; price: price_t do
  rule "replace order"
    to_exchange.cnt < LINK_DEPTH & last_ref < NUM_REF
  ==>
  var side: side_e; os: slot_t; r: user_ref_t;
  begin
    r := last_ref + 1;
    os := slot_of(o);
    -- SLOT comes before UNKNOWN, so a busy new slot rejects first
    if !entry[slot_of(r)].valid & holds(o) then
      if !entry[os].replacing then
        side := entry[os].side;
        if order_passes(r, side, qty, price) then
          enter_entry(r, side, qty, price, o);
          entry[os].replacing := true;
          send(REPLACE, o, r, side, qty, price);
        end;
      end;
    end;
  end;
endruleset;

ruleset r: user_ref_t; left: qty_t do
  rule "cancel order"
    to_exchange.cnt < LINK_DEPTH
  ==>
  begin
    send(CANCEL, r, r, BUY, left, 1);
  end;
endruleset;

-- exchange: takes the host's messages in order and answers in order

ruleset accepted: qty_t do
  rule "exchange takes enter"
    to_exchange.cnt > 0 & to_exchange.ent[0].kind = ENTER & to_gate.cnt < LINK_DEPTH
    & accepted <= to_exchange.ent[0].qty
  ==>
  var m: msg_t;
  begin
    m := to_exchange.ent[0];
    pop(to_exchange);
    assert !book[m.a].live "exchange sees a live UserRefNum again";
    if accepted = 0 then
      respond(REJECTED, m.a, m.a, 0);
    else
      book_open(m.a, m.side, m.price, accepted);
      respond(ACCEPTED, m.a, m.a, accepted);
    end;
  end;
endruleset;

-- a replacement of a live original may still be refused, and one of a dead original always is
ruleset open_qty: qty_t; refuse: boolean do
  rule "exchange takes replace"
    to_exchange.cnt > 0 & to_exchange.ent[0].kind = REPLACE & to_gate.cnt < LINK_DEPTH
    & open_qty <= to_exchange.ent[0].qty
  ==>
  var m: msg_t;
  begin
    m := to_exchange.ent[0];
    pop(to_exchange);
    assert !book[m.b].live "exchange sees a live UserRefNum again";
    if refuse | !book[m.a].live then
      respond(REJECTED, m.b, m.b, 0);
    else
      undefine book[m.a];
      book[m.a].live := false;
      if open_qty > 0 then
        book_open(m.b, m.side, m.price, open_qty);
      end;
      respond(REPLACED, m.a, m.b, open_qty);
    end;
  end;
endruleset;

rule "exchange takes cancel"
  to_exchange.cnt > 0 & to_exchange.ent[0].kind = CANCEL & to_gate.cnt < LINK_DEPTH
==>
var m: msg_t; d: qty_t;
begin
  m := to_exchange.ent[0];
  pop(to_exchange);
  if book[m.a].live & book[m.a].qty > m.qty then
    d := book[m.a].qty - m.qty;
    book_reduce(m.a, d);
    respond(CANCELED, m.a, m.a, d);
  end;
end;

ruleset r: user_ref_t; qty: qty_t do
  rule "exchange fills"
    book[r].live & qty > 0 & qty <= book[r].qty & to_gate.cnt < LINK_DEPTH
  ==>
  begin
    if book[r].side = BUY then
      true_position := true_position + qty;
    else
      true_position := true_position - qty;
    end;
    true_executed := true_executed + qty * book[r].price;
    book_reduce(r, qty);
    respond(EXECUTED, r, r, qty);
  end;

  rule "exchange cancels"
    book[r].live & qty > 0 & qty <= book[r].qty & to_gate.cnt < LINK_DEPTH
  ==>
  begin
    book_reduce(r, qty);
    respond(CANCELED, r, r, qty);
  end;
endruleset;

-- gate: responses in order, each to the state that expects it

rule "gate takes response"
  to_gate.cnt > 0
==>
var m: msg_t; s: slot_t; n: slot_t; o: slot_t; d: qty_t; keep: qty_t;
begin
  m := to_gate.ent[0];
  pop(to_gate);
  s := slot_of(m.a);
  if !holds(m.a) then error "response for no order in the table"; end;
  switch m.kind
  case ACCEPTED:
    if entry[s].state != PENDING then error "accepted for an order that is not pending"; end;
    if m.qty > entry[s].open_qty then error "accepted above the open quantity"; end;
    d := entry[s].open_qty - m.qty;
    release(entry[s].side, d, d * entry[s].price);
    entry[s].open_qty := m.qty;
    entry[s].notional := entry[s].notional - d * entry[s].price;
    entry[s].state := OPEN;
  case REPLACED:
    n := slot_of(m.b);
    if !entry[s].replacing then error "replaced for an original not being replaced"; end;
    if !holds(m.b) then error "replaced for no new order in the table"; end;
    if entry[n].state != PENDING | entry[n].orig != m.a then
      error "replaced for a new order that does not replace this original";
    end;
    if entry[s].state != OPEN then error "replaced for an original not open"; end;
    release(entry[s].side, entry[s].open_qty, entry[s].notional);
    entry[s].open_qty := 0;
    entry[s].notional := 0;
    free_slot(s);
    keep := m.qty;
    if keep > entry[n].open_qty then keep := entry[n].open_qty; end;
    d := entry[n].open_qty - keep;
    release(entry[n].side, d, d * entry[n].price);
    entry[n].open_qty := keep;
    entry[n].notional := entry[n].notional - d * entry[n].price;
    entry[n].state := OPEN;
    entry[n].orig := 0;
    if keep = 0 then free_slot(n); end;
  case CANCELED:
    if entry[s].state != OPEN then error "canceled for an order not open"; end;
    if m.qty > entry[s].open_qty then error "canceled above the open quantity"; end;
    release(entry[s].side, m.qty, m.qty * entry[s].price);
    entry[s].open_qty := entry[s].open_qty - m.qty;
    entry[s].notional := entry[s].notional - m.qty * entry[s].price;
    if entry[s].open_qty = 0 then free_slot(s); end;
  case EXECUTED:
    if entry[s].state != OPEN then error "executed for an order not open"; end;
    if m.qty > entry[s].open_qty then error "executed above the open quantity"; end;
    -- the notional stays charged to the credit as executed
    executed := executed + m.qty * entry[s].price;
    if entry[s].side = BUY then
      position := position + m.qty;
      short_room := short_room + m.qty;
    else
      position := position - m.qty;
      long_room := long_room + m.qty;
    end;
    entry[s].open_qty := entry[s].open_qty - m.qty;
    entry[s].notional := entry[s].notional - m.qty * entry[s].price;
    if entry[s].open_qty = 0 then free_slot(s); end;
  case REJECTED:
    if entry[s].state != PENDING then error "rejected for an order that is not pending"; end;
    release(entry[s].side, entry[s].open_qty, entry[s].notional);
    entry[s].open_qty := 0;
    entry[s].notional := 0;
    if entry[s].orig != 0 then
      o := slot_of(entry[s].orig);
      if holds(entry[s].orig) then
        if !entry[o].replacing then error "rejected replacement of an original not marked"; end;
        entry[o].replacing := false;
      end;
    end;
    free_slot(s);
  else
    error "unknown response";
  endswitch;
end;

-- end of the trading day: once nothing is open or in flight, every reservation must have been
-- released, and the next day starts with the same limits
rule "new day"
  quiet() & last_ref = NUM_REF
==>
begin
  for s: slot_t do
    assert !entry[s].valid "slot still valid after every order ended";
  end;
  assert position = true_position "position differs from the exchange's";
  assert long_room = MAX_LONG - position "long room not released";
  assert short_room = MAX_SHORT + position "short room not released";
  assert credit_room = CREDIT_LIMIT - true_executed "credit not released";
  assert executed = true_executed "executions differ from the exchange's";
  last_ref := 0;
  executed := 0;
  long_room := MAX_LONG;
  short_room := MAX_SHORT;
  position := 0;
  credit_room := CREDIT_LIMIT;
  true_position := 0;
  true_executed := 0;
end;

startstate
begin
  for s: slot_t do
    undefine entry[s];
    entry[s].valid := false;
  end;
  long_room := MAX_LONG;
  short_room := MAX_SHORT;
  position := 0;
  credit_room := CREDIT_LIMIT;
  executed := 0;
  last_ref := 0;
  undefine to_exchange;
  to_exchange.cnt := 0;
  undefine to_gate;
  to_gate.cnt := 0;
  for r: user_ref_t do
    undefine book[r];
    book[r].live := false;
  end;
  true_position := 0;
  true_executed := 0;
end;

-- the rooms are the limits less the position and what the table reserves
invariant "rooms equal the table"
  long_room = MAX_LONG - position - reserved(BUY)
  & short_room = MAX_SHORT + position - reserved(SELL)
  & credit_room = CREDIT_LIMIT - reserved_notional() - executed;

invariant "reserved long exposure covers what the exchange can fill"
  true_position + reach(BUY) <= position + reserved(BUY);

invariant "reserved short exposure covers what the exchange can fill"
  reach(SELL) - true_position <= reserved(SELL) - position;

invariant "reserved credit covers what the exchange can fill"
  reach_notional() <= CREDIT_LIMIT - credit_room;

invariant "exchange exposure within the limits"
  true_position + reach(BUY) <= MAX_LONG & reach(SELL) - true_position <= MAX_SHORT
  & reach_notional() <= CREDIT_LIMIT;
