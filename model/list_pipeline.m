-- Mineola-GTD list pipeline, one rule per clock cycle

-- make model also runs this file with LISTS 2 and INFLIGHT 2, which is the
-- smallest size that has MOVE and a node moving between lists. Three ops in
-- flight on two lists do not finish in the run time.
const
  NODES: 3;
  LISTS: 1;
  STAGES: 6;
  INFLIGHT: 3;

type
  node_t: 0..NODES-1;
  pos_t: 0..NODES-1;

  -- NODES is the null pointer
  ptr_t: 0..NODES;
  list_t: 0..LISTS-1;
  count_t: 0..NODES;
  stage_t: 1..STAGES;

  -- an entry location is list + LISTS when the list's register holds it
  loc_t: 0..2*LISTS-1;

  state_t: enum { NODE_FREE, NODE_LINKED, NODE_POPPED };
  lop_t: enum { LOP_NOP, LOP_LINK, LOP_UNLINK, LOP_POP, LOP_MOVE, LOP_CHECKOUT, LOP_CHECKIN };

  info_t: record
    state: state_t;
    list: list_t;
  end;

  entry_t: record
    head: ptr_t;
    tail: ptr_t;
    count: count_t;
  end;

  op_t: record
    code: lop_t;
    node: node_t;
    list: list_t;
    dest: list_t;
    held: array [list_t] of boolean;

    -- node words of the op's node, then its entries
    next: ptr_t;
    prev: ptr_t;
    info: info_t;
    elist: list_t;
    ent: entry_t;
    ent2: entry_t;

    -- write set, formed at P5
    next_we: boolean;
    next_addr: ptr_t;
    next_data: ptr_t;
    prev_we: boolean;
    prev_addr: ptr_t;
    prev_data: ptr_t;
    info_we: boolean;
    info_addr: node_t;
    info_data: info_t;
    ent_we: boolean;
    ent_loc: loc_t;
    ent_data: entry_t;
    ent2_we: boolean;
    ent2_loc: loc_t;
    ent2_data: entry_t;
  end;

  seq_t: record
    len: count_t;
    item: array [pos_t] of node_t;
  end;

var
  ram_next: array [node_t] of ptr_t;
  ram_prev: array [node_t] of ptr_t;
  ram_info: array [node_t] of info_t;
  slot: array [list_t] of entry_t;
  reg: array [list_t] of entry_t;

  -- checked out as seen at P0, and as committed at P6
  held: array [list_t] of boolean;
  owned: array [list_t] of boolean;

  pipe: array [stage_t] of op_t;

  -- reference lists, updated in issue order as each op retires
  gold: array [list_t] of seq_t;
  gold_info: array [node_t] of info_t;

-- helpers

function Loc(o: op_t; l: list_t): loc_t;
begin
  if o.held[l] then
    return l + LISTS;
  end;
  return l;
end;

function LocList(x: loc_t): list_t;
begin
  if x >= LISTS then
    return x - LISTS;
  end;
  return x;
end;

function ReadEntry(x: loc_t): entry_t;
begin
  if x >= LISTS then
    return reg[x - LISTS];
  end;
  return slot[x];
end;

function ReadsNext(o: op_t): boolean;
begin
  return o.code = LOP_UNLINK | o.code = LOP_POP | o.code = LOP_MOVE;
end;

function ReadsPrev(o: op_t): boolean;
begin
  return o.code = LOP_UNLINK;
end;

function ReadsInfo(o: op_t): boolean;
begin
  return o.code = LOP_LINK | o.code = LOP_UNLINK;
end;

function ReadsEntry(o: op_t): boolean;
begin
  return o.code != LOP_NOP;
end;

function InFlight(): 0..STAGES;
var k: 0..STAGES;
begin
  k := 0;
  for s: stage_t do
    if pipe[s].code != LOP_NOP then
      k := k + 1;
    end;
  end;
  return k;
end;

-- forwarding

procedure ForwardNode(var o: op_t; w: op_t);
begin
  if ReadsNext(o) & w.next_we & w.next_addr = o.node then
    o.next := w.next_data;
  end;
  if ReadsPrev(o) & w.prev_we & w.prev_addr = o.node then
    o.prev := w.prev_data;
  end;
  if ReadsInfo(o) & w.info_we & w.info_addr = o.node then
    o.info := w.info_data;
  end;
end;

procedure ForwardEntry(var o: op_t; w: op_t);
begin
  if !ReadsEntry(o) then
    return;
  end;
  if w.ent_we & w.ent_loc = Loc(o, o.elist) then
    o.ent := w.ent_data;
  end;
  if w.ent2_we & w.ent2_loc = Loc(o, o.elist) then
    o.ent := w.ent2_data;
  end;
  if o.code = LOP_MOVE then
    if w.ent_we & w.ent_loc = Loc(o, o.dest) then
      o.ent2 := w.ent_data;
    end;
    if w.ent2_we & w.ent2_loc = Loc(o, o.dest) then
      o.ent2 := w.ent2_data;
    end;
  end;
end;

-- After the entry is read, a forwarded info word can move an UNLINK's
-- node onto another list. The writer always wrote that list's entry, so
-- we take the entry from it.
procedure ForwardLate(var o: op_t; w: op_t);
var moved: boolean;
begin
  moved := o.code = LOP_UNLINK & w.info_we & w.info_addr = o.node &
           w.info_data.state = NODE_LINKED &
           (o.info.state != NODE_LINKED | o.info.list != w.info_data.list);
  ForwardNode(o, w);
  if moved then
    o.elist := w.info_data.list;
    if w.ent_we & LocList(w.ent_loc) = o.elist then
      o.ent := w.ent_data;
    elsif w.ent2_we & LocList(w.ent2_loc) = o.elist then
      o.ent := w.ent2_data;
    else
      error "list change without an entry write";
    end;
  end;
  ForwardEntry(o, w);
end;

-- P1 and P3 reads

procedure ReadNode(var o: op_t);
begin
  if ReadsNext(o) then
    o.next := ram_next[o.node];
  end;
  if ReadsPrev(o) then
    o.prev := ram_prev[o.node];
  end;
  if ReadsInfo(o) then
    o.info := ram_info[o.node];
  end;
end;

procedure ReadEntries(var o: op_t);
begin
  if ReadsEntry(o) then
    o.ent := ReadEntry(Loc(o, o.elist));
  end;
  if o.code = LOP_MOVE then
    o.ent2 := ReadEntry(Loc(o, o.dest));
  end;
end;

-- P5 execute

procedure Execute(var o: op_t);
var
  e: entry_t;
  d: entry_t;
  head: boolean;
  tail: boolean;
begin
  e := o.ent;
  switch o.code
  case LOP_LINK:
    if o.info.state != NODE_LINKED then
      assert e.count < NODES "link into a full list";
      if e.count > 0 then
        o.next_we := true;
        o.next_addr := e.tail;
        o.next_data := o.node;
      end;
      o.prev_we := true;
      o.prev_addr := o.node;
      o.prev_data := e.tail;
      o.info_we := true;
      o.info_addr := o.node;
      o.info_data.state := NODE_LINKED;
      o.info_data.list := o.list;
      if e.count = 0 then
        e.head := o.node;
      end;
      e.tail := o.node;
      e.count := e.count + 1;
      o.ent_we := true;
      o.ent_loc := Loc(o, o.list);
      o.ent_data := e;
    end;

  case LOP_UNLINK:
    if o.info.state = NODE_LINKED then
      assert o.elist = o.info.list "unlink from the wrong list";
      assert e.count > 0 "unlink from an empty list";
      head := e.head = o.node;
      tail := e.tail = o.node;
      if !head then
        o.next_we := true;
        o.next_addr := o.prev;
        o.next_data := o.next;
      end;
      if !tail then
        o.prev_we := true;
        o.prev_addr := o.next;
        o.prev_data := o.prev;
      end;
      o.info_we := true;
      o.info_addr := o.node;
      o.info_data.state := NODE_FREE;
      o.info_data.list := 0;
      if head then
        e.head := o.next;
      end;
      if tail then
        e.tail := o.prev;
      end;
      e.count := e.count - 1;
      o.ent_we := true;
      o.ent_loc := Loc(o, o.elist);
      o.ent_data := e;
    end;

  -- expected-head check: a mismatch writes nothing
  case LOP_POP:
    if e.count > 0 & e.head = o.node then
      o.info_we := true;
      o.info_addr := o.node;
      o.info_data.state := NODE_POPPED;
      o.info_data.list := o.list;
      e.head := o.next;
      e.count := e.count - 1;
      o.ent_we := true;
      o.ent_loc := Loc(o, o.list);
      o.ent_data := e;
    end;

  case LOP_MOVE:
    d := o.ent2;
    if e.count > 0 & e.head = o.node then
      assert d.count < NODES "move into a full list";
      if d.count > 0 then
        o.next_we := true;
        o.next_addr := d.tail;
        o.next_data := o.node;
      end;
      o.prev_we := true;
      o.prev_addr := o.node;
      o.prev_data := d.tail;
      o.info_we := true;
      o.info_addr := o.node;
      o.info_data.state := NODE_LINKED;
      o.info_data.list := o.dest;
      e.head := o.next;
      e.count := e.count - 1;
      o.ent_we := true;
      o.ent_loc := Loc(o, o.list);
      o.ent_data := e;
      if d.count = 0 then
        d.head := o.node;
      end;
      d.tail := o.node;
      d.count := d.count + 1;
      o.ent2_we := true;
      o.ent2_loc := Loc(o, o.dest);
      o.ent2_data := d;
    end;

  case LOP_CHECKOUT:
    o.ent_we := true;
    o.ent_loc := o.list + LISTS;
    o.ent_data := e;

  case LOP_CHECKIN:
    o.ent_we := true;
    o.ent_loc := o.list;
    o.ent_data := e;

  else
  end;
end;

-- reference model

procedure GoldRemove(l: list_t; n: node_t);
var k: count_t;
begin
  k := 0;
  for i: pos_t do
    if i < gold[l].len & gold[l].item[i] != n then
      gold[l].item[k] := gold[l].item[i];
      k := k + 1;
    end;
  end;
  assert k + 1 = gold[l].len "reference node missing";
  gold[l].len := k;
  gold[l].item[k] := 0;
end;

procedure GoldAppend(l: list_t; n: node_t);
begin
  gold[l].item[gold[l].len] := n;
  gold[l].len := gold[l].len + 1;
end;

procedure GoldRetire(o: op_t);
var n: node_t;
begin
  n := o.node;
  switch o.code
  case LOP_LINK:
    if gold_info[n].state != NODE_LINKED then
      GoldAppend(o.list, n);
      gold_info[n].state := NODE_LINKED;
      gold_info[n].list := o.list;
    end;
  case LOP_UNLINK:
    if gold_info[n].state = NODE_LINKED then
      GoldRemove(gold_info[n].list, n);
      gold_info[n].state := NODE_FREE;
      gold_info[n].list := 0;
    end;
  case LOP_POP:
    if gold[o.list].len > 0 & gold[o.list].item[0] = n then
      GoldRemove(o.list, n);
      gold_info[n].state := NODE_POPPED;
    end;
  case LOP_MOVE:
    if gold[o.list].len > 0 & gold[o.list].item[0] = n then
      GoldRemove(o.list, n);
      GoldAppend(o.dest, n);
      gold_info[n].list := o.dest;
    end;
  else
  end;
end;

-- P6 write

procedure Retire(o: op_t);
begin
  assert !(o.next_we & o.next_addr = NODES) & !(o.prev_we & o.prev_addr = NODES)
    "write through a null pointer";
  if o.next_we then
    ram_next[o.next_addr] := o.next_data;
  end;
  if o.prev_we then
    ram_prev[o.prev_addr] := o.prev_data;
  end;
  if o.info_we then
    ram_info[o.info_addr] := o.info_data;
  end;
  if o.ent_we then
    if o.ent_loc >= LISTS then
      reg[o.ent_loc - LISTS] := o.ent_data;
    else
      slot[o.ent_loc] := o.ent_data;
    end;
  end;
  if o.ent2_we then
    if o.ent2_loc >= LISTS then
      reg[o.ent2_loc - LISTS] := o.ent2_data;
    else
      slot[o.ent2_loc] := o.ent2_data;
    end;
  end;
  if o.code = LOP_CHECKOUT then
    owned[o.list] := true;
  end;
  if o.code = LOP_CHECKIN then
    owned[o.list] := false;
  end;
  GoldRetire(o);
end;

-- Drop what a stage no longer needs, so that equal machine states
-- compare equal.
procedure Trim(var o: op_t);
begin
  clear o.held;
  clear o.next;
  clear o.prev;
  clear o.info;
  clear o.elist;
  clear o.ent;
  clear o.ent2;
end;

-- A word that no list or node state can reach is set to null at the
-- end of every cycle. The design must never depend on such a word, and
-- any use of one as a pointer is caught as a null write. It also keeps
-- stale pointers from multiplying the states.
procedure ClearDead();
var live_next: array [node_t] of boolean;
    live_prev: array [node_t] of boolean;
begin
  clear live_next;
  clear live_prev;
  for l: list_t do
    for i: pos_t do
      if i + 1 < gold[l].len then
        live_next[gold[l].item[i]] := true;
      end;
      if i > 0 & i < gold[l].len then
        live_prev[gold[l].item[i]] := true;
      end;
    end;
  end;
  for n: node_t do
    if !live_next[n] then
      ram_next[n] := NODES;
    end;
    if !live_prev[n] then
      ram_prev[n] := NODES;
    end;
  end;
  for l: list_t do
    if owned[l] then
      slot[l].head := NODES;
      slot[l].tail := NODES;
      slot[l].count := 0;
      if reg[l].count = 0 then
        reg[l].head := NODES;
        reg[l].tail := NODES;
      end;
    else
      reg[l].head := NODES;
      reg[l].tail := NODES;
      reg[l].count := 0;
      if slot[l].count = 0 then
        slot[l].head := NODES;
        slot[l].tail := NODES;
      end;
    end;
  end;
end;

-- one clock cycle

procedure Cycle(issue: op_t);
var
  w6: op_t;
  p: op_t;
begin
  w6 := pipe[STAGES];

  -- P5 correct from P6, execute
  ForwardLate(pipe[5], w6);
  Execute(pipe[5]);

  -- P4 correct
  ForwardLate(pipe[4], w6);

  -- P3 read with same-cycle bypass
  ReadEntries(pipe[3]);
  ForwardEntry(pipe[3], w6);

  -- P2 correct from P6, then from the P5 result
  ForwardNode(pipe[2], w6);
  ForwardNode(pipe[2], pipe[5]);
  if pipe[2].code = LOP_UNLINK then
    pipe[2].elist := pipe[2].info.list;
  end;

  -- P1 read with same-cycle bypass
  ReadNode(pipe[1]);
  ForwardNode(pipe[1], w6);

  -- P6 write
  Retire(w6);
  ClearDead();

  -- advance
  p := pipe[5];
  Trim(p);
  pipe[6] := p;
  for s := 5 to 2 by -1 do
    pipe[s] := pipe[s - 1];
  end;
  pipe[1] := issue;
end;

procedure Issue(o: op_t);
var p: op_t;
begin
  p := o;
  p.held := held;
  p.elist := o.list;
  if o.code = LOP_CHECKOUT then
    held[o.list] := true;
  end;
  if o.code = LOP_CHECKIN then
    held[o.list] := false;
  end;
  Cycle(p);
end;

startstate "reset"
begin
  clear slot;
  clear reg;
  clear held;
  clear owned;
  clear pipe;
  clear gold;
  ClearDead();
  for n: node_t do
    ram_info[n].state := NODE_FREE;
    ram_info[n].list := 0;
    gold_info[n].state := NODE_FREE;
    gold_info[n].list := 0;
  end;
end;

-- issue rules

rule "bubble"
  true
==>
var o: op_t;
begin
  clear o;
  Issue(o);
end;

ruleset n: node_t; l: list_t do
  rule "link"
    InFlight() < INFLIGHT
  ==>
  var o: op_t;
  begin
    clear o;
    o.code := LOP_LINK;
    o.node := n;
    o.list := l;
    Issue(o);
  end;

  rule "pop"
    InFlight() < INFLIGHT & held[l]
  ==>
  var o: op_t;
  begin
    clear o;
    o.code := LOP_POP;
    o.node := n;
    o.list := l;
    Issue(o);
  end;
end;

ruleset n: node_t do
  rule "unlink"
    InFlight() < INFLIGHT
  ==>
  var o: op_t;
  begin
    clear o;
    o.code := LOP_UNLINK;
    o.node := n;
    Issue(o);
  end;
end;

ruleset n: node_t; a: list_t; b: list_t do
  rule "move"
    InFlight() < INFLIGHT & held[a] & a != b
  ==>
  var o: op_t;
  begin
    clear o;
    o.code := LOP_MOVE;
    o.node := n;
    o.list := a;
    o.dest := b;
    Issue(o);
  end;
end;

-- Only list 0 is checked out. A MOVE's destination never is, and with two
-- lists a second checked-out list could only be that destination.
ruleset l: list_t do
  rule "checkout"
    InFlight() < INFLIGHT & !held[l] & l = 0
  ==>
  var o: op_t;
  begin
    clear o;
    o.code := LOP_CHECKOUT;
    o.list := l;
    Issue(o);
  end;

  rule "checkin"
    InFlight() < INFLIGHT & held[l]
  ==>
  var o: op_t;
  begin
    clear o;
    o.code := LOP_CHECKIN;
    o.list := l;
    Issue(o);
  end;
end;

-- properties on the written state

function Committed(l: list_t): entry_t;
begin
  if owned[l] then
    return reg[l];
  end;
  return slot[l];
end;

function EntryMatches(l: list_t): boolean;
var e: entry_t;
begin
  e := Committed(l);
  if e.count != gold[l].len then
    return false;
  end;
  return gold[l].len = 0 |
         (e.head = gold[l].item[0] & e.tail = gold[l].item[gold[l].len - 1]);
end;

invariant "head, tail and count"
  forall l: list_t do
    EntryMatches(l)
  end;

invariant "next and prev in list order"
  forall l: list_t do
    forall i: pos_t do
      i = 0 | i >= gold[l].len |
      (ram_next[gold[l].item[i - 1]] = gold[l].item[i] &
       ram_prev[gold[l].item[i]] = gold[l].item[i - 1])
    end
  end;

invariant "node state and list"
  forall n: node_t do
    ram_info[n].state = gold_info[n].state &
    (ram_info[n].state = NODE_FREE | ram_info[n].list = gold_info[n].list)
  end;

invariant "each linked node on exactly one list"
  forall n: node_t do
    (gold_info[n].state = NODE_LINKED) =
    (exists l: list_t do
       exists i: pos_t do
         i < gold[l].len & gold[l].item[i] = n & gold_info[n].list = l
       end
     end)
  end;

invariant "no node twice"
  forall l: list_t do
    forall i: pos_t do
      forall j: pos_t do
        i >= j | j >= gold[l].len | gold[l].item[i] != gold[l].item[j]
      end
    end
  end;

invariant "checkouts settle"
  InFlight() > 0 | forall l: list_t do held[l] = owned[l] end;
