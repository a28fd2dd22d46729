-- Mineola-GTD expiry requests between the emitter and the book

const
  HANDLES: 2;
  GENS: 2;
  TAGS: 2;
  PREFETCH: 2;
  EVENTS: 2;

type
  handle_t: scalarset(HANDLES);
  gen_t: 0..GENS-1;
  tag_t: 0..TAGS-1;
  pf_count_t: 0..PREFETCH;
  pf_index_t: 0..PREFETCH-1;
  ev_count_t: 0..EVENTS;
  ev_index_t: 0..EVENTS-1;

  state_t: enum { NODE_FREE, NODE_LINKED, NODE_POPPED };
  mode_t: enum { RUN, FAULT, SNAP };
  evt_t: enum { EV_INSERT, EV_CANCEL, EV_AMEND, EV_SNAP_BEGIN, EV_SNAP_ORDER, EV_SNAP_END };

  -- CANCELLED: a cancel or fill took the order after its request was sent
  -- GONE: an insert on the handle showed that the book accepted it
  mark_t: enum { MARK_NONE, MARK_CANCELLED, MARK_AMENDED, MARK_GONE, MARK_ABANDONED };

  order_t: record
    handle: handle_t;
    gen: gen_t;
  end;

  node_t: record
    state: state_t;
    gen: gen_t;
    due: boolean;
    by_reply: boolean;
  end;

  entry_t: record
    valid: boolean;
    order: order_t;
    mark: mark_t;
    on_wire: boolean;
  end;

  reply_t: record
    valid: boolean;
    order: order_t;
    accept: boolean;
  end;

  event_t: record
    code: evt_t;
    order: order_t;
  end;

var
  -- block
  mode: mode_t;
  node: array [handle_t] of node_t;
  pf_len: pf_count_t;
  prefetch: array [pf_index_t] of order_t;
  window: array [tag_t] of entry_t;
  next_tag: tag_t;

  -- book
  rests: array [handle_t] of boolean;
  book_gen: array [handle_t] of gen_t;
  snapping: boolean;
  snap_done: array [handle_t] of boolean;

  -- channels
  ev_len: ev_count_t;
  events: array [ev_index_t] of event_t;
  reply: array [tag_t] of reply_t;

-- helpers

function Same(a: order_t; b: order_t): boolean;
begin
  return a.handle = b.handle & a.gen = b.gen;
end;

function NodeOrder(h: handle_t): order_t;
var o: order_t;
begin
  o.handle := h;
  o.gen := node[h].gen;
  return o;
end;

function InPrefetch(o: order_t): boolean;
begin
  return exists i: pf_index_t do i < pf_len & Same(prefetch[i], o) end;
end;

function SentWith(o: order_t; m: mark_t): boolean;
begin
  return exists t: tag_t do
    window[t].valid & window[t].mark = m & Same(window[t].order, o)
  end;
end;

function EventInFlight(c: evt_t; o: order_t): boolean;
begin
  return exists i: ev_index_t do
    i < ev_len & events[i].code = c & Same(events[i].order, o)
  end;
end;

function EventFor(h: handle_t): boolean;
begin
  return exists i: ev_index_t do
    i < ev_len &
    (events[i].code = EV_SNAP_BEGIN | events[i].code = EV_SNAP_END |
     events[i].order.handle = h)
  end;
end;

function SentFor(h: handle_t): boolean;
var o: order_t;
begin
  o := NodeOrder(h);
  return SentWith(o, MARK_NONE) | SentWith(o, MARK_AMENDED);
end;

-- The book must never hand out a generation that a request, reply or
-- event still carries. The interface guarantees it with 8-bit generations
-- and a bounded reply latency, and here it is an assumption.
function GenInUse(o: order_t): boolean;
begin
  return InPrefetch(o) |
         (exists t: tag_t do
            (window[t].valid & Same(window[t].order, o)) |
            (reply[t].valid & Same(reply[t].order, o))
          end) |
         (exists i: ev_index_t do i < ev_len & Same(events[i].order, o) end);
end;

-- A claim is what will request the order or keep it on a list.
function Claims(h: handle_t): 0..PREFETCH+TAGS+1;
var k: 0..PREFETCH+TAGS+1;
    o: order_t;
begin
  o := NodeOrder(h);
  k := 0;
  if node[h].state = NODE_LINKED then
    k := k + 1;
  end;
  for i: pf_index_t do
    if i < pf_len & Same(prefetch[i], o) then
      k := k + 1;
    end;
  end;
  for t: tag_t do
    if window[t].valid & window[t].mark = MARK_NONE & Same(window[t].order, o) then
      k := k + 1;
    end;
  end;
  return k;
end;

procedure Send(c: evt_t; h: handle_t; g: gen_t);
begin
  assert ev_len < EVENTS "event channel overflow";
  events[ev_len].code := c;
  events[ev_len].order.handle := h;
  events[ev_len].order.gen := g;
  ev_len := ev_len + 1;
end;

procedure DropPrefetch(o: order_t);
var k: pf_count_t;
begin
  k := 0;
  for i: pf_index_t do
    if i < pf_len & !Same(prefetch[i], o) then
      prefetch[k] := prefetch[i];
      k := k + 1;
    end;
  end;
  for i: pf_index_t do
    if i >= k then
      clear prefetch[i];
    end;
  end;
  pf_len := k;
end;

procedure MarkSent(o: order_t; old_mark: mark_t; new_mark: mark_t);
begin
  for t: tag_t do
    if window[t].valid & window[t].mark = old_mark & Same(window[t].order, o) then
      window[t].mark := new_mark;
    end;
  end;
end;

procedure Link(h: handle_t; g: gen_t; due: boolean);
begin
  node[h].state := NODE_LINKED;
  node[h].gen := g;
  node[h].due := due;
  node[h].by_reply := false;
end;

procedure Free(h: handle_t; by_reply: boolean);
begin
  node[h].state := NODE_FREE;
  node[h].due := false;
  node[h].by_reply := by_reply;
end;

-- The book deleted the order behind the block's back: a cancel, a fill,
-- or an accept of an amended request. Whatever holds the order lets go.
procedure Withdraw(o: order_t; by_reply: boolean);
var h: handle_t;
begin
  h := o.handle;
  if node[h].gen != o.gen then
    return;
  end;
  if node[h].state = NODE_LINKED then
    Free(h, by_reply);
  elsif InPrefetch(o) then
    DropPrefetch(o);
    Free(h, by_reply);
  elsif SentWith(o, MARK_NONE) then
    MarkSent(o, MARK_NONE, MARK_CANCELLED);
    Free(h, by_reply);
  end;
end;

-- reply handling

procedure TakeReply(t: tag_t);
var r: reply_t;
    e: entry_t;
    h: handle_t;
begin
  r := reply[t];
  e := window[t];
  clear reply[t];
  assert e.valid & !e.on_wire "reply for a tag that is not outstanding";
  clear window[t];
  if e.mark = MARK_ABANDONED then
    return;
  end;
  assert Same(e.order, r.order) "reply does not match its entry";
  if mode != RUN then
    return;
  end;
  h := r.order.handle;

  switch e.mark
  case MARK_NONE:
    assert node[h].state = NODE_POPPED & node[h].gen = r.order.gen
      "reply for an order the emitter does not hold";
    Free(h, true);
  case MARK_CANCELLED:
    assert !r.accept "accept after the book cancelled";
  case MARK_AMENDED:
    if r.accept then
      Withdraw(r.order, true);
    end;
  else
  end;
end;

-- event handling

procedure TakeEvent(due: boolean);
var ev: event_t;
    o: order_t;
    old: order_t;
    h: handle_t;
    live: boolean;
begin
  ev := events[0];
  for i: ev_index_t do
    if i + 1 < ev_len then
      events[i] := events[i + 1];
    end;
  end;
  ev_len := ev_len - 1;
  clear events[ev_len];
  o := ev.order;
  h := o.handle;
  old := NodeOrder(h);

  if mode = FAULT & ev.code != EV_SNAP_BEGIN then
    return;
  end;

  switch ev.code
  case EV_INSERT:
    -- A request sent for the old order means the book accepted it and
    -- reused the handle before the reply came.
    if SentFor(h) then
      DropPrefetch(old);
      MarkSent(old, MARK_NONE, MARK_GONE);
      MarkSent(old, MARK_AMENDED, MARK_GONE);
    else
      assert node[h].state != NODE_LINKED & !InPrefetch(old)
        "insert on a live handle";
    end;
    Link(h, o.gen, due);

  case EV_CANCEL:
    live := node[h].gen = o.gen &
            (node[h].state = NODE_LINKED | InPrefetch(o) | SentWith(o, MARK_NONE));
    if live then
      Withdraw(o, false);
    else
      assert node[h].state = NODE_FREE & node[h].gen = o.gen & node[h].by_reply
        "unexpected cancel";
    end;

  case EV_AMEND:
    if node[h].gen = o.gen & node[h].state = NODE_LINKED then
      Link(h, o.gen, due);
    elsif node[h].gen = o.gen & InPrefetch(o) then
      DropPrefetch(o);
      Link(h, o.gen, due);
    elsif node[h].gen = o.gen & SentWith(o, MARK_NONE) then
      MarkSent(o, MARK_NONE, MARK_AMENDED);
      Link(h, o.gen, due);
    else
      assert node[h].state = NODE_FREE & node[h].gen = o.gen & node[h].by_reply
        "unexpected amend";
    end;

  case EV_SNAP_BEGIN:
    assert mode = FAULT "snapshot without a fault";
    mode := SNAP;
    pf_len := 0;
    clear prefetch;
    for t: tag_t do
      if window[t].valid then
        window[t].mark := MARK_ABANDONED;
      end;
    end;

  case EV_SNAP_ORDER:
    assert mode = SNAP "snapshot record outside a snapshot";
    Link(h, o.gen, due);

  case EV_SNAP_END:
    assert mode = SNAP "snapshot end outside a snapshot";
    mode := RUN;
  end;
end;

startstate "reset"
begin
  mode := RUN;
  for h: handle_t do
    node[h].state := NODE_FREE;
    node[h].gen := 0;
    node[h].due := false;
    node[h].by_reply := false;
    rests[h] := false;
    book_gen[h] := 0;
    snap_done[h] := false;
  end;
  pf_len := 0;
  clear prefetch;
  clear window;
  next_tag := 0;
  snapping := false;
  ev_len := 0;
  clear events;
  clear reply;
end;

-- book

ruleset h: handle_t do
  rule "book inserts"
    !snapping & ev_len < EVENTS & !rests[h]
  ==>
  var o: order_t;
  begin
    o.handle := h;
    o.gen := (book_gen[h] + 1) % GENS;
    if !GenInUse(o) then
      rests[h] := true;
      book_gen[h] := o.gen;
      Send(EV_INSERT, h, o.gen);
    end;
  end;

  -- a fill takes the same path through the block
  rule "book cancels"
    !snapping & ev_len < EVENTS & rests[h]
  ==>
  begin
    rests[h] := false;
    Send(EV_CANCEL, h, book_gen[h]);
  end;

  rule "book amends"
    !snapping & ev_len < EVENTS & rests[h]
  ==>
  begin
    Send(EV_AMEND, h, book_gen[h]);
  end;

  rule "book sends a snapshot record"
    snapping & ev_len < EVENTS & rests[h] & !snap_done[h]
  ==>
  begin
    snap_done[h] := true;
    Send(EV_SNAP_ORDER, h, book_gen[h]);
  end;
end;

ruleset t: tag_t do
  rule "book answers"
    window[t].valid & window[t].on_wire
  ==>
  var o: order_t;
  begin
    o := window[t].order;
    assert !reply[t].valid "two replies on one tag";
    reply[t].valid := true;
    reply[t].order := o;
    reply[t].accept := rests[o.handle] & book_gen[o.handle] = o.gen;
    if reply[t].accept then
      rests[o.handle] := false;
    end;
    window[t].on_wire := false;
  end;
end;

rule "book starts a snapshot"
  mode = FAULT & !snapping & ev_len < EVENTS &
  forall t: tag_t do !(window[t].valid & window[t].on_wire) end
==>
begin
  snapping := true;
  clear snap_done;
  ev_len := ev_len + 1;
  events[ev_len - 1].code := EV_SNAP_BEGIN;
  clear events[ev_len - 1].order;
end;

rule "book ends the snapshot"
  snapping & ev_len < EVENTS & forall h: handle_t do snap_done[h] | !rests[h] end
==>
begin
  snapping := false;
  clear snap_done;
  ev_len := ev_len + 1;
  events[ev_len - 1].code := EV_SNAP_END;
  clear events[ev_len - 1].order;
end;

-- block

ruleset h: handle_t do
  rule "list falls due"
    node[h].state = NODE_LINKED & !node[h].due
  ==>
  begin
    node[h].due := true;
  end;

  rule "pop"
    mode = RUN & node[h].state = NODE_LINKED & node[h].due & pf_len < PREFETCH
  ==>
  begin
    node[h].state := NODE_POPPED;
    node[h].due := false;
    prefetch[pf_len].handle := h;
    prefetch[pf_len].gen := node[h].gen;
    pf_len := pf_len + 1;
  end;
end;

rule "send"
  mode = RUN & pf_len > 0 & !window[next_tag].valid
==>
var o: order_t;
begin
  o := prefetch[0];
  -- A request can go out for an order that the book no longer rests only
  -- inside the race window: a cancel or fill of it is still on its way,
  -- or the book accepted an earlier request for it after an amend.
  assert (rests[o.handle] & book_gen[o.handle] = o.gen) |
         EventInFlight(EV_CANCEL, o) |
         SentWith(o, MARK_AMENDED)
    "stale request outside the race window";
  window[next_tag].valid := true;
  window[next_tag].order := o;
  window[next_tag].mark := MARK_NONE;
  window[next_tag].on_wire := true;
  next_tag := (next_tag + 1) % TAGS;
  DropPrefetch(o);
end;

ruleset t: tag_t do
  rule "reply"
    reply[t].valid
  ==>
  begin
    TakeReply(t);
  end;

  -- A reply and an event in one cycle: the reply is applied first, so an
  -- event for the entry it closes finds the order no longer live.
  ruleset due: boolean do
    rule "reply and event together"
      reply[t].valid & ev_len > 0
    ==>
    begin
      TakeReply(t);
      TakeEvent(due);
    end;
  end;
end;

ruleset due: boolean do
  rule "event"
    ev_len > 0
  ==>
  begin
    TakeEvent(due);
  end;
end;

rule "fault"
  mode = RUN
==>
begin
  mode := FAULT;
  for h: handle_t do
    clear node[h];
    node[h].state := NODE_FREE;
  end;
end;

-- properties

invariant "one claim per order"
  forall h: handle_t do Claims(h) <= 1 end;

invariant "tags owned once"
  forall t: tag_t do !reply[t].valid | (window[t].valid & !window[t].on_wire) end;

-- With nothing in flight for a handle, the block holds exactly the order
-- that the book rests, and anything it still holds for an order the book
-- has deleted has a reply coming that releases it.
invariant "block agrees with the book"
  mode != RUN | snapping |
  forall h: handle_t do
    EventFor(h) |
    (rests[h] & node[h].gen = book_gen[h] & Claims(h) = 1) |
    (!rests[h] & (Claims(h) = 0 | SentFor(h)))
  end;

liveness "drain completes"
  mode = RUN & !snapping & ev_len = 0 & pf_len = 0 &
  forall t: tag_t do !window[t].valid & !reply[t].valid end &
  forall h: handle_t do !(node[h].state = NODE_LINKED & node[h].due) end;
