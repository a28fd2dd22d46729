#include "list_model.h"

#include <cstdio>

static int clog2(int value) {
  int bits = 0;
  for (int shifted = value - 1; shifted > 0; shifted >>= 1) bits++;
  return bits;
}

static int secded_checks(int width) {
  int hamming = 1;
  while ((1 << hamming) < width + hamming + 1) hamming++;
  return hamming + 1;
}

ListParams::ListParams(int aw, int l0, int l1, int l2, int l3, int pool)
    : node_aw(aw), l0_bits(l0), l1_bits(l1), l2_bits(l2), l3_bits(l3), pool_bits(pool) {
  nodes = 1 << aw;
  l0_slots = 1 << l0;
  l1_slots = 1 << l1;
  l2_slots = 1 << l2;
  l3_slots = 1 << l3;
  pool_size = 1 << pool;
  l1_base = l0_slots;
  l2_base = l1_base + l1_slots;
  l3_base = l2_base + l2_slots;
  pool_base = l3_base + l3_slots;
  list_count = pool_base + pool_size;
  list_w = clog2(list_count);
  wheel_bits = l0 + l1 + l2 + l3;
  key_w = wheel_bits > 16 ? wheel_bits : 16;
  count_w = aw + 1;
  info_w = 2 + list_w + 8 + 2 + key_w + 1;
  entry_w = 2 * aw + count_w + 1;
  page_shift = l0;
  super_shift = l0 + l1;
  hyper_shift = l0 + l1 + l2;
  ptr_code_w = aw + secded_checks(aw);
  info_code_w = info_w + secded_checks(info_w);
  entry_code_w = entry_w + secded_checks(entry_w);
}

int ListParams::level_of(unsigned list) const {
  if (list < unsigned(l1_base)) return 0;
  if (list < unsigned(l2_base)) return 1;
  if (list < unsigned(l3_base)) return 2;
  if (list < unsigned(pool_base)) return 3;
  return 4;
}

unsigned ListParams::level_base(int level) const {
  const int bases[5] = {0, l1_base, l2_base, l3_base, pool_base};
  return bases[level];
}

unsigned ListParams::level_slots(int level) const {
  const int slots[5] = {l0_slots, l1_slots, l2_slots, l3_slots, pool_size};
  return slots[level];
}

unsigned ListParams::move_dest(unsigned source, uint32_t key) const {
  switch (level_of(source)) {
    case 1: return key & (l0_slots - 1);
    case 2: return l1_base + ((key >> page_shift) & (l1_slots - 1));
    case 3: return l2_base + ((key >> super_shift) & (l2_slots - 1));
    default: return 0;
  }
}

uint32_t ListParams::compose_key(unsigned i0, unsigned i1, unsigned i2, unsigned i3, uint32_t high) const {
  uint64_t key = i0 | (uint64_t(i1) << page_shift) | (uint64_t(i2) << super_shift) |
                 (uint64_t(i3) << hyper_shift) | (uint64_t(high) << wheel_bits);
  return uint32_t(key & ((1ull << key_w) - 1));
}

const char* op_name(int code) {
  static const char* names[] = {"NOP", "LINK", "UNLINK", "POP", "MOVE", "TICK", "CLOSE", "ROLL",
                                "CHECKOUT", "CHECKIN", "SCRUB", "CLEAR", "ADVANCE", "PUSH"};
  return code >= 0 && code <= LOP_PUSH ? names[code] : "?";
}

const char* src_name(int src) {
  static const char* names[] = {"FE", "TE", "EM", "AU"};
  return src >= 0 && src < 4 ? names[src] : "-";
}

const char* res_name(int res) {
  static const char* names[] = {"OK", "STALE", "LIVE", "MISMATCH", "FAULT", "SKIP", "6", "7"};
  return res >= 0 && res < 8 ? names[res] : "?";
}

std::string op_text(const Op& op) {
  char text[160];
  std::snprintf(text, sizeof text, "%s %s node=%x gen=%x list=%u", src_name(op.src), op_name(op.code),
                op.node, op.gen, op.list);
  std::string s = text;
  if (op.chain) s += " chain";
  if (op.pair) s += " pair";
  if (op.amend) s += " amend";
  if (op.chk) {
    std::snprintf(text, sizeof text, " chk=%u..%u", op.chk_lo, op.chk_hi);
    s += text;
  }
  return s;
}

ListModel::ListModel(const ListParams& params)
    : p(params), next(p.nodes), prev(p.nodes), info(p.nodes), entry(p.list_count), next_base_(p.nodes), info_cycle_(p.nodes, ~0ull) {}

Entry& ListModel::list_entry(unsigned list) {
  for (auto& reg : co)
    if (reg.valid && reg.list == list) return reg.e;
  return entry[list];
}

bool ListModel::checked_out(unsigned list) const {
  for (const auto& reg : co)
    if (reg.valid && reg.list == list) return true;
  return false;
}

bool ListModel::emitter_live(uint32_t node, uint32_t gen, bool any_gen) const {
  if (!any_gen) return live.count({node, gen}) != 0;
  auto it = live.lower_bound({node, 0});
  return it != live.end() && it->first == node;
}

void ListModel::inject(int kind, uint32_t index, uint64_t flip) { flips[word_id(kind, index)] ^= flip; }

uint64_t ListModel::flip_of(int kind, uint32_t index) const {
  auto it = flips.find(word_id(kind, index));
  return it == flips.end() ? 0 : it->second;
}

void ListModel::clear_flip(int kind, uint32_t index) { flips.erase(word_id(kind, index)); }

void ListModel::set_next(uint32_t node, uint32_t value, uint64_t cycle) {
  next[node] = value;
  next_log_.push_back({cycle, node, value});
  clear_flip(WORD_NEXT, node);
}

// The RAM returns the old word when a write lands at the read edge, so a read
// registered at the end of read_cycle holds ops issued up to read_cycle - 7.
uint32_t ListModel::raw_next(uint32_t node, uint64_t read_cycle) const {
  uint32_t value = next_base_[node];
  for (const auto& w : next_log_)
    if (w.node == node && w.cycle + 7 <= read_cycle) value = w.value;
  uint64_t data_mask = (1ull << p.node_aw) - 1;
  return value ^ uint32_t(flip_of(WORD_NEXT, node) & data_mask);
}

void ListModel::set_info(uint32_t node, uint64_t cycle) {
  info_cycle_[node] = cycle;
  clear_flip(WORD_INFO, node);
}

// An empty list is stored as an all-zero entry, so the last node out clears
// head and tail as well.
void ListModel::take_one(Entry& e, unsigned list, const Op& op) {
  if (e.count == 0) {
    char text[200];
    std::snprintf(text, sizeof text, "model self-check: count of list %u below zero on %s", list,
                  op_text(op).c_str());
    self_errors.push_back(text);
    return;
  }
  if (--e.count == 0) e = Entry(e.pol);
}

void ListModel::walk_next_list() {
  walk.list = (walk.list + 1) % unsigned(p.list_count);
  walk.kind = SCRUB_START;
  walk.prev_valid = false;
  walk.first_valid = false;
  walk.count = 0;
  walk.steps = 0;
  walk.started = false;
}

// A walk finishes by its count check or by a handover. Either way the round
// counts the list.
void ListModel::walk_finish(uint64_t cycle, bool handover) {
  if (handover) scrub_handovers++;
  scrub_passes++;
  passes.push_back({walk.list, cycle});
  pass_handed.push_back(handover);
  walk_next_list();
  walk_moved = cycle;
}

// A LINK or MOVE that links its node into the walked list, after the start step
void ListModel::notice_append(uint32_t n, unsigned list, uint64_t cycle) {
  (void)cycle;
  if (!walk.active || walk.kind == SCRUB_START || list != walk.list) return;
  walk.count++;
  if (!walk.first_valid) {
    walk.first = n;
    walk.first_valid = true;
  }
}

// An UNLINK that removes a node of the walked list, after the start step
void ListModel::notice_unlink(uint32_t n, const Info& ni, const Entry& e, uint64_t cycle) {
  if (!walk.active || walk.kind == SCRUB_START || ni.list != walk.list) return;
  bool head = e.head == n, tail = e.tail == n;
  if (ni.mark == walk.mark) {
    if (walk.count == 0) self_errors.push_back("model self-check: walk count below zero");
    walk.count--;
    if (walk.prev_valid && walk.prev == n) {
      walk.prev_valid = !head;
      walk.prev = prev[n];
      walk_moved = cycle;
    }
    if (walk.first_valid && walk.first == n) {
      walk.first_valid = !tail;
      walk.first = next[n];
    }
  } else if (walk.kind == SCRUB_NODE && walk.next == n) {
    walk.next = next[n];
    if (tail || (walk.first_valid && next[n] == walk.first)) walk.kind = SCRUB_END;
    walk_moved = cycle;
  }
}

// One scrubber step. A step that the walk would no longer issue is dropped.
void ListModel::scrub(const Op& op, uint64_t cycle, Expect& x) {
  x.scrub = true;
  scrub_steps++;
  int kind = int(op.cls);
  if (walk.active && op.list == walk.list) {
    walk.steps++;
    if (walk.steps > walk_most_steps) walk_most_steps = walk.steps;
    if (walk.started && walk.steps > 2 * walk.start_count + 1) walk_bound_errors++;
  }
  bool live = walk.active && op.list == walk.list && kind == walk.kind &&
              (kind != SCRUB_NODE || (op.node == walk.next && op.scrub_prev_valid == walk.prev_valid &&
                                      (!walk.prev_valid || op.scrub_prev == walk.prev)));
  if (!live) {
    x.status = RES_STALE;
    scrub_stale++;
    if (walk.active && walk_moved + 5 < cycle) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "model self-check: SCRUB step list %u node %x kind %d prev %x/%d issued, walk expects list %u node %x "
                    "kind %d prev %x/%d",
                    op.list, op.node, kind, op.scrub_prev, op.scrub_prev_valid, walk.list, walk.next, walk.kind,
                    walk.prev, walk.prev_valid);
      self_errors.push_back(text);
    }
    return;
  }
  if (checked_out(op.list)) {
    x.status = RES_SKIP;
    scrub_skips++;
    walk_finish(cycle, true);
    return;
  }
  uint32_t n = op.node & (p.nodes - 1);
  bool node_step = kind == SCRUB_NODE;
  std::vector<std::pair<int, uint32_t>> words = {{WORD_ENTRY, op.list}};
  if (node_step) words.insert(words.end(), {{WORD_NEXT, n}, {WORD_PREV, n}, {WORD_INFO, n}});
  for (auto& w : words) {
    int bits = __builtin_popcountll(flip_of(w.first, w.second));
    if (bits == 1) x.corrected = true;
    if (bits >= 2) x.status = RES_FAULT;
  }
  if (x.status == RES_FAULT) {
    walk.active = false;
    return;
  }
  Entry& e = entry[op.list];
  Info& ni = info[n];
  bool empty = e.count == 0;
  bool empty_ok = !empty || (e.head == 0 && e.tail == 0);
  bool ok;
  if (kind == SCRUB_START) {
    ok = empty_ok;
    x.last = empty;
    x.mark = !e.pol;
  } else if (kind == SCRUB_NODE) {
    bool member = ni.state == NODE_LINKED && ni.list == op.list && !empty;
    bool unmarked = ni.mark != walk.mark;
    bool back = walk.prev_valid ? (prev[n] == walk.prev && e.head != n) : e.head == n;
    x.last = e.tail == n || (walk.first_valid && next[n] == walk.first);
    ok = member && unmarked && back && (!x.last || e.count == walk.count + 1);
    x.mark = e.pol;
  } else {
    x.last = true;
    ok = empty_ok && e.count == walk.count;
    x.mark = e.pol;
    scrub_end_steps++;
  }
  x.has_count = true;
  x.count = e.count;
  if (!ok) {
    x.status = RES_MISMATCH;
    x.scrub_mismatch = true;
    scrub_mismatches++;
    walk.active = false;
    return;
  }
  x.has_head = !x.last && kind != SCRUB_END;
  x.head = kind == SCRUB_START ? e.head : next[n];

  // write back, mark and polarity
  clear_flip(WORD_ENTRY, op.list);
  if (node_step) {
    clear_flip(WORD_NEXT, n);
    clear_flip(WORD_PREV, n);
    ni.mark = walk.mark;
    set_info(n, cycle);
  }
  if (kind == SCRUB_START) e.pol = !e.pol;

  walk_moved = cycle;
  if (x.last) {
    walk_finish(cycle, false);
    return;
  }
  if (kind == SCRUB_START) {
    walk.kind = SCRUB_NODE;
    walk.mark = e.pol;
    walk.next = e.head;
    walk.prev_valid = false;
    walk.first_valid = false;
    walk.count = 0;
    walk.start_count = e.count;
    walk.started = true;
  } else {
    walk.prev = n;
    walk.prev_valid = true;
    walk.next = next[n];
    walk.count++;
  }
}

Expect ListModel::execute(const Op& op, uint64_t cycle) {
  Expect x;
  x.op = op;
  x.issue = cycle;

  while (!next_log_.empty() && next_log_.front().cycle + 64 < cycle) {
    next_base_[next_log_.front().node] = next_log_.front().value;
    next_log_.pop_front();
  }

  if (op.code == LOP_SCRUB) {
    scrub(op, cycle, x);
    if (x.status == RES_FAULT) walk.active = false;
    return x;
  }

  uint32_t n = op.node & (p.nodes - 1);
  bool node_op = op.code == LOP_LINK || op.code == LOP_UNLINK || op.code == LOP_POP || op.code == LOP_MOVE;
  bool drain = op.code == LOP_POP || op.code == LOP_MOVE;
  if (drain && op.chain) n = chain_valid_[op.src] ? raw_next(chain_node_[op.src], chain_cycle_[op.src] + 1) : 0;
  if (drain) {
    chain_valid_[op.src] = true;
    chain_node_[op.src] = n;
    chain_cycle_[op.src] = cycle;
  }
  x.node_used = n;

  bool pair_ok = pair_ok_ && pair_cycle_ + 1 == cycle;
  pair_ok_ = false;

  // MOVE destination as P2 decodes it
  unsigned move_dst = 0;
  if (op.code == LOP_MOVE) {
    move_dst = p.move_dest(op.list, info[n].key);
    x.stale_key = info_cycle_[n] != ~0ull && cycle - info_cycle_[n] >= 1 && cycle - info_cycle_[n] <= 3;
    if (x.stale_key) stale_moves++;
    x.has_target = true;
    x.target = move_dst;
    x.target_wild = true;
    x.target_level = p.level_of(op.list) - 1;
  }
  if (op.code == LOP_LINK) {
    x.has_target = true;
    x.target = op.list;
  }

  Info& ni = info[n];

  // Expected head first. A mismatching POP or MOVE reads only its node's info
  // word, and a MOVE whose key changed after P2 cannot trust its destination.
  if (drain) {
    int info_bits = __builtin_popcountll(flip_of(WORD_INFO, n));
    if (info_bits == 1) x.corrected = true;
    if (info_bits >= 2) {
      x.status = RES_FAULT;
      walk.active = false;
      return x;
    }
    int reg = op.code == LOP_POP ? CO_EMIT : CO_CASC;
    Entry& e = co[reg].e;
    bool ok = co[reg].valid && e.count > 0 && e.head == n && ni.state == NODE_LINKED && ni.list == co[reg].list &&
              !x.stale_key;
    if (!ok) {
      x.status = RES_MISMATCH;
      x.has_count = true;
      x.count = e.count;
      x.has_head = e.count > 0;
      x.head = e.head;
      return x;
    }
  }

  // words read and their error state
  std::vector<std::pair<int, uint32_t>> words;
  // A LINK overwrites its node's pointers and a POP or MOVE never reads its
  // node's prev, so errors there are not counted against the op.
  if (node_op) {
    if (op.code != LOP_LINK) words.push_back({WORD_NEXT, n});
    if (op.code == LOP_UNLINK) words.push_back({WORD_PREV, n});
    words.push_back({WORD_INFO, n});
  }
  if (op.code == LOP_LINK && !checked_out(op.list)) words.push_back({WORD_ENTRY, op.list});
  if (op.code == LOP_UNLINK && !checked_out(ni.list)) words.push_back({WORD_ENTRY, ni.list});
  if (op.code == LOP_MOVE) words.push_back({WORD_ENTRY, move_dst});
  if (op.code == LOP_TICK && !checked_out(op.list)) words.push_back({WORD_ENTRY, op.list});
  if (op.code == LOP_CHECKOUT) words.push_back({WORD_ENTRY, op.list});
  bool fault = false;
  for (auto& w : words) {
    int bits = __builtin_popcountll(flip_of(w.first, w.second));
    if (bits == 1) x.corrected = true;
    if (bits >= 2) fault = true;
  }
  if (fault) {
    x.status = RES_FAULT;
    walk.active = false;
    return x;
  }

  switch (op.code) {
    case LOP_LINK: {
      bool go;
      if (op.amend) {
        go = pair_ok;
        if (!go) x.status = RES_SKIP;
      } else if (ni.state == NODE_FREE) {
        go = true;
      } else if (ni.state == NODE_POPPED) {
        x.query = true;
        x.q_any = true;
        x.q_node = n;
        x.live = emitter_live(n, 0, true);
        go = !x.live;
        if (!go) x.status = RES_LIVE;
      } else {
        go = false;
        x.status = RES_LIVE;
      }
      if (!go) break;
      Entry& e = list_entry(op.list);
      if (e.count > 0) set_next(e.tail, n, cycle);
      prev[n] = e.tail;
      clear_flip(WORD_PREV, n);
      ni.state = NODE_LINKED;
      ni.list = op.list;
      ni.gen = op.gen;
      ni.cls = op.cls;
      ni.key = op.key;
      ni.mark = e.pol;
      set_info(n, cycle);
      if (e.count == 0) e.head = n;
      e.tail = n;
      e.count++;
      if (!checked_out(op.list)) clear_flip(WORD_ENTRY, op.list);
      notice_append(n, op.list, cycle);
      break;
    }

    case LOP_UNLINK: {
      bool paired = op.src == SRC_FE && op.pair;
      if (ni.state == NODE_LINKED && ni.gen == op.gen) {
        Entry& e = list_entry(ni.list);
        notice_unlink(n, ni, e, cycle);
        uint32_t pn = prev[n], qn = next[n];
        bool head = e.head == n, tail = e.tail == n;
        if (!head) set_next(pn, qn, cycle);
        if (!tail) {
          prev[qn] = pn;
          clear_flip(WORD_PREV, qn);
        }
        if (head) e.head = qn;
        if (tail) e.tail = pn;
        take_one(e, ni.list, op);
        if (!checked_out(ni.list)) clear_flip(WORD_ENTRY, ni.list);
        ni.state = NODE_FREE;
        set_info(n, cycle);
      } else if (op.src != SRC_EM && ni.state == NODE_POPPED && ni.gen == op.gen) {
        // The emitter's own UNLINK follows an amend that has already relinked
        // the order, so only the front end asks about a POPPED node.
        x.query = true;
        x.q_any = false;
        x.q_node = n;
        x.q_gen = op.gen;
        x.live = emitter_live(n, op.gen, false);
        if (!x.live) {
          x.status = RES_STALE;
          break;
        }
        x.kill = true;
        x.kill_node = n;
        x.kill_gen = op.gen;
        x.kill_amend = paired;
        live.erase({n, op.gen});
        ni.state = NODE_FREE;
        set_info(n, cycle);
      } else {
        x.status = RES_STALE;
      }
      if (paired && x.status == RES_OK) {
        pair_ok_ = true;
        pair_cycle_ = cycle;
      }
      break;
    }

    case LOP_POP:
    case LOP_MOVE: {
      int reg = op.code == LOP_POP ? CO_EMIT : CO_CASC;
      Entry& e = co[reg].e;
      x.has_node = op.code == LOP_POP;
      x.node = n;
      x.gen = ni.gen;
      x.cls = ni.cls;
      x.key = ni.key;
      e.head = next[n];
      take_one(e, co[reg].list, op);
      if (op.code == LOP_POP) {
        ni.state = NODE_POPPED;
        if (hold_popped) live.insert({n, ni.gen});
      } else {
        if (checked_out(move_dst)) {
          self_errors.push_back("model self-check: MOVE into checked-out list " + std::to_string(move_dst) +
                                " on " + op_text(op));
        }
        Entry& d = entry[move_dst];
        if (d.count > 0) set_next(d.tail, n, cycle);
        prev[n] = d.tail;
        clear_flip(WORD_PREV, n);
        ni.list = move_dst;
        ni.mark = d.pol;
        if (d.count == 0) d.head = n;
        d.tail = n;
        d.count++;
        clear_flip(WORD_ENTRY, move_dst);
        notice_append(n, move_dst, cycle);
        x.has_list = true;
        x.list = move_dst;
      }
      set_info(n, cycle);
      x.has_count = true;
      x.count = e.count;
      x.has_head = e.count > 0;
      x.head = e.head;
      break;
    }

    case LOP_TICK: {
      Entry& e = list_entry(op.list);
      if (e.count > 0) {
        x.push = true;
        x.push_list = op.list;
      }
      break;
    }

    case LOP_PUSH:
      x.push = true;
      x.push_list = op.list;
      break;

    case LOP_CHECKOUT: {
      int reg = op.src == SRC_EM ? CO_EMIT : CO_CASC;
      co[reg].valid = true;
      co[reg].list = op.list;
      co[reg].e = entry[op.list];
      if (walk.active && walk.list == op.list) walk_finish(cycle, true);
      x.has_count = true;
      x.count = co[reg].e.count;
      x.has_head = x.count > 0;
      x.head = co[reg].e.head;
      break;
    }

    case LOP_CHECKIN: {
      int reg = op.src == SRC_EM ? CO_EMIT : CO_CASC;
      if (co[reg].valid) {
        entry[co[reg].list] = co[reg].e;
        clear_flip(WORD_ENTRY, co[reg].list);
        co[reg].valid = false;
      }
      break;
    }

    // A CLEAR of a checked-out list is written like a CHECKIN of an empty one.
    case LOP_CLEAR:
      set_next(n, 0, cycle);
      prev[n] = 0;
      ni = Info();
      entry[op.list] = Entry();
      for (auto& reg : co)
        if (reg.valid && reg.list == op.list) reg.valid = false;
      clear_flip(WORD_PREV, n);
      set_info(n, cycle);
      clear_flip(WORD_ENTRY, op.list);
      break;

    default:
      break;
  }
  return x;
}

void ArbModel::reset() {
  targets_.clear();
  last_cycle_ = ~0ull;
  last_src_ = -1;
  last_lock_ = false;
  last_contest_winner_ = -1;
  last_contest_cycle_ = ~0ull;
}

void ArbModel::note_issue(uint64_t cycle, const Expect& x) {
  if (x.has_target) targets_.push_back({cycle, x.target_wild, x.stale_key, x.target, x.target_level});
  while (!targets_.empty() && targets_.front().cycle + 20 < cycle) targets_.pop_front();
}

// 0 clear, 1 either answer is accepted, 2 must refuse. The history edge at
// age 16 and a MOVE's wildcard at P2 are the two places the rule leaves open.
// A MOVE whose key was rewritten just ahead of it decodes an older
// destination, so any list of its level is left open for its whole life.
int ArbModel::range_hit(uint64_t cycle, uint32_t lo, uint32_t hi) const {
  int result = 0;
  for (const auto& t : targets_) {
    uint64_t age = cycle - t.cycle;
    if (age < 1 || age > 16) continue;
    bool exact = t.list >= lo && t.list <= hi;
    bool wild = false;
    if (t.move) {
      uint32_t base = p.level_base(t.level), top = base + p.level_slots(t.level) - 1;
      wild = !(hi < base || lo > top);
    }
    int hit = 0;
    if (t.move && age == 1) hit = wild ? 2 : 0;
    else if (t.move && t.stale) hit = wild ? 1 : 0;
    else if (t.move && age == 2) hit = exact ? 2 : (wild ? 1 : 0);
    else if (exact) hit = age == 16 ? 1 : 2;
    if (hit > result) result = hit;
  }
  return result;
}

std::set<int> ArbModel::choose(const ArbRequest& req, const bool* eligible, bool lock, int* rule) const {
  *rule = 0;
  if (lock) return {eligible[SRC_FE] ? SRC_FE : -1};
  // A guarded scrubber step is background work ahead of the emitter. Any
  // other audit request takes only slots that nobody else wants.
  bool guarded = eligible[SRC_AU] && req.au_guard;
  int background = -1;
  for (int s : {SRC_EM, SRC_TE, SRC_AU})
    if (eligible[s]) {
      background = s;
      break;
    }
  int turn = guarded ? SRC_AU : -1;
  for (int s : {SRC_EM, SRC_TE})
    if (turn < 0 && eligible[s]) turn = s;
  bool fe = eligible[SRC_FE];
  bool em_first = eligible[SRC_EM] && req.op[SRC_EM].first;
  bool te_first = eligible[SRC_TE] && req.op[SRC_TE].first;

  // A first-expiry op may also go ahead of the background order.
  if (!fe) {
    if (guarded) {
      if ((em_first || te_first) && !req.near_full) {
        std::set<int> s;
        if (eligible[SRC_EM]) s.insert(SRC_EM);
        if (te_first) s.insert(SRC_TE);
        return s;
      }
      return {SRC_AU};
    }
    std::set<int> s = {background};
    if (te_first && !req.near_full) s.insert(SRC_TE);
    return s;
  }
  if (turn < 0) return {SRC_FE};
  background = turn;

  // first-expiry ops outrank the front end; background order may still pick
  // an emitter op ahead of a flagged tick engine op
  if ((em_first || te_first) && !req.near_full) {
    *rule = 5;
    std::set<int> s;
    if (eligible[SRC_EM]) s.insert(SRC_EM);
    if (te_first) s.insert(SRC_TE);
    return s;
  }
  if (req.urgent) {
    *rule = 6;
    return {SRC_FE};
  }
  *rule = 7;
  return {SRC_FE, background};
}

std::string ArbModel::check(uint64_t cycle, const ArbRequest& req, int grant) {
  char text[256];
  bool follows = last_cycle_ + 1 == cycle;
  bool lock = follows && last_src_ == SRC_FE && last_code_ == LOP_UNLINK && last_pair_;
  bool bubble = follows && (last_code_ == LOP_TICK || last_code_ == LOP_ADVANCE || last_code_ == LOP_CLOSE ||
                            last_code_ == LOP_ROLL || (last_code_ == LOP_CHECKIN && last_src_ == SRC_TE));

  bool eligible[4];
  for (int s = 0; s < 4; s++) eligible[s] = req.valid[s];
  bool session_op = req.op[SRC_FE].code == LOP_CLOSE || req.op[SRC_FE].code == LOP_ROLL;
  if (req.hold) {
    eligible[SRC_TE] = eligible[SRC_EM] = false;
    if (!session_op && !lock) eligible[SRC_FE] = false;
  }
  if (bubble) eligible[SRC_FE] = false;
  if (lock) eligible[SRC_TE] = eligible[SRC_EM] = eligible[SRC_AU] = false;
  int range = 0;
  if (eligible[SRC_TE] && req.op[SRC_TE].chk) range = range_hit(cycle, req.op[SRC_TE].chk_lo, req.op[SRC_TE].chk_hi);

  // A cascade CHECKIN waits for an empty register. Links to its list are
  // covered by the range it carries. A free register still shows its last
  // count, which the rule does not cover (a CHECKIN right behind the
  // CHECKOUT of an empty list, after a CLEAR freed a full register).
  if (eligible[SRC_TE] && req.op[SRC_TE].code == LOP_CHECKIN && req.casc_count != 0) {
    if (req.casc_valid) {
      checkin_refusals++;
      eligible[SRC_TE] = false;
    } else if (range < 1) {
      range = 1;
    }
  }
  if (range == 2) eligible[SRC_TE] = false;

  // Under the hold a CLOSE or ROLL goes ahead of the audit unit, and the
  // LINK half of a pair ahead of both.
  int rule = 0;
  std::set<int> allowed;
  if (req.hold && !lock) allowed = {eligible[SRC_FE] ? SRC_FE : eligible[SRC_AU] ? SRC_AU : -1};
  else allowed = choose(req, eligible, lock, &rule);
  if (range == 1) {
    eligible[SRC_TE] = false;
    int other_rule = 0;
    for (int s : choose(req, eligible, lock, &other_rule)) allowed.insert(s);
    ambiguous_range++;
  }

  // Consecutive contests alternate. The LINK half of an amend counts as a
  // front-end turn, so the background wins the contest right after it.
  if (rule == 7 && range != 1) {
    contests++;
    if (last_contest_cycle_ + 1 == cycle && last_contest_winner_ >= 0) {
      int background = -1;
      for (int s : allowed)
        if (s != SRC_FE) background = s;
      if (last_lock_) amend_turns++;
      allowed = {last_contest_winner_ == SRC_FE ? background : SRC_FE};
    }
  }

  std::string error;
  if (!allowed.count(grant)) {
    std::string set;
    for (int s : allowed) set += std::string(s < 0 ? "none" : src_name(s)) + " ";
    std::snprintf(text, sizeof text,
                  "grant %s, expected {%s} (valid FE%d TE%d EM%d AU%d, hold %d lock %d bubble %d range %d "
                  "rule %d urgent %d near_full %d)",
                  grant < 0 ? "none" : src_name(grant), set.c_str(), req.valid[0], req.valid[1], req.valid[2],
                  req.valid[3], req.hold, lock, bubble, range, rule, req.urgent, req.near_full);
    error = text;
  }
  if (req.valid[SRC_TE] && req.op[SRC_TE].chk && range == 2) range_refusals++;

  last_lock_ = false;
  if (rule == 7 && grant >= 0) {
    last_contest_winner_ = grant;
    last_contest_cycle_ = cycle;
  } else if (lock && grant == SRC_FE) {
    last_contest_winner_ = SRC_FE;
    last_contest_cycle_ = cycle;
    last_lock_ = true;
  } else if (grant >= 0) {
    last_contest_cycle_ = ~0ull;
  }
  if (grant >= 0) {
    last_cycle_ = cycle;
    last_src_ = grant;
    last_code_ = req.op[grant].code;
    last_pair_ = req.op[grant].pair;
  }
  return error;
}
