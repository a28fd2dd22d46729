-- Mineola-GTD expiry requests between the emitter and the book

const
  HANDLES: 2;
  GENS: 2;
  TAGS: 2;
  PREFETCH: 1;
  EVENTS: 2;

type
  handle_t: scalarset(HANDLES);
  gen_t: 0..GENS-1;
  -- With two tags the next tag is always the other one, so swapping the
  -- tags is a symmetry and they can form a scalarset. More tags would need
  -- an ordered type again.
  tag_t: scalarset(TAGS);
  pf_count_t: 0..PREFETCH;
  pf_index_t: 0..PREFETCH-1;
  ev_count_t: 0..EVENTS;
  ev_index_t: 0..EVENTS-1;

  state_t: enum { NODE_FREE, NODE_LINKED, NODE_POPPED };

  -- TIME orders sit on the wheel, DAY orders in the open or the closed
  -- list of the one bucket
  place_t: enum { ON_WHEEL, IN_BUCKET, IN_CLOSE_LIST };
  mode_t: enum { RUN, FAULT, SNAP };
  evt_t: enum { EV_INSERT, EV_CANCEL, EV_AMEND, EV_CLOSE, EV_ROLL,
                EV_SNAP_BEGIN, EV_SNAP_ORDER, EV_SNAP_END };
  mark_t: enum { MARK_NONE, MARK_KILLED, MARK_AMENDED, MARK_GONE };

  order_t: record
    handle: handle_t;
    gen: gen_t;
  end;

  node_t: record
    state: state_t;
    gen: gen_t;
    day: boolean;
    place: place_t;
    -- relinked by an AMEND whose request has since been accepted
    doomed: boolean;
  end;

  pf_entry_t: record
    order: order_t;
    doomed: boolean;
  end;

  -- amended: the book executed an AMEND of the order after its filing,
  -- so it may answer stale-reject. It is cleared once nothing reads it,
  -- at the reply or a kill, so that such states merge.
  -- unlink: accepted after an amend, tag busy until the UNLINK issues
  -- reused: an INSERT of the handle has issued that UNLINK itself
  -- doomed: second request of a refiled order whose first was accepted
  -- held: stale-reject waiting for the events ahead of it to settle
  entry_t: record
    valid: boolean;
    order: order_t;
    doomed: boolean;
    amended: boolean;
    mark: mark_t;
    on_wire: boolean;
    held: boolean;
    ahead: ev_count_t;
    unlink: boolean;
    reused: boolean;
  end;

  event_t: record
    code: evt_t;
    order: order_t;
    day: boolean;
    closed: boolean;
  end;

var
  -- block
  mode: mode_t;
  node: array [handle_t] of node_t;
  pf_len: pf_count_t;
  prefetch: array [pf_index_t] of pf_entry_t;
  window: array [tag_t] of entry_t;
  next_tag: tag_t;
  bucket_open: boolean;

  -- book
  rests: array [handle_t] of boolean;
  book_gen: array [handle_t] of gen_t;
  book_day: array [handle_t] of boolean;
  book_closed: array [handle_t] of boolean;
  book_open: boolean;
  snapping: boolean;
  snap_done: array [handle_t] of boolean;

  -- channel from the book's execution to the event's effect
  ev_len: ev_count_t;
  events: array [ev_index_t] of event_t;

-- helpers

function Same(a: order_t; b: order_t): boolean;
begin
  return a.handle = b.handle & a.gen = b.gen;
end;

function InPrefetch(h: handle_t; g: gen_t): boolean;
begin
  return exists i: pf_index_t do
    i < pf_len & prefetch[i].order.handle = h & prefetch[i].order.gen = g
  end;
end;

-- An open entry that no kill has marked still owns its order, also while
-- its stale-reject is held.
function LiveEntry(t: tag_t; h: handle_t; g: gen_t): boolean;
begin
  return window[t].valid & !window[t].unlink & window[t].mark = MARK_NONE &
         window[t].order.handle = h & window[t].order.gen = g;
end;

function InWindow(h: handle_t; g: gen_t): boolean;
begin
  return exists t: tag_t do LiveEntry(t, h, g) end;
end;

-- the liveness lookup of the list engine
function Live(h: handle_t; g: gen_t): boolean;
begin
  return node[h].gen = g &
         (node[h].state = NODE_LINKED |
          (node[h].state = NODE_POPPED & (InPrefetch(h, g) | InWindow(h, g))));
end;

-- An INSERT asks the emitter only about a POPPED node.
function LiveAnyGen(h: handle_t): boolean;
begin
  return node[h].state = NODE_LINKED |
         (node[h].state = NODE_POPPED &
          exists g: gen_t do InPrefetch(h, g) | InWindow(h, g) end);
end;

function EventFor(h: handle_t): boolean;
begin
  return exists i: ev_index_t do
    i < ev_len &
    (events[i].code = EV_SNAP_BEGIN | events[i].code = EV_SNAP_END |
     events[i].code = EV_CLOSE | events[i].code = EV_ROLL |
     events[i].order.handle = h)
  end;
end;

function EventOn(c: evt_t; h: handle_t; g: gen_t): boolean;
begin
  return exists i: ev_index_t do
    i < ev_len & events[i].code = c &
    events[i].order.handle = h & events[i].order.gen = g
  end;
end;

-- Two events are in flight at once only for one handle, and nothing
-- follows a CLOSE or ROLL until it has taken effect. This keeps the state
-- count within the run time.
function SessionInFlight(): boolean;
begin
  return exists i: ev_index_t do
    i < ev_len & (events[i].code = EV_CLOSE | events[i].code = EV_ROLL)
  end;
end;

function MaySend(h: handle_t): boolean;
begin
  return ev_len = 0 |
         (ev_len < EVENTS & !SessionInFlight() & events[0].order.handle = h);
end;

-- a reply will still arrive for the handle's order
function ReplyDue(h: handle_t): boolean;
begin
  return exists t: tag_t do
    window[t].valid & window[t].order.handle = h & (window[t].on_wire | window[t].held)
  end;
end;

-- The book never hands out a generation that a request, reply or event
-- still carries. The interface states it for 8-bit generations and the
-- reply latency, and here it is an assumption.
function GenInUse(h: handle_t; g: gen_t): boolean;
begin
  return (node[h].state != NODE_FREE & node[h].gen = g) |
         InPrefetch(h, g) |
         (exists t: tag_t do
            window[t].valid & window[t].order.handle = h & window[t].order.gen = g
          end) |
         (exists i: ev_index_t do
            i < ev_len & events[i].order.handle = h & events[i].order.gen = g
          end);
end;

-- Claims on the handle's current order: a linked node, a prefetch entry or
-- a live window entry.
function Claims(h: handle_t): 0..PREFETCH+TAGS+1;
var k: 0..PREFETCH+TAGS+1;
    g: gen_t;
begin
  g := node[h].gen;
  k := 0;
  if node[h].state = NODE_LINKED then
    k := k + 1;
  end;
  for i: pf_index_t do
    if i < pf_len & prefetch[i].order.handle = h & prefetch[i].order.gen = g then
      k := k + 1;
    end;
  end;
  for t: tag_t do
    if LiveEntry(t, h, g) then
      k := k + 1;
    end;
  end;
  return k;
end;

procedure Send(c: evt_t; h: handle_t; g: gen_t; d: boolean; cl: boolean);
begin
  assert ev_len < EVENTS "event channel overflow";
  events[ev_len].code := c;
  events[ev_len].order.handle := h;
  events[ev_len].order.gen := g;
  events[ev_len].day := d;
  events[ev_len].closed := cl;
  ev_len := ev_len + 1;
end;

procedure SendPlain(c: evt_t);
begin
  assert ev_len < EVENTS "event channel overflow";
  clear events[ev_len];
  events[ev_len].code := c;
  ev_len := ev_len + 1;
end;

procedure DropPrefetch(h: handle_t; g: gen_t);
var k: pf_count_t;
begin
  k := 0;
  for i: pf_index_t do
    if i < pf_len & !(prefetch[i].order.handle = h & prefetch[i].order.gen = g) then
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

procedure Kill(h: handle_t; g: gen_t; m: mark_t);
begin
  for t: tag_t do
    if LiveEntry(t, h, g) then
      window[t].mark := m;
      if m = MARK_KILLED then
        window[t].amended := false;
      end;
    end;
  end;
end;

-- An INSERT that reuses the handle drops a second request still in the
-- prefetch queue and marks one in the window gone, so that its
-- stale-reject only closes the request.
procedure MarkGone(h: handle_t);
begin
  for g: gen_t do
    if exists i: pf_index_t do
         i < pf_len & prefetch[i].doomed &
         prefetch[i].order.handle = h & prefetch[i].order.gen = g
       end then
      DropPrefetch(h, g);
    end;
  end;
  for t: tag_t do
    if window[t].valid & window[t].doomed & window[t].mark = MARK_NONE &
       window[t].order.handle = h then
      window[t].mark := MARK_GONE;
      window[t].amended := false;
    end;
  end;
end;

procedure Free(h: handle_t);
begin
  clear node[h];
  node[h].state := NODE_FREE;
end;

-- A DAY order joins the closed list only from a snapshot record of an
-- order that was in the bucket at its CLOSE.
procedure Link(h: handle_t; o: order_t; day: boolean; closed: boolean);
begin
  node[h].state := NODE_LINKED;
  node[h].gen := o.gen;
  node[h].day := day;
  node[h].doomed := false;
  if !day then
    node[h].place := ON_WHEEL;
  elsif closed then
    node[h].place := IN_CLOSE_LIST;
  else
    node[h].place := IN_BUCKET;
  end;
end;

-- reply handling

procedure Close(t: tag_t);
var e: entry_t;
    h: handle_t;
begin
  e := window[t];
  h := e.order.handle;
  clear window[t];
  if e.mark = MARK_NONE & mode = RUN then
    assert node[h].state = NODE_POPPED & node[h].gen = e.order.gen
      "closing a request whose node the emitter does not hold";
    Free(h);
  end;
end;

procedure Accept(t: tag_t);
var h: handle_t;
begin
  h := window[t].order.handle;
  assert window[t].mark != MARK_KILLED "accept after the book cancelled";
  assert window[t].mark != MARK_GONE "accept after the book reused the handle";
  window[t].on_wire := false;
  window[t].amended := false;
  if window[t].mark = MARK_AMENDED & mode = RUN then
    window[t].unlink := true;
    if node[h].gen = window[t].order.gen & node[h].state != NODE_FREE then
      node[h].doomed := true;
    end;
    for i: pf_index_t do
      if i < pf_len & Same(prefetch[i].order, window[t].order) then
        prefetch[i].doomed := true;
      end;
    end;
  else
    Close(t);
  end;
end;

procedure StaleReject(t: tag_t);
begin
  window[t].on_wire := false;
  window[t].amended := false;
  if ev_len = 0 & !(exists u: tag_t do window[u].valid & window[u].held end) then
    Close(t);
  else
    window[t].held := true;
    window[t].ahead := ev_len;
  end;
end;

-- event handling

procedure Settle();
begin
  for t: tag_t do
    if window[t].valid & window[t].held & window[t].ahead > 0 then
      window[t].ahead := window[t].ahead - 1;
    end;
  end;
end;

procedure TakeEvent();
var ev: event_t;
    o: order_t;
    h: handle_t;
    g: gen_t;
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
  g := o.gen;

  switch ev.code
  case EV_INSERT:
    if mode = RUN then
      -- The front end found an entry waiting for its UNLINK and issued the
      -- INSERT behind an UNLINK of the old generation.
      for t: tag_t do
        if window[t].valid & window[t].unlink & !window[t].reused &
           window[t].order.handle = h then
          if node[h].state = NODE_LINKED & node[h].gen = window[t].order.gen then
            Free(h);
          end;
          window[t].reused := true;
        end;
      end;
      MarkGone(h);

      assert !(node[h].state = NODE_LINKED & exists t: tag_t do
                 window[t].valid & window[t].unlink & window[t].order.handle = h
               end)
        "INSERT meets a refiled order before its UNLINK";
      assert !LiveAnyGen(h) "INSERT rejected with HANDLE_LIVE";
      Link(h, o, ev.day, false);
    end;

  case EV_CANCEL:
    if mode = RUN then
      if node[h].gen = g & node[h].state = NODE_LINKED then
        Free(h);
      elsif node[h].gen = g & node[h].state = NODE_POPPED & InPrefetch(h, g) then
        DropPrefetch(h, g);
        Free(h);
      elsif node[h].gen = g & node[h].state = NODE_POPPED & InWindow(h, g) then
        Kill(h, g, MARK_KILLED);
        Free(h);
      else
        error "cancel of a resting order found stale";
      end;
    end;

  case EV_AMEND:
    if mode = RUN then
      -- The accept of an amended request takes the order first, so an
      -- AMEND behind it is stale even when it finds the refiled order.
      if Live(h, g) & !node[h].doomed then
        if node[h].state = NODE_POPPED then
          DropPrefetch(h, g);
          Kill(h, g, MARK_AMENDED);
        end;
        Link(h, o, ev.day, false);
      else
        assert !(rests[h] & book_gen[h] = g) "amend of a resting order found stale";
      end;
    end;

  case EV_CLOSE:
    assert bucket_open "CLOSE of a closed bucket";
    bucket_open := false;
    for n: handle_t do
      if node[n].state = NODE_LINKED & node[n].place = IN_BUCKET then
        node[n].place := IN_CLOSE_LIST;
      end;
    end;

  case EV_ROLL:
    assert !bucket_open "ROLL of an open bucket";
    bucket_open := true;

  case EV_SNAP_BEGIN:
    assert mode = FAULT "snapshot without a fault";
    assert forall t: tag_t do !window[t].on_wire end
      "snapshot with a request unanswered";
    mode := SNAP;
    pf_len := 0;
    clear prefetch;
    clear window;

  case EV_SNAP_ORDER:
    assert mode = SNAP "snapshot record outside a snapshot";
    Link(h, o, ev.day, ev.closed);

  case EV_SNAP_END:
    assert mode = SNAP "snapshot end outside a snapshot";
    mode := RUN;
  end;

  Settle();
end;

startstate "reset"
begin
  mode := RUN;
  for h: handle_t do
    Free(h);
    rests[h] := false;
    book_gen[h] := 0;
    book_day[h] := false;
    book_closed[h] := false;
    snap_done[h] := false;
  end;
  pf_len := 0;
  clear prefetch;
  clear window;
  assert TAGS = 2 "tags form a scalarset only at two";
  for t: tag_t do
    next_tag := t;
  end;
  bucket_open := true;
  book_open := true;
  snapping := false;
  ev_len := 0;
  clear events;
end;

-- book

ruleset h: handle_t; day: boolean do
  rule "book inserts"
    mode = RUN & !snapping & MaySend(h) & !rests[h] & (!day | book_open)
  ==>
  var g: gen_t;
  begin
    g := (book_gen[h] + 1) % GENS;
    if !GenInUse(h, g) then
      rests[h] := true;
      book_gen[h] := g;
      book_day[h] := day;
      book_closed[h] := false;
      Send(EV_INSERT, h, g, day, false);
    end;
  end;
end;

ruleset h: handle_t do
  -- a fill takes the same path through the block
  rule "book cancels"
    mode = RUN & !snapping & MaySend(h) & rests[h]
  ==>
  begin
    rests[h] := false;
    book_day[h] := false;
    book_closed[h] := false;
    Send(EV_CANCEL, h, book_gen[h], false, false);
  end;

  -- A DAY order is amended within its open bucket, a TIME order to
  -- another tick.
  rule "book amends"
    mode = RUN & !snapping & MaySend(h) & rests[h] & (!book_day[h] | (book_open & !book_closed[h]))
  ==>
  begin
    for t: tag_t do
      if window[t].valid & window[t].on_wire &
         window[t].order.handle = h & window[t].order.gen = book_gen[h] then
        window[t].amended := true;
      end;
    end;
    Send(EV_AMEND, h, book_gen[h], book_day[h], false);
  end;

  rule "book sends a snapshot record"
    snapping & ev_len < EVENTS & rests[h] & !snap_done[h]
  ==>
  begin
    snap_done[h] := true;
    Send(EV_SNAP_ORDER, h, book_gen[h], book_day[h], book_closed[h]);
  end;
end;

rule "book closes the bucket"
  !snapping & ev_len = 0 & book_open
==>
begin
  book_open := false;
  for h: handle_t do
    if rests[h] & book_day[h] then
      book_closed[h] := true;
    end;
  end;
  SendPlain(EV_CLOSE);
end;

rule "book rolls the bucket"
  !snapping & ev_len = 0 & !book_open
==>
begin
  book_open := true;
  SendPlain(EV_ROLL);
end;

-- A request is answered and its reply taken in one step, so the reply's
-- handshake comes after every event the book executed before it.
ruleset t: tag_t; verdict: boolean do
  rule "book answers"
    window[t].valid & window[t].on_wire
  ==>
  var o: order_t;
      resting: boolean;
  begin
    o := window[t].order;
    resting := rests[o.handle] & book_gen[o.handle] = o.gen;
    if verdict & resting then
      rests[o.handle] := false;
      book_day[o.handle] := false;
      book_closed[o.handle] := false;
      Accept(t);
    elsif !verdict & (!resting | window[t].amended) then
      StaleReject(t);
    end;
  end;
end;

rule "book starts a snapshot"
  mode = FAULT & !snapping & ev_len < EVENTS &
  forall t: tag_t do !window[t].on_wire end
==>
begin
  snapping := true;
  clear snap_done;
  SendPlain(EV_SNAP_BEGIN);
end;

rule "book ends the snapshot"
  snapping & ev_len < EVENTS & forall h: handle_t do snap_done[h] | !rests[h] end
==>
begin
  snapping := false;
  clear snap_done;
  SendPlain(EV_SNAP_END);
end;

-- block

-- A TIME order's list falls due at any time, a DAY order's once its CLOSE
-- has taken effect.
ruleset h: handle_t do
  rule "pop"
    mode = RUN & node[h].state = NODE_LINKED & node[h].place != IN_BUCKET & pf_len < PREFETCH
  ==>
  begin
    assert !node[h].day | book_closed[h] | !(rests[h] & book_gen[h] = node[h].gen)
      "DAY order requested before its CLOSE";
    node[h].state := NODE_POPPED;
    node[h].day := false;
    node[h].place := ON_WHEEL;
    prefetch[pf_len].order.handle := h;
    prefetch[pf_len].order.gen := node[h].gen;
    prefetch[pf_len].doomed := node[h].doomed;
    pf_len := pf_len + 1;
  end;
end;

-- TVALID rises, and the request is committed, once the next tag is free
-- and no window entry holds the same order.
rule "send"
  mode = RUN & pf_len > 0 & !window[next_tag].valid &
  !(exists t: tag_t do
      window[t].valid & Same(window[t].order, prefetch[0].order)
    end)
==>
var p: pf_entry_t;
    h: handle_t;
    tag: tag_t;
begin
  tag := next_tag;
  p := prefetch[0];
  h := p.order.handle;
  -- A request for an order that the book no longer rests leaves only in
  -- the race window or after an accept of the amended order.
  assert (rests[h] & book_gen[h] = p.order.gen) |
         EventOn(EV_CANCEL, h, p.order.gen) | EventOn(EV_AMEND, h, p.order.gen) |
         p.doomed
    "stale request outside the race window";
  assert node[h].state = NODE_POPPED & node[h].gen = p.order.gen
    "request for an order that the emitter does not hold";

  window[tag].valid := true;
  window[tag].order := p.order;
  window[tag].doomed := p.doomed;
  window[tag].amended := EventOn(EV_AMEND, h, p.order.gen);
  window[tag].mark := MARK_NONE;
  window[tag].on_wire := true;
  for t: tag_t do
    if t != tag then
      next_tag := t;
    end;
  end;
  DropPrefetch(h, p.order.gen);
end;

ruleset t: tag_t do
  rule "held stale-reject closes"
    window[t].valid & window[t].held & window[t].ahead = 0
  ==>
  begin
    Close(t);
  end;

  -- It removes a LINKED node with the right generation and never an
  -- emitter entry.
  rule "UNLINK after an accept"
    mode = RUN & window[t].valid & window[t].unlink
  ==>
  var h: handle_t;
  begin
    h := window[t].order.handle;
    if node[h].state = NODE_LINKED & node[h].gen = window[t].order.gen then
      Free(h);
    end;
    clear window[t];
  end;
end;

rule "event takes effect"
  ev_len > 0
==>
begin
  TakeEvent();
end;

-- The clearing pass of the rebuild wipes every node. The emitter's
-- entries stay until SNAP_BEGIN.
rule "fault"
  mode = RUN
==>
begin
  mode := FAULT;
  for h: handle_t do
    Free(h);
  end;
  -- Only a step in RUN reads the doomed marks.
  for i: pf_index_t do
    prefetch[i].doomed := false;
  end;
  for t: tag_t do
    window[t].unlink := false;
    window[t].doomed := false;
    if !window[t].on_wire & !window[t].held then
      clear window[t];
    end;
  end;
end;

-- properties

invariant "one claim per order"
  forall h: handle_t do Claims(h) <= 1 end;

invariant "a doomed order is gone from the book"
  forall h: handle_t do
    !(node[h].doomed & node[h].state != NODE_FREE) | !(rests[h] & book_gen[h] = node[h].gen)
  end;

-- With nothing in flight for a handle, the block holds exactly the order
-- that the book rests, and anything it still holds for an order the book
-- has deleted has a reply coming that releases it, or is doomed.
invariant "block agrees with the book"
  mode != RUN | snapping |
  forall h: handle_t do
    EventFor(h) |
    (rests[h] & node[h].state != NODE_FREE & node[h].gen = book_gen[h] & Claims(h) = 1 &
     (!book_day[h] | node[h].state != NODE_LINKED |
      (node[h].place = IN_CLOSE_LIST) = book_closed[h])) |
    (!rests[h] & (Claims(h) = 0 | ReplyDue(h) | node[h].doomed))
  end;

invariant "bucket agrees with the book"
  ev_len > 0 | bucket_open = book_open;

-- Two short goals rather than one full drain, because the liveness pass
-- of the verifier takes time with the distance to the goal.
liveness "requests answered"
  ev_len = 0 & forall t: tag_t do !window[t].valid end;

liveness "due orders requested"
  pf_len = 0 &
  forall h: handle_t do !(node[h].state = NODE_LINKED & node[h].place != IN_BUCKET) end;
