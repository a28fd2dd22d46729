// Bound checker for the session and date manager
// Assertions are gated by rst_n, which the design uses as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module mg_session_checker (
    clk,
    rst_n,
    le_iss_valid,
    le_iss_code,
    le_iss_list,
    le_iss_key,
    em_pool_ret_valid,
    em_pool_ret_list,
    rg_date_we,
    ss_open,
    ss_bucket_list,
    ss_ring_list,
    ss_date,
    ss_pool_free,
    ss_free_list,
    ss_free_head,
    ss_overdue_take,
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

  // The checker reads only a part of the shared set.
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic le_iss_valid;
  input logic [LOP_W-1:0] le_iss_code;
  input logic [SESS_BITS-1:0] le_iss_list;
  input logic [DATE_W-1:0] le_iss_key;
  input logic em_pool_ret_valid;
  input logic [LIST_W-1:0] em_pool_ret_list;
  input logic rg_date_we;
  input logic [SESSIONS-1:0] ss_open;
  input logic [SESSIONS*LIST_W-1:0] ss_bucket_list;
  input logic [DATES*LIST_W-1:0] ss_ring_list;
  input logic [DATE_W-1:0] ss_date;
  input logic [POOL_BITS:0] ss_pool_free;
  input logic [POOL_SIZE*LIST_W-1:0] ss_free_list;
  input logic [POOL_BITS-1:0] ss_free_head;
  input logic ss_overdue_take;
  input logic [SESSIONS-1:0] ss_reopen_valid;
  input logic [SESSIONS*DATE_W-1:0] ss_reopen_age;
  input logic [SESSIONS-1:0] ss_prev_valid;
  input logic [SESSIONS*LIST_W-1:0] ss_prev_list;
  input logic [SESSIONS-1:0] ss_prev_dated;
  input logic [SESSIONS*DATE_W-1:0] ss_prev_age;

  localparam BOUND_COUNT = SESSIONS + DATES;

  function automatic logic in_pool(input logic [LIST_W-1:0] list);
    return (int'(list) >= LIST_POOL_BASE) && (int'(list) < LIST_COUNT);
  endfunction

  function automatic logic [POOL_BITS-1:0] pool_index(input logic [LIST_W-1:0] list);
    return POOL_BITS'(list - LIST_W'(LIST_POOL_BASE));
  endfunction

  logic past_valid;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  // Issued commands
  wire close = le_iss_valid && (le_iss_code == LOP_CLOSE);
  wire roll = le_iss_valid && (le_iss_code == LOP_ROLL);
  wire [SESS_BITS-1:0] close_bucket = le_iss_list;
  wire [SESS_BITS-1:0] roll_bucket = le_iss_list;
  wire [DATE_BITS-1:0] roll_slot = le_iss_key[DATE_BITS-1:0];
  wire [LIST_W-1:0] close_list = ss_bucket_list[close_bucket*LIST_W+:LIST_W];
  wire [LIST_W-1:0] roll_ring_list = ss_ring_list[roll_slot*LIST_W+:LIST_W];

  logic [SESS_BITS:0] closed_count;
  always_comb begin
    closed_count = '0;
    for (int bucket = 0; bucket < SESSIONS; bucket++)
    closed_count += {SESS_BITS'(0), !ss_open[bucket]};
  end

  // Lists released by a CLOSE
  // A CLOSE releases its bucket's list at issue, to the close queue and then
  // the drain. The binding stays until the next ROLL, but the emitter may
  // return the list before that.
  logic [POOL_SIZE-1:0] released;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= '0;
    end else begin
      if (close && in_pool(close_list)) released[pool_index(close_list)] <= 1'b1;
      if (ss_overdue_take) released[pool_index(ss_free_list[ss_free_head*LIST_W+:LIST_W])] <= 1'b1;
      if (em_pool_ret_valid && in_pool(em_pool_ret_list))
        released[pool_index(em_pool_ret_list)] <= 1'b0;
    end
  end

  // Place of every pool list
  // An open bucket, a ring date, the free FIFO and the released set are the
  // places. A closed bucket's binding is not one, because its list is
  // released.
  logic [POOL_BITS+1:0] place_count[POOL_SIZE];
  logic [POOL_BITS+1:0] bind_count[POOL_SIZE];
  logic bound_outside;
  logic free_outside;
  always_comb begin
    bound_outside = 1'b0;
    free_outside  = 1'b0;
    for (int list = 0; list < POOL_SIZE; list++) begin
      place_count[list] = {(POOL_BITS + 1)'(0), released[list]};
      bind_count[list]  = '0;
    end
    for (int bucket = 0; bucket < SESSIONS; bucket++) begin
      logic [LIST_W-1:0] list;
      list = ss_bucket_list[bucket*LIST_W+:LIST_W];
      if (!in_pool(list)) bound_outside = 1'b1;
      else begin
        bind_count[pool_index(list)] += 1;
        if (ss_open[bucket]) place_count[pool_index(list)] += 1;
      end
    end
    for (int slot = 0; slot < DATES; slot++) begin
      logic [LIST_W-1:0] list;
      list = ss_ring_list[slot*LIST_W+:LIST_W];
      if (!in_pool(list)) bound_outside = 1'b1;
      else begin
        bind_count[pool_index(list)] += 1;
        place_count[pool_index(list)] += 1;
      end
    end
    for (int entry = 0; entry < POOL_SIZE; entry++) begin
      logic [POOL_BITS-1:0] index;
      logic [LIST_W-1:0] list;
      index = ss_free_head + POOL_BITS'(entry);
      list  = ss_free_list[index*LIST_W+:LIST_W];
      if (entry < int'(ss_pool_free)) begin
        if (!in_pool(list)) free_outside = 1'b1;
        else place_count[pool_index(list)] += 1;
      end
    end
  end

  // The results the properties read over the place counts and dates are
  // public, so that the simulator samples them and not a copy of every array
  // behind them.
  logic every_list_once /* verilator public_flat_rd */;
  logic no_list_bound_twice /* verilator public_flat_rd */;
  always_comb begin
    every_list_once = 1'b1;
    no_list_bound_twice = 1'b1;
    for (int list = 0; list < POOL_SIZE; list++) begin
      if (place_count[list] != 1) every_list_once = 1'b0;
      if (bind_count[list] > 1) no_list_bound_twice = 1'b0;
    end
  end

  logic [POOL_BITS+1:0] place_total;
  always_comb begin
    place_total = (POOL_BITS + 2)'(BOUND_COUNT) - (POOL_BITS + 2)'(closed_count);
    place_total += (POOL_BITS + 2)'(ss_pool_free) + (POOL_BITS + 2)'($countones(released));
  end

  wire returned_released = in_pool(em_pool_ret_list) && released[pool_index(em_pool_ret_list)];

  // History against the bindings
  // A previous list is one that a CLOSE released and the emitter has not
  // returned yet. A ROLL reopens exactly the closed buckets. The ages are
  // checked against dates we record ourselves at every ROLL.
  logic prev_released;
  logic prev_returned_only;
  logic reopen_ok;
  logic prev_moved_ok;
  logic ages_ok /* verilator public_flat_rd */;
  logic quiet_history;
  logic [SESSIONS-1:0] closed_q;
  logic [SESSIONS*LIST_W-1:0] bucket_list_q;
  logic [SESSIONS-1:0] reopen_valid_q;
  logic [SESSIONS-1:0] prev_valid_q;
  logic [SESSIONS*LIST_W-1:0] prev_list_q;
  logic roll_q;
  logic ret_valid_q;
  logic [LIST_W-1:0] ret_list_q;
  logic [DATE_W-1:0] reopen_date[SESSIONS];
  logic [DATE_W-1:0] prev_date[SESSIONS];

  always_ff @(posedge clk) begin
    closed_q <= ~ss_open;
    bucket_list_q <= ss_bucket_list;
    reopen_valid_q <= ss_reopen_valid;
    prev_valid_q <= ss_prev_valid;
    prev_list_q <= ss_prev_list;
    roll_q <= roll;
    ret_valid_q <= em_pool_ret_valid;
    ret_list_q <= em_pool_ret_list;
    for (int bucket = 0; bucket < SESSIONS; bucket++) begin
      if (roll && !ss_open[bucket]) begin
        prev_date[bucket]   <= reopen_date[bucket];
        reopen_date[bucket] <= le_iss_key;
      end
    end
  end

  always_comb begin
    prev_released = 1'b1;
    prev_returned_only = 1'b1;
    reopen_ok = 1'b1;
    prev_moved_ok = 1'b1;
    ages_ok = 1'b1;
    quiet_history = 1'b1;
    for (int bucket = 0; bucket < SESSIONS; bucket++) begin
      logic [LIST_W-1:0] list;
      list = ss_prev_list[bucket*LIST_W+:LIST_W];
      if (ss_prev_valid[bucket] && !(in_pool(list) && released[pool_index(list)]))
        prev_released = 1'b0;
      if (ss_reopen_valid[bucket] &&
          ss_reopen_age[bucket*DATE_W+:DATE_W] != DATE_W'(ss_date - reopen_date[bucket]))
        ages_ok = 1'b0;
      if (ss_prev_valid[bucket] && ss_prev_dated[bucket] &&
          ss_prev_age[bucket*DATE_W+:DATE_W] != DATE_W'(ss_date - prev_date[bucket]))
        ages_ok = 1'b0;
      if (roll_q && closed_q[bucket]) begin
        if (!ss_reopen_valid[bucket]) reopen_ok = 1'b0;
        if (list != bucket_list_q[bucket*LIST_W+:LIST_W] ||
            ss_prev_dated[bucket] != reopen_valid_q[bucket])
          prev_moved_ok = 1'b0;
      end else begin
        if (ss_reopen_valid[bucket] != reopen_valid_q[bucket] ||
            prev_valid_q[bucket] && list != prev_list_q[bucket*LIST_W+:LIST_W])
          quiet_history = 1'b0;
        if (prev_valid_q[bucket] && !ss_prev_valid[bucket] &&
            !(ret_valid_q && ret_list_q == prev_list_q[bucket*LIST_W+:LIST_W]))
          prev_returned_only = 1'b0;
        if (!prev_valid_q[bucket] && ss_prev_valid[bucket]) prev_returned_only = 1'b0;
      end
    end
  end

  wire [POOL_BITS:0] pop_count = roll ? (POOL_BITS + 1)'(closed_count) : '0;

  // Verible breaks every $past call across several lines, so the properties
  // below are laid out by hand.
  // verilog_format: off

  // Front end and emitter contract
  assume_roll_date : assume property (@(posedge clk)
    !rst_n || !past_valid || !roll || (le_iss_key == ss_date + 1'b1));
  assume_roll_closed : assume property (@(posedge clk)
    !rst_n || !past_valid || !roll || !ss_open[roll_bucket]);
  assume_roll_pool : assume property (@(posedge clk)
    !rst_n || !past_valid || (pop_count <= ss_pool_free));
  assume_close_open : assume property (@(posedge clk)
    !rst_n || !past_valid || !close || ss_open[close_bucket]);
  assume_return_released : assume property (@(posedge clk)
    !rst_n || !past_valid || !em_pool_ret_valid || returned_released);

  // Pool accounting
  assert_every_list_once : assert property (@(posedge clk)
    !rst_n || !past_valid || every_list_once);
  assert_place_total : assert property (@(posedge clk)
    !rst_n || !past_valid || (place_total == (POOL_BITS + 2)'(POOL_SIZE)));
  assert_no_list_bound_twice : assert property (@(posedge clk)
    !rst_n || !past_valid || no_list_bound_twice);
  assert_bound_in_pool : assert property (@(posedge clk)
    !rst_n || !past_valid || (!bound_outside && !free_outside));

  // Free FIFO level
  assert_free_no_overflow : assert property (@(posedge clk)
    !rst_n || !past_valid || (ss_pool_free <= (POOL_BITS + 1)'(POOL_SIZE - DATES)));
  assert_free_no_underflow : assert property (@(posedge clk)
    !rst_n || !past_valid || (pop_count <= ss_pool_free));
  assert_free_level : assert property (@(posedge clk)
    !rst_n || !past_valid || (ss_pool_free ==
      $past(ss_pool_free) + (POOL_BITS + 1)'($past(em_pool_ret_valid)) - $past(pop_count) - (POOL_BITS + 1)'($past(ss_overdue_take))));

  // Command effects
  assert_close_effect : assert property (@(posedge clk)
    !rst_n || !past_valid || !$past(close) || !ss_open[$past(close_bucket)]);
  assert_roll_open : assert property (@(posedge clk)
    !rst_n || !past_valid || !$past(roll) || (&ss_open));
  assert_roll_date : assert property (@(posedge clk)
    !rst_n || !past_valid || !$past(roll) || (ss_date == $past(le_iss_key)));
  assert_roll_splice : assert property (@(posedge clk)
    !rst_n || !past_valid || !$past(roll) ||
      (ss_bucket_list[$past(roll_bucket)*LIST_W+:LIST_W] == $past(roll_ring_list)));
  assert_quiet_open : assert property (@(posedge clk)
    !rst_n || !past_valid || $past(roll) || $past(close) || (ss_open == $past(ss_open)));
  assert_quiet_bindings : assert property (@(posedge clk)
    !rst_n || !past_valid || $past(roll) ||
      ((ss_bucket_list == $past(ss_bucket_list)) && (ss_ring_list == $past(ss_ring_list))));
  assert_quiet_date : assert property (@(posedge clk)
    !rst_n || !past_valid || $past(roll) || $past(rg_date_we) || (ss_date == $past(ss_date)));

  // Bucket history
  assert_prev_waiting : assert property (@(posedge clk)
    !rst_n || !past_valid || prev_released);
  assert_reopen : assert property (@(posedge clk)
    !rst_n || !past_valid || reopen_ok);
  assert_ages : assert property (@(posedge clk)
    !rst_n || !past_valid || ages_ok);
  assert_prev_moved : assert property (@(posedge clk)
    !rst_n || !past_valid || prev_moved_ok);
  assert_quiet_history : assert property (@(posedge clk)
    !rst_n || !past_valid || quiet_history);
  assert_prev_cleared_by_return : assert property (@(posedge clk)
    !rst_n || !past_valid || prev_returned_only);
  assert_history_reset : assert property (@(posedge clk)
    !rst_n || past_valid || (ss_reopen_valid == '0 && ss_prev_valid == '0));

  // verilog_format: on

endmodule

bind mg_session mg_session_checker #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_session_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .le_iss_valid     (le_iss_valid),
    .le_iss_code      (le_iss_code),
    .le_iss_list      (le_iss_list[SESS_BITS-1:0]),
    .le_iss_key       (le_iss_key[DATE_W-1:0]),
    .em_pool_ret_valid(em_pool_ret_valid),
    .em_pool_ret_list (em_pool_ret_list),
    .rg_date_we       (rg_date_we),
    .ss_open          (ss_open),
    .ss_bucket_list   (ss_bucket_list),
    .ss_ring_list     (ss_ring_list),
    .ss_date          (ss_date),
    .ss_pool_free     (ss_pool_free),
    .ss_free_list     (ss_free_list),
    .ss_free_head     (ss_free_head),
    .ss_overdue_take  (ss_overdue_take),
    .ss_reopen_valid  (ss_reopen_valid),
    .ss_reopen_age    (ss_reopen_age),
    .ss_prev_valid    (ss_prev_valid),
    .ss_prev_list     (ss_prev_list),
    .ss_prev_dated    (ss_prev_dated),
    .ss_prev_age      (ss_prev_age)
);
