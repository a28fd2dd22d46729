// Session and date manager.
// We keep the open bit and the pool list of every bucket, the pool list of
// every ring date and a FIFO of free pool lists, all in flops. CLOSE and ROLL
// change them at the edge where they issue, so every younger operation is
// validated and placed against the new bindings. A ROLL splices the ring list
// of the new date into its bucket and hands fresh lists to the other closed
// buckets and to the freed ring entry in the same cycle. A snapshot takes
// one more list from the FIFO as the overdue list, which the emitter drains
// first and returns like any other.
module mg_session (
    clk,
    rst_n,
    le_iss_valid,
    le_iss_src,
    le_iss_code,
    le_iss_list,
    le_iss_key,
    em_pool_ret_valid,
    em_pool_ret_list,
    rg_date_we,
    rg_date_wdata,
    fe_snap_begin,
    fe_snap_end,
    ss_open,
    ss_bucket_list,
    ss_ring_list,
    ss_date,
    ss_pool_free,
    ss_bucket_drained,
    ss_overdue_valid,
    ss_overdue_list,
    ss_reopen_valid,
    ss_reopen_age,
    ss_prev_valid,
    ss_prev_list,
    ss_prev_dated,
    ss_prev_age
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

  // issued operations
  // Only the front end issues CLOSE and ROLL, so the source is not decoded.
  // The list carries the bucket and the ROLL key the date, in their low bits.
  input le_iss_valid;
  input [LOP_W-1:0] le_iss_code;
  /* verilator lint_off UNUSEDSIGNAL */
  input [SRC_W-1:0] le_iss_src;
  input [LIST_W-1:0] le_iss_list;
  input [KEY_W-1:0] le_iss_key;
  /* verilator lint_on UNUSEDSIGNAL */

  // drained pool lists
  input em_pool_ret_valid;
  input [LIST_W-1:0] em_pool_ret_list;

  // date setting before the first enable
  input rg_date_we;
  input [DATE_W-1:0] rg_date_wdata;

  // snapshot markers
  input fe_snap_begin;
  input fe_snap_end;

  // bindings
  output [SESSIONS-1:0] ss_open;
  output [SESSIONS*LIST_W-1:0] ss_bucket_list;
  output [DATES*LIST_W-1:0] ss_ring_list;
  output [DATE_W-1:0] ss_date;
  output [POOL_BITS:0] ss_pool_free;
  output [SESSIONS-1:0] ss_bucket_drained;
  output ss_overdue_valid;
  output [LIST_W-1:0] ss_overdue_list;

  // bucket history
  output [SESSIONS-1:0] ss_reopen_valid;
  output [SESSIONS*DATE_W-1:0] ss_reopen_age;
  output [SESSIONS-1:0] ss_prev_valid;
  output [SESSIONS*LIST_W-1:0] ss_prev_list;
  output [SESSIONS-1:0] ss_prev_dated;
  output [SESSIONS*DATE_W-1:0] ss_prev_age;

  // Reset bindings
  localparam BUCKET_RESET_BASE = LIST_POOL_BASE;
  localparam RING_RESET_BASE = LIST_POOL_BASE + SESSIONS;
  localparam FREE_RESET_BASE = LIST_POOL_BASE + SESSIONS + DATES;
  localparam FREE_RESET_COUNT = POOL_SIZE - SESSIONS - DATES;
  localparam [POOL_BITS:0] FREE_RESET_LEVEL = FREE_RESET_COUNT;
  localparam [POOL_BITS-1:0] FREE_RESET_TAIL = FREE_RESET_COUNT;
  localparam RANK_W = SESS_BITS + 1;

  reg [SESSIONS-1:0] ss_open;
  reg [SESSIONS*LIST_W-1:0] ss_bucket_list;
  reg [DATES*LIST_W-1:0] ss_ring_list;
  reg [DATE_W-1:0] ss_date;
  reg [POOL_BITS:0] ss_pool_free;
  reg [POOL_SIZE*LIST_W-1:0] ss_free_list;
  reg [POOL_BITS-1:0] ss_free_head;
  reg [POOL_BITS-1:0] ss_free_tail;
  reg [SESSIONS-1:0] ss_bucket_drained;
  reg ss_overdue_valid;
  reg ss_overdue_held;
  reg [LIST_W-1:0] ss_overdue_list;
  reg [SESSIONS-1:0] ss_reopen_valid;
  reg [SESSIONS*DATE_W-1:0] ss_reopen_age;
  reg [SESSIONS-1:0] ss_prev_valid;
  reg [SESSIONS*LIST_W-1:0] ss_prev_list;
  reg [SESSIONS-1:0] ss_prev_dated;
  reg [SESSIONS*DATE_W-1:0] ss_prev_age;

  // Command decode
  wire ss_close = le_iss_valid & (le_iss_code == LOP_CLOSE);
  wire ss_roll = le_iss_valid & (le_iss_code == LOP_ROLL);
  wire [SESS_BITS-1:0] ss_close_bucket = le_iss_list[SESS_BITS-1:0];
  wire [SESS_BITS-1:0] ss_roll_target = le_iss_list[SESS_BITS-1:0];
  wire [DATE_W-1:0] ss_roll_date = le_iss_key[DATE_W-1:0];
  wire [DATE_BITS-1:0] ss_roll_slot = ss_roll_date[DATE_BITS-1:0];

  // Closed bucket ranks
  // Every closed bucket takes the free entry at head plus its rank among the
  // closed buckets. The ROLL bucket's entry goes to the ring instead, so the
  // ranks never depend on the late bucket number from the issue bus.
  wire [SESSIONS-1:0] ss_closed = ~ss_open;
  wire [(SESSIONS+1)*RANK_W-1:0] ss_rank;

  assign ss_rank[0+:RANK_W] = {RANK_W{1'b0}};

  genvar bucket;
  generate
    for (bucket = 0; bucket < SESSIONS; bucket = bucket + 1) begin : g_rank
      assign ss_rank[(bucket+1)*RANK_W+:RANK_W] = ss_rank[bucket*RANK_W+:RANK_W] +
        {{(RANK_W - 1) {1'b0}}, ss_closed[bucket]};
    end
  endgenerate

  wire [RANK_W-1:0] ss_closed_count = ss_rank[SESSIONS*RANK_W+:RANK_W];
  wire [POOL_BITS:0] ss_pop_count = {{(POOL_BITS - SESS_BITS) {1'b0}}, ss_closed_count};

  // Free list window at the head
  wire [SESSIONS*LIST_W-1:0] ss_window;

  genvar offset;
  generate
    for (offset = 0; offset < SESSIONS; offset = offset + 1) begin : g_window
      localparam [POOL_BITS-1:0] OFFSET = offset;
      wire [POOL_BITS-1:0] ss_index = ss_free_head + OFFSET;
      assign ss_window[offset*LIST_W+:LIST_W] = ss_free_list[ss_index*LIST_W+:LIST_W];
    end
  endgenerate

  // Fresh lists for closed buckets and the ring
  wire [SESSIONS*LIST_W-1:0] ss_fresh;

  generate
    for (bucket = 0; bucket < SESSIONS; bucket = bucket + 1) begin : g_fresh
      wire [SESS_BITS-1:0] ss_bucket_rank = ss_rank[bucket*RANK_W+:SESS_BITS];
      assign ss_fresh[bucket*LIST_W+:LIST_W] = ss_window[ss_bucket_rank*LIST_W+:LIST_W];
    end
  endgenerate

  wire [LIST_W-1:0] ss_ring_fresh = ss_fresh[ss_roll_target*LIST_W+:LIST_W];
  wire [LIST_W-1:0] ss_ring_due = ss_ring_list[ss_roll_slot*LIST_W+:LIST_W];

  // Open bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_open <= {SESSIONS{1'b1}};
    end else if (ss_roll) begin
      ss_open <= {SESSIONS{1'b1}};
    end else if (ss_close) begin
      ss_open[ss_close_bucket] <= 1'b0;
    end
  end

  // Bucket lists
  // A closed bucket keeps its binding until the next ROLL, although the
  // emitter may already have returned the drained list to the free FIFO.
  // Only a snapshot record places an order in a closed bucket, and never once
  // its list is back, so the stale binding is harmless.
  generate
    for (bucket = 0; bucket < SESSIONS; bucket = bucket + 1) begin : g_bucket
      localparam [LIST_W-1:0] RESET_LIST = BUCKET_RESET_BASE + bucket;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ss_bucket_list[bucket*LIST_W+:LIST_W] <= RESET_LIST;
        end else if (ss_roll & (ss_roll_target == bucket)) begin
          ss_bucket_list[bucket*LIST_W+:LIST_W] <= ss_ring_due;
        end else if (ss_roll & ss_closed[bucket]) begin
          ss_bucket_list[bucket*LIST_W+:LIST_W] <= ss_fresh[bucket*LIST_W+:LIST_W];
        end
      end
    end
  endgenerate

  // Ring lists
  genvar slot;
  generate
    for (slot = 0; slot < DATES; slot = slot + 1) begin : g_ring
      localparam [LIST_W-1:0] RESET_LIST = RING_RESET_BASE + slot;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ss_ring_list[slot*LIST_W+:LIST_W] <= RESET_LIST;
        end else if (ss_roll & (ss_roll_slot == slot)) begin
          ss_ring_list[slot*LIST_W+:LIST_W] <= ss_ring_fresh;
        end
      end
    end
  endgenerate

  // Free list FIFO entries
  genvar entry;
  generate
    for (entry = 0; entry < POOL_SIZE; entry = entry + 1) begin : g_free
      localparam [LIST_W-1:0] RESET_LIST = (entry < FREE_RESET_COUNT) ? FREE_RESET_BASE + entry : 0;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ss_free_list[entry*LIST_W+:LIST_W] <= RESET_LIST;
        end else if (em_pool_ret_valid & (ss_free_tail == entry)) begin
          ss_free_list[entry*LIST_W+:LIST_W] <= em_pool_ret_list;
        end
      end
    end
  endgenerate

  // Overdue list
  // A snapshot that follows a fault in an earlier snapshot keeps the list it
  // already holds. Once a SNAP_END has handed the list to the due queue, the
  // next snapshot takes a fresh one, and the old list is returned by the
  // emitter as usual.
  wire ss_pool_empty = ss_pool_free == {(POOL_BITS + 1) {1'b0}};
  wire ss_overdue_take = fe_snap_begin & ~ss_overdue_held & ~ss_pool_empty;
  wire ss_overdue_back = em_pool_ret_valid & (em_pool_ret_list == ss_overdue_list) &
    ~ss_overdue_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_overdue_valid <= 1'b0;
      ss_overdue_held  <= 1'b0;
      ss_overdue_list  <= {LIST_W{1'b0}};
    end else if (fe_snap_begin) begin
      if (ss_overdue_take) begin
        ss_overdue_valid <= 1'b1;
        ss_overdue_held  <= 1'b1;
        ss_overdue_list  <= ss_window[0+:LIST_W];
      end else if (~ss_overdue_held) begin
        ss_overdue_valid <= 1'b0;
      end
    end else if (fe_snap_end) begin
      ss_overdue_held <= 1'b0;
    end else if (ss_overdue_back) begin
      ss_overdue_valid <= 1'b0;
    end
  end

  // Drained closed buckets
  // A closed bucket whose list has come back from the emitter holds no due
  // orders any more, so a snapshot record for it goes to the overdue list.
  generate
    for (bucket = 0; bucket < SESSIONS; bucket = bucket + 1) begin : g_drained
      wire ss_returned = em_pool_ret_valid & ss_closed[bucket] &
        (em_pool_ret_list == ss_bucket_list[bucket*LIST_W+:LIST_W]);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ss_bucket_drained[bucket] <= 1'b0;
        end else if (ss_roll) begin
          ss_bucket_drained[bucket] <= 1'b0;
        end else if (ss_returned) begin
          ss_bucket_drained[bucket] <= 1'b1;
        end
      end
    end
  endgenerate

  // Free list pointers and level
  // A return may land in the cycle of a ROLL. It is written at the tail, above
  // every entry the ROLL reads, because the front end only rolls when the
  // level covers the closed buckets.
  wire [POOL_BITS:0] ss_push_count = {{POOL_BITS{1'b0}}, em_pool_ret_valid};
  wire [POOL_BITS:0] ss_taken = ss_roll ? ss_pop_count : {{POOL_BITS{1'b0}}, ss_overdue_take};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_free_head <= {POOL_BITS{1'b0}};
      ss_free_tail <= FREE_RESET_TAIL;
      ss_pool_free <= FREE_RESET_LEVEL;
    end else begin
      if (ss_roll) begin
        ss_free_head <= ss_free_head + ss_pop_count[POOL_BITS-1:0];
      end else if (ss_overdue_take) begin
        ss_free_head <= ss_free_head + 1'b1;
      end
      if (em_pool_ret_valid) begin
        ss_free_tail <= ss_free_tail + 1'b1;
      end
      ss_pool_free <= ss_pool_free + ss_push_count - ss_taken;
    end
  end

  // Current date
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_date <= {DATE_W{1'b0}};
    end else if (ss_roll) begin
      ss_date <= ss_roll_date;
    end else if (rg_date_we) begin
      ss_date <= rg_date_wdata;
    end
  end

  // Bucket history
  // A ROLL reopens every closed bucket. The bucket keeps the date of that
  // ROLL, and the list it held before, with that list's own reopen date, for
  // as long as the list has not come back from the emitter. A snapshot record
  // older than the reopening is filed into that previous list. Both dates are
  // kept as their distance back from D, which the placement compares
  // directly. Once a bucket has reopened only a ROLL moves D, because DATE
  // is written only before the first enable, so every age steps by one.
  generate
    for (bucket = 0; bucket < SESSIONS; bucket = bucket + 1) begin : g_history
      wire [LIST_W-1:0] ss_current = ss_bucket_list[bucket*LIST_W+:LIST_W];
      wire [LIST_W-1:0] ss_previous = ss_prev_list[bucket*LIST_W+:LIST_W];
      wire ss_current_back = em_pool_ret_valid & (em_pool_ret_list == ss_current);
      wire ss_previous_back = em_pool_ret_valid & (em_pool_ret_list == ss_previous);
      wire ss_reopen = ss_roll & ss_closed[bucket];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ss_reopen_valid[bucket] <= 1'b0;
          ss_prev_valid[bucket]   <= 1'b0;
          ss_prev_dated[bucket]   <= 1'b0;
        end else if (ss_reopen) begin
          ss_reopen_valid[bucket] <= 1'b1;
          ss_prev_valid[bucket]   <= ~ss_bucket_drained[bucket] & ~ss_current_back;
          ss_prev_dated[bucket]   <= ss_reopen_valid[bucket];
        end else if (ss_previous_back) begin
          ss_prev_valid[bucket] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (ss_reopen) begin
          ss_reopen_age[bucket*DATE_W+:DATE_W] <= {DATE_W{1'b0}};
          ss_prev_list[bucket*LIST_W+:LIST_W]  <= ss_current;
          ss_prev_age[bucket*DATE_W+:DATE_W]   <= ss_reopen_age[bucket*DATE_W+:DATE_W] + 1'b1;
        end else if (ss_roll) begin
          ss_reopen_age[bucket*DATE_W+:DATE_W] <= ss_reopen_age[bucket*DATE_W+:DATE_W] + 1'b1;
          ss_prev_age[bucket*DATE_W+:DATE_W]   <= ss_prev_age[bucket*DATE_W+:DATE_W] + 1'b1;
        end
      end
    end
  endgenerate

endmodule
