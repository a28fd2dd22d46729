// Request window of the expiry emitter, one entry per tag.
// An entry opens when its request is handed to the book and closes with the
// matching reply. A kill marks the entry killed or amended, and an accept of
// an amended entry keeps the tag busy until its UNLINK has been issued. A
// stale-reject waits in a FIFO, entry open and order live, until every event
// whose last beat came no later than the reply has settled. An event whose
// last beat came after the reply already finds the order gone.
module mg_window (
    clk,
    rst_n,
    em_win_bind,
    em_win_bind_tag,
    em_win_bind_node,
    em_win_bind_gen,
    em_win_bind_killed,
    em_win_bind_amended,
    em_win_bind_gone,
    em_rsp_valid,
    em_rsp_tag,
    em_rsp_accept,
    em_rsp_handle,
    em_rsp_gen,
    em_evt_arriving,
    em_evt_arrived,
    fe_evt_settled,
    le_fe_grant,
    fe_op_arrived,
    au_hold,
    em_win_abandon,
    le_q_node,
    le_q_gen,
    le_q_any_gen,
    em_win_live,
    le_kill_valid,
    le_kill_node,
    le_kill_gen,
    le_kill_amend,
    em_win_check_slot,
    em_win_check_node,
    em_win_check_gen,
    em_win_tag_busy,
    em_win_collide,
    em_unlink_valid,
    em_unlink_slot,
    em_unlink_node,
    em_unlink_gen,
    em_unlink_take,
    em_unlink_take_slot,
    em_unlink_take_node,
    em_unlink_take_gen,
    fe_reuse_node,
    em_reuse_hit,
    em_reuse_gen,
    em_reuse_slot,
    fe_reused,
    fe_reused_slot,
    em_gone_valid,
    em_gone_node,
    em_gone_gen,
    em_win_gone_node_s4,
    em_win_gone_gen_s4,
    em_win_gone_hit,
    em_win_accept,
    em_win_stale,
    em_win_protocol,
    em_win_level,
    em_win_held_count,
    em_win_pending
);
  parameter NODE_AW = 16;
  parameter L0_BITS = 8;
  parameter L1_BITS = 6;
  parameter L2_BITS = 6;
  parameter L3_BITS = 6;
  parameter POOL_BITS = 6;
  parameter SESS_BITS = 3;
  parameter DATE_BITS = 5;
  parameter WIN_BITS = 5;

  // Every unit includes the whole shared set and uses a part of it.
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // request handshake
  input em_win_bind;
  input [TAG_W-1:0] em_win_bind_tag;
  input [NODE_AW-1:0] em_win_bind_node;
  input [GEN_W-1:0] em_win_bind_gen;
  input em_win_bind_killed;
  input em_win_bind_amended;
  input em_win_bind_gone;

  // registered reply
  input em_rsp_valid;
  input [TAG_W-1:0] em_rsp_tag;
  input em_rsp_accept;
  input [HANDLE_W-1:0] em_rsp_handle;
  input [GEN_W-1:0] em_rsp_gen;

  // event arrivals, as taken and one cycle late, and settle pulses
  input em_evt_arriving;
  input em_evt_arrived;
  input fe_evt_settled;

  // front-end grant and the TLAST beats that arrived before its event
  input le_fe_grant;
  input [EVT_COUNT_W-1:0] fe_op_arrived;

  input au_hold;
  input em_win_abandon;

  // liveness lookup and kill
  input [NODE_AW-1:0] le_q_node;
  input [GEN_W-1:0] le_q_gen;
  input le_q_any_gen;
  output em_win_live;
  input le_kill_valid;
  input [NODE_AW-1:0] le_kill_node;
  input [GEN_W-1:0] le_kill_gen;
  input le_kill_amend;

  // tag and order check for the next request
  input [WIN_BITS-1:0] em_win_check_slot;
  input [NODE_AW-1:0] em_win_check_node;
  input [GEN_W-1:0] em_win_check_gen;
  output em_win_tag_busy;
  output em_win_collide;

  // UNLINK after an accept of an amended entry
  output em_unlink_valid;
  output reg [WIN_BITS-1:0] em_unlink_slot;
  output [NODE_AW-1:0] em_unlink_node;
  output [GEN_W-1:0] em_unlink_gen;
  input em_unlink_take;
  input [WIN_BITS-1:0] em_unlink_take_slot;
  input [NODE_AW-1:0] em_unlink_take_node;
  input [GEN_W-1:0] em_unlink_take_gen;

  // refiled orders still linked, for an INSERT that reuses the handle
  input [NODE_AW-1:0] fe_reuse_node;
  output em_reuse_hit;
  output reg [GEN_W-1:0] em_reuse_gen;
  output reg [WIN_BITS-1:0] em_reuse_slot;
  input fe_reused;
  input [WIN_BITS-1:0] fe_reused_slot;

  // accepted refiled orders, for their second requests
  output reg em_gone_valid;
  output reg [NODE_AW-1:0] em_gone_node;
  output reg [GEN_W-1:0] em_gone_gen;
  input [NODE_AW-1:0] em_win_gone_node_s4;
  input [GEN_W-1:0] em_win_gone_gen_s4;
  output em_win_gone_hit;

  // reply outcome and occupancy
  output em_win_accept;
  output em_win_stale;
  output em_win_protocol;
  output reg [WIN_BITS:0] em_win_level;
  output reg [WIN_BITS:0] em_win_held_count;
  output [EVT_COUNT_W-1:0] em_win_pending;

  reg [WINDOW-1:0] em_win_open;
  reg [WINDOW-1:0] em_win_unlink;
  reg [WINDOW-1:0] em_win_killed;
  reg [WINDOW-1:0] em_win_amended;
  reg [WINDOW-1:0] em_win_abandoned;
  reg [WINDOW-1:0] em_win_held;
  reg [WINDOW-1:0] em_win_gone;
  reg [WINDOW-1:0] em_win_reused;
  reg [NODE_AW-1:0] em_win_node[0:WINDOW-1];
  reg [GEN_W-1:0] em_win_gen[0:WINDOW-1];

  integer i;
  integer j;
  genvar entry;
  integer k;

  // Reply match
  wire [WIN_BITS-1:0] em_rsp_slot = em_rsp_tag[WIN_BITS-1:0];
  wire em_rsp_same_tag;
  wire em_rsp_handle_fits;
  wire [WIN_BITS-1:0] em_bind_slot = em_win_bind_tag[WIN_BITS-1:0];
  wire [WINDOW-1:0] em_win_tag_match;

  // Tag bits above the window index, kept when the window is smaller than 32
  generate
    if (WIN_BITS < TAG_W) begin : g_tag_high
      reg [TAG_W-WIN_BITS-1:0] em_win_tag_high[0:WINDOW-1];

      always @(posedge clk) begin
        if (em_win_bind) begin
          em_win_tag_high[em_bind_slot] <= em_win_bind_tag[TAG_W-1:WIN_BITS];
        end
      end

      assign em_rsp_same_tag = (em_win_tag_high[em_rsp_slot] == em_rsp_tag[TAG_W-1:WIN_BITS]);

      for (entry = 0; entry < WINDOW; entry = entry + 1) begin : g_entry_tag
        assign em_win_tag_match[entry] = (em_win_tag_high[entry] == em_rsp_tag[TAG_W-1:WIN_BITS]);
      end
    end else begin : g_tag_full
      assign em_rsp_same_tag  = 1'b1;
      assign em_win_tag_match = {WINDOW{1'b1}};
    end

    if (NODE_AW < HANDLE_W) begin : g_handle_high
      assign em_rsp_handle_fits = (em_rsp_handle[HANDLE_W-1:NODE_AW] == {(HANDLE_W - NODE_AW) {1'b0}});
    end else begin : g_handle_full
      assign em_rsp_handle_fits = 1'b1;
    end
  endgenerate

  wire em_rsp_same_order = em_rsp_handle_fits &&
    (em_win_node[em_rsp_slot] == em_rsp_handle[NODE_AW-1:0]) &&
    (em_win_gen[em_rsp_slot] == em_rsp_gen);
  // A held entry has had its reply, so a second one is a protocol error
  wire em_rsp_hit = em_rsp_valid && em_win_open[em_rsp_slot] && !em_win_held[em_rsp_slot] &&
    em_rsp_same_tag && em_rsp_same_order;
  wire em_rsp_abandoned = em_rsp_valid && !em_win_open[em_rsp_slot] &&
    em_win_abandoned[em_rsp_slot] && em_rsp_same_tag;
  wire em_rsp_to_unlink = em_rsp_hit && em_rsp_accept && em_win_amended[em_rsp_slot] && !au_hold;

  // Event arrivals and settles
  // The reply is registered, so arrivals up to its own handshake cycle are
  // em_evt_count plus the registered arrival pulse.
  reg [EVT_COUNT_W-1:0] em_evt_count;
  reg [EVT_COUNT_W-1:0] em_settle_count;
  reg em_evt_balanced;
  wire [EVT_COUNT_W-1:0] em_evt_target = em_evt_count + {{(EVT_COUNT_W - 1) {1'b0}}, em_evt_arrived};

  // em_evt_balanced is set when every arrival counted in em_evt_target has
  // settled. We decide it a cycle ahead from the unregistered arrival and the
  // settle pulse, which keeps the count adders off the request path.
  wire [EVT_COUNT_W-1:0] em_evt_target_next = em_evt_target +
    {{(EVT_COUNT_W - 1) {1'b0}}, em_evt_arriving};
  wire [EVT_COUNT_W-1:0] em_settle_next = em_settle_count +
    {{(EVT_COUNT_W - 1) {1'b0}}, fe_evt_settled};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_evt_count <= {EVT_COUNT_W{1'b0}};
      em_settle_count <= {EVT_COUNT_W{1'b0}};
      em_evt_balanced <= 1'b1;
    end else begin
      em_evt_count <= em_evt_target;
      em_settle_count <= em_settle_next;
      em_evt_balanced <= (em_evt_target_next == em_settle_next);
    end
  end

  assign em_win_pending = em_evt_count - em_settle_count;

  // Held stale-rejects, oldest first
  reg [WIN_BITS-1:0] em_held_slot[0:WINDOW-1];
  reg [EVT_COUNT_W-1:0] em_held_target[0:WINDOW-1];
  reg [WIN_BITS-1:0] em_held_rd;
  reg [WIN_BITS-1:0] em_held_wr;
  reg em_release;
  reg [WINDOW-1:0] em_release_entry;

  wire em_held_any = (em_win_held_count != {(WIN_BITS + 1) {1'b0}});

  // Releases are decided a cycle ahead, from the settle count with this
  // cycle's pulse and against the entry that will be at the head after this
  // cycle's release. An entry written in this cycle waits one more, so the
  // FIFO read never meets its own write.
  wire [WIN_BITS-1:0] em_release_rd = em_held_rd + {{(WIN_BITS - 1) {1'b0}}, em_release};
  wire em_release_waiting = (em_win_held_count > {{WIN_BITS{1'b0}}, em_release});
  wire [WIN_BITS-1:0] em_release_next_slot = em_held_slot[em_release_rd];
  wire [EVT_COUNT_W-1:0] em_release_past = em_settle_next - em_held_target[em_release_rd];
  wire em_release_next = em_release_waiting && !em_release_past[EVT_COUNT_W-1] && !em_win_abandon;

  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_release <= 1'b0;
      em_release_entry <= {WINDOW{1'b0}};
    end else begin
      em_release <= em_release_next;
      for (r = 0; r < WINDOW; r = r + 1) begin
        em_release_entry[r] <= em_release_next && (em_release_next_slot == r[WIN_BITS-1:0]);
      end
    end
  end

  // With nothing held and every earlier event settled, a stale-reject closes
  // at once.
  wire em_rsp_settled = !em_held_any && em_evt_balanced;
  wire em_rsp_now = em_rsp_accept || em_rsp_settled;
  wire em_rsp_close = em_rsp_hit && em_rsp_now;
  wire em_rsp_hold = em_rsp_hit && !em_rsp_now && !em_win_abandon;

  assign em_win_accept = em_rsp_hit && em_rsp_accept;
  assign em_win_stale = (em_rsp_hit && !em_rsp_accept && em_rsp_settled) || em_release;
  assign em_win_protocol = em_rsp_valid && !em_rsp_hit && !em_rsp_abandoned;

  always @(posedge clk) begin
    if (em_rsp_hold) begin
      em_held_slot[em_held_wr]   <= em_rsp_slot;
      em_held_target[em_held_wr] <= em_evt_target;
    end
  end

  // Held replies ahead of the front-end operation at S5
  // An event after the reply can reach S5 before the events ahead of the
  // reply have settled, so every held entry keeps its target and the lookup
  // skips the entries that the operation's arrival count has reached. The
  // pipeline never stalls, so we follow the grant to S4 and register the
  // compare there. A hold that an operation comes after is made at least 12
  // cycles before its grant.
  reg [EVT_COUNT_W-1:0] em_win_target[0:WINDOW-1];
  reg [3:0] em_fe_stage;
  reg [EVT_COUNT_W-1:0] em_fe_stage_arrived[0:3];
  reg [WINDOW-1:0] em_win_passed;
  reg [WINDOW-1:0] em_win_passed_next;
  reg [EVT_COUNT_W-1:0] em_win_after[0:WINDOW-1];
  integer p;
  integer q;

  always @(posedge clk) begin
    if (em_rsp_hold) begin
      em_win_target[em_rsp_slot] <= em_evt_target;
    end
    em_fe_stage_arrived[0] <= fe_op_arrived;
    for (q = 1; q < 4; q = q + 1) begin
      em_fe_stage_arrived[q] <= em_fe_stage_arrived[q-1];
    end
  end

  always @(*) begin
    for (p = 0; p < WINDOW; p = p + 1) begin
      em_win_after[p] = em_fe_stage_arrived[3] - em_win_target[p];
      em_win_passed_next[p] = em_fe_stage[3] && em_win_held[p] && !em_win_after[p][EVT_COUNT_W-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_fe_stage   <= 4'b0000;
      em_win_passed <= {WINDOW{1'b0}};
    end else begin
      em_fe_stage   <= {em_fe_stage[2:0], le_fe_grant};
      em_win_passed <= em_win_passed_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_held_rd <= {WIN_BITS{1'b0}};
      em_held_wr <= {WIN_BITS{1'b0}};
      em_win_held_count <= {(WIN_BITS + 1) {1'b0}};
    end else if (em_win_abandon) begin
      em_held_rd <= {WIN_BITS{1'b0}};
      em_held_wr <= {WIN_BITS{1'b0}};
      em_win_held_count <= {(WIN_BITS + 1) {1'b0}};
    end else begin
      if (em_rsp_hold) begin
        em_held_wr <= em_held_wr + 1'b1;
      end
      if (em_release) begin
        em_held_rd <= em_held_rd + 1'b1;
      end
      em_win_held_count <= em_win_held_count + {{WIN_BITS{1'b0}}, em_rsp_hold} -
        {{WIN_BITS{1'b0}}, em_release};
    end
  end

  // Per-entry compares
  reg [WINDOW-1:0] em_win_close;
  reg [WINDOW-1:0] em_win_close_local;
  reg [WINDOW-1:0] em_win_q_hit;
  reg [WINDOW-1:0] em_win_kill_hit;
  reg [WINDOW-1:0] em_win_busy_next;
  reg [WINDOW-1:0] em_win_check_hit;

  always @(*) begin
    for (i = 0; i < WINDOW; i = i + 1) begin
      em_win_close[i] = (em_rsp_close && (em_rsp_slot == i[WIN_BITS-1:0])) || em_release_entry[i];

      // The liveness lookup feeds the list engine's S5, so each entry repeats
      // the reply match on its own fields instead of waiting for the muxed
      // em_rsp_hit. In an open entry it equals em_win_close.
      em_win_close_local[i] = (em_rsp_valid && (em_rsp_slot == i[WIN_BITS-1:0]) &&
        !em_win_held[i] && em_rsp_now && em_win_tag_match[i] && em_rsp_handle_fits &&
        (em_win_node[i] == em_rsp_handle[NODE_AW-1:0]) && (em_win_gen[i] == em_rsp_gen)) ||
        em_release_entry[i];
      em_win_q_hit[i] = em_win_open[i] && !em_win_killed[i] && !em_win_amended[i] &&
        !em_win_gone[i] && !em_win_passed[i] && !em_win_close_local[i] && (em_win_node[i] == le_q_node) &&
        (le_q_any_gen || (em_win_gen[i] == le_q_gen));
      em_win_kill_hit[i] = le_kill_valid && em_win_open[i] && !em_win_killed[i] &&
        !em_win_amended[i] && !em_win_close[i] && (em_win_node[i] == le_kill_node) &&
        (em_win_gen[i] == le_kill_gen);
      // An entry waiting for its UNLINK stays busy through the grant cycle,
      // which keeps the grant away from TVALID.
      em_win_busy_next[i] = !em_win_abandon && ((em_win_open[i] && !em_win_close[i]) ||
        (em_win_close[i] && em_rsp_to_unlink) || (em_win_unlink[i] && !au_hold));
      em_win_check_hit[i] = em_win_busy_next[i] && (em_win_node[i] == em_win_check_node) &&
        (em_win_gen[i] == em_win_check_gen);
    end
  end

  assign em_win_live = |em_win_q_hit;
  assign em_win_tag_busy = em_win_busy_next[em_win_check_slot];
  assign em_win_collide = |em_win_check_hit;

  // Lowest entry waiting for its UNLINK
  always @(*) begin
    em_unlink_slot = {WIN_BITS{1'b0}};
    for (j = WINDOW - 1; j >= 0; j = j - 1) begin
      if (em_win_unlink[j]) begin
        em_unlink_slot = j[WIN_BITS-1:0];
      end
    end
  end

  assign em_unlink_valid = |em_win_unlink && !au_hold;
  assign em_unlink_node  = em_win_node[em_unlink_slot];
  assign em_unlink_gen   = em_win_gen[em_unlink_slot];

  // Entries waiting for their UNLINK, by handle
  // The front end issues an INSERT on such a handle behind an UNLINK of its
  // own, so the INSERT never has to wait for ours. Once that UNLINK has been
  // granted the entry is left out here, which leaves at most one match for
  // a handle and lets the one-hot select below stand as an OR.
  reg [WINDOW-1:0] em_win_reuse_hit;
  integer u;

  always @(*) begin
    em_reuse_gen  = {GEN_W{1'b0}};
    em_reuse_slot = {WIN_BITS{1'b0}};
    for (u = 0; u < WINDOW; u = u + 1) begin
      em_win_reuse_hit[u] = em_win_unlink[u] && !em_win_reused[u] &&
        (em_win_node[u] == fe_reuse_node);
      em_reuse_gen = em_reuse_gen | ({GEN_W{em_win_reuse_hit[u]}} & em_win_gen[u]);
      em_reuse_slot = em_reuse_slot | ({WIN_BITS{em_win_reuse_hit[u]}} & u[WIN_BITS-1:0]);
    end
  end

  assign em_reuse_hit = |em_win_reuse_hit;

  // Accepted refiled orders
  // An accept of an amended entry deletes the order at the book, but its
  // refiled copy may already be popped, or be popped before the UNLINK gets
  // to S5. Such a second request is still sent, so we only mark it gone and
  // keep it out of the liveness lookup, which lets an INSERT reuse the handle.
  // The accept is registered and then marks every copy in the prefetch
  // queue, the request register and the window. A POP that writes the
  // prefetch queue later is compared against the entries whose UNLINK waits
  // and against the UNLINKs on their way to S5.
  // A granted UNLINK frees its tag, and the next request can overwrite the
  // entry before an older POP comes back. The UNLINK therefore takes its own
  // handle and generation down the pipeline instead of its slot.
  reg [NODE_AW-1:0] em_flight_node[1:3];
  reg [GEN_W-1:0] em_flight_gen[1:3];
  reg [4:1] em_flight_valid;
  integer f;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_gone_valid   <= 1'b0;
      em_flight_valid <= 4'b0000;
    end else begin
      em_gone_valid   <= em_rsp_to_unlink;
      em_flight_valid <= {em_flight_valid[3:1], em_unlink_take};
    end
  end

  always @(posedge clk) begin
    if (em_rsp_to_unlink) begin
      em_gone_node <= em_rsp_handle[NODE_AW-1:0];
      em_gone_gen  <= em_rsp_gen;
    end
    em_flight_node[1] <= em_unlink_take_node;
    em_flight_gen[1]  <= em_unlink_take_gen;
    for (f = 2; f <= 3; f = f + 1) begin
      em_flight_node[f] <= em_flight_node[f-1];
      em_flight_gen[f]  <= em_flight_gen[f-1];
    end
  end

  // Gone check of a POP result
  // The POP result comes late in its S5 cycle, so we compare the POP at S4
  // with every entry and with each flight stage as it will stand at S5, and
  // register the matches. The last flight stage is therefore compared while
  // it is the third and keeps only its valid bit. At S5 only the unlink and
  // flight valid flags of that cycle are applied. An entry bound in between
  // has its unlink flag cleared by the bind, so a match left from its old
  // request never counts.
  reg [WINDOW-1:0] em_win_gone_match;
  reg [4:1] em_flight_gone_match;
  integer g;

  always @(posedge clk) begin
    for (g = 0; g < WINDOW; g = g + 1) begin
      em_win_gone_match[g] <= (em_win_node[g] == em_win_gone_node_s4) &&
        (em_win_gen[g] == em_win_gone_gen_s4);
    end
    em_flight_gone_match[1] <= (em_unlink_take_node == em_win_gone_node_s4) &&
      (em_unlink_take_gen == em_win_gone_gen_s4);
    for (g = 2; g <= 4; g = g + 1) begin
      em_flight_gone_match[g] <= (em_flight_node[g-1] == em_win_gone_node_s4) &&
        (em_flight_gen[g-1] == em_win_gone_gen_s4);
    end
  end

  assign em_win_gone_hit = |(em_win_unlink & em_win_gone_match) ||
    |(em_flight_valid & em_flight_gone_match);

  // Entry data
  always @(posedge clk) begin
    if (em_win_bind) begin
      em_win_node[em_bind_slot] <= em_win_bind_node;
      em_win_gen[em_bind_slot]  <= em_win_bind_gen;
    end
  end

  // Entry flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_win_open <= {WINDOW{1'b0}};
      em_win_unlink <= {WINDOW{1'b0}};
      em_win_killed <= {WINDOW{1'b0}};
      em_win_amended <= {WINDOW{1'b0}};
      em_win_abandoned <= {WINDOW{1'b0}};
      em_win_held <= {WINDOW{1'b0}};
      em_win_gone <= {WINDOW{1'b0}};
      em_win_reused <= {WINDOW{1'b0}};
    end else begin
      for (k = 0; k < WINDOW; k = k + 1) begin
        if (em_gone_valid && em_win_open[k] && (em_win_node[k] == em_gone_node) &&
            (em_win_gen[k] == em_gone_gen)) begin
          em_win_gone[k] <= 1'b1;
        end
        if (em_win_close[k]) begin
          em_win_open[k]   <= 1'b0;
          em_win_held[k]   <= 1'b0;
          em_win_unlink[k] <= em_rsp_to_unlink && (em_rsp_slot == k[WIN_BITS-1:0]);
        end
        if (em_rsp_hold && (em_rsp_slot == k[WIN_BITS-1:0])) begin
          em_win_held[k] <= 1'b1;
        end
        if (em_win_kill_hit[k]) begin
          em_win_killed[k]  <= !le_kill_amend;
          em_win_amended[k] <= le_kill_amend;
        end
        if (em_unlink_take && (em_unlink_take_slot == k[WIN_BITS-1:0])) begin
          em_win_unlink[k] <= 1'b0;
        end
        // Our UNLINK may have freed the tag already, and the mark must not
        // land on the next request bound to it.
        if (fe_reused && (fe_reused_slot == k[WIN_BITS-1:0]) && em_win_unlink[k]) begin
          em_win_reused[k] <= 1'b1;
        end
        if (em_rsp_abandoned && (em_rsp_slot == k[WIN_BITS-1:0])) begin
          em_win_abandoned[k] <= 1'b0;
        end
      end

      // Accepts during the hold issue no UNLINK, the snapshot relinks the truth
      if (au_hold) begin
        em_win_unlink <= {WINDOW{1'b0}};
      end

      if (em_win_abandon) begin
        em_win_abandoned <= em_win_abandoned | (em_win_open & ~em_win_close & ~em_win_held);
        em_win_open <= {WINDOW{1'b0}};
        em_win_unlink <= {WINDOW{1'b0}};
        em_win_held <= {WINDOW{1'b0}};
      end

      if (em_win_bind) begin
        em_win_open[em_bind_slot] <= 1'b1;
        em_win_unlink[em_bind_slot] <= 1'b0;
        em_win_killed[em_bind_slot] <= em_win_bind_killed;
        em_win_amended[em_bind_slot] <= em_win_bind_amended;
        em_win_abandoned[em_bind_slot] <= 1'b0;
        em_win_held[em_bind_slot] <= 1'b0;
        em_win_gone[em_bind_slot] <= em_win_bind_gone;
        em_win_reused[em_bind_slot] <= 1'b0;
      end
    end
  end

  // Outstanding requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_win_level <= {(WIN_BITS + 1) {1'b0}};
    end else if (em_win_abandon) begin
      em_win_level <= {{WIN_BITS{1'b0}}, em_win_bind};
    end else begin
      em_win_level <= em_win_level + {{WIN_BITS{1'b0}}, em_win_bind} -
        {{WIN_BITS{1'b0}}, em_rsp_close} - {{WIN_BITS{1'b0}}, em_release};
    end
  end

endmodule
