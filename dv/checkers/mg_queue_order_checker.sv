// Queue order and find-next-set checkers, the simulation side of dv/formal

// The checkers and their binds share one file, and disable iff samples the
// asynchronous reset.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off SYNCASYNCNET */

// The unit assumptions of the formal proofs are asserted here, on the logic
// around each unit.
module mg_skid_queue_order_checker #(
    parameter WIDTH   = 1,
    parameter DEPTH   = 15,
    parameter LEVEL_W = 5,
    parameter PTR_W   = 4
) (
    input logic clk,
    input logic rst_n,
    input logic fe_push,
    input logic [WIDTH-1:0] fe_push_data,
    input logic fe_pop,
    input logic fe_head_valid,
    input logic [WIDTH-1:0] fe_head_data,
    input logic [LEVEL_W-1:0] mem_count,
    input logic [PTR_W-1:0] rd_ptr,
    input logic [PTR_W-1:0] wr_ptr
);
  localparam MEM_DEPTH = DEPTH - 1;
  localparam COUNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] model[DEPTH];
  logic [COUNT_W-1:0] model_count;

  wire [COUNT_W-1:0] model_after_pop = model_count - COUNT_W'(fe_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_count <= '0;
    else model_count <= model_after_pop + COUNT_W'(fe_push);
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (fe_pop && i < DEPTH - 1) model[i] <= model[i+1];
      if (fe_push && i == int'(model_after_pop)) model[i] <= fe_push_data;
    end
  end

  // Model entries and the design values read from its own arrays are kept in
  // public variables, so that the simulator samples them for the properties
  // and not a copy of every array behind them.
  wire [WIDTH-1:0] model_head /* verilator public_flat_rd */ = model[0];

  skid_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fe_pop |-> fe_head_valid);
  skid_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_push && !fe_pop |-> model_count < COUNT_W'(DEPTH));
  skid_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fe_head_valid == (model_count != 0));
  skid_head_order :
  assert property (@(posedge clk) disable iff (!rst_n) fe_head_valid |-> fe_head_data == model_head);
  skid_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    model_count == COUNT_W'(mem_count) + COUNT_W'(fe_head_valid));
  skid_mem_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) mem_count != 0 |-> fe_head_valid);
  skid_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(rd_ptr) < MEM_DEPTH && int'(wr_ptr) == (int'(rd_ptr) + int'(mem_count)) % MEM_DEPTH);

endmodule

module mg_due_queue_order_checker #(
    parameter LIST_W = 5,
    parameter DUE_AW = 4,
    parameter L1_BASE = 4
) (
    input logic clk,
    input logic rst_n,
    input logic le_due_push,
    input logic [LIST_W-1:0] le_due_list,
    input logic em_due_front,
    input logic [LIST_W-1:0] em_due_front_list,
    input logic em_due_pop,
    input logic [LIST_W-1:0] em_due_head,
    input logic em_due_retire,
    input logic em_due_rewind,
    input logic em_due_taken,
    input logic [LIST_W-1:0] em_due_oldest_list,
    input logic [DUE_AW:0] em_due_count,
    input logic [DUE_AW:0] em_due_held,
    input logic [DUE_AW:0] em_due_l0_count,
    input logic [DUE_AW-1:0] ret_ptr,
    input logic [DUE_AW-1:0] rd_ptr,
    input logic [DUE_AW-1:0] wr_ptr
);
  localparam DEPTH = 1 << DUE_AW;

  // Unretired lists from the oldest, the first model_taken checked out
  logic [LIST_W-1:0] model[DEPTH];
  logic [DUE_AW:0] model_held;
  logic [DUE_AW:0] model_taken;
  logic [DUE_AW:0] model_l0 /* verilator public_flat_rd */;

  wire [DUE_AW:0] model_count = model_held - model_taken;
  wire [DUE_AW:0] model_kept = model_held - em_due_retire + em_due_front;

  always_comb begin
    model_l0 = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < int'(model_held) && int'(model[i]) < L1_BASE) model_l0 = model_l0 + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_held  <= '0;
      model_taken <= '0;
    end else begin
      model_held <= model_kept + le_due_push;
      if (em_due_rewind || em_due_front) model_taken <= '0;
      else model_taken <= model_taken - em_due_retire + em_due_pop;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (le_due_push && i == int'(model_kept)) model[i] <= le_due_list;
      else if (em_due_front) model[i] <= i == 0 ? em_due_front_list : model[(i+DEPTH-1)%DEPTH];
      else if (em_due_retire && i < DEPTH - 1) model[i] <= model[i+1];
    end
  end

  // Public for the same reason as in the skid queue checker
  wire [LIST_W-1:0] model_oldest /* verilator public_flat_rd */ = model[0];
  wire [LIST_W-1:0] model_next /* verilator public_flat_rd */ = model[model_taken[DUE_AW-1:0]];
  wire [LIST_W-1:0] due_head /* verilator public_flat_rd */ = em_due_head;
  wire [LIST_W-1:0] due_oldest /* verilator public_flat_rd */ = em_due_oldest_list;

  due_order_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    em_due_pop |-> model_count != 0 || le_due_push);
  due_order_retire_taken :
  assert property (@(posedge clk) disable iff (!rst_n) em_due_retire |-> model_taken != 0);
  due_order_one_end :
  assert property (@(posedge clk) disable iff (!rst_n) !(em_due_pop && em_due_front));
  due_order_front_no_retire :
  assert property (@(posedge clk) disable iff (!rst_n) !(em_due_retire && em_due_front));
  due_order_front_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
    em_due_front |-> int'(em_due_front_list) >= L1_BASE);
  due_order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(model_held) + int'(le_due_push) + int'(em_due_front) - int'(em_due_retire) <= DEPTH);
  due_order_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    due_head == (model_count != 0 ? model_next : le_due_list));
  due_order_count :
  assert property (@(posedge clk) disable iff (!rst_n) em_due_count == model_count);
  due_order_held :
  assert property (@(posedge clk) disable iff (!rst_n) em_due_held == model_held);
  due_order_taken :
  assert property (@(posedge clk) disable iff (!rst_n) em_due_taken == (model_taken != 0));
  due_order_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    model_held != 0 |-> due_oldest == model_oldest);
  due_order_l0_count :
  assert property (@(posedge clk) disable iff (!rst_n) em_due_l0_count == model_l0);
  due_order_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_ptr == DUE_AW'(ret_ptr + model_taken) && wr_ptr == DUE_AW'(ret_ptr + model_held));

endmodule

module mg_prefetch_order_checker #(
    parameter NODE_AW = 16,
    parameter GEN_W = 8,
    parameter CLASS_W = 2,
    parameter KEY_W = 32,
    parameter DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic em_pf_fill,
    input logic em_pf_write,
    input logic [NODE_AW-1:0] em_pf_write_node,
    input logic [GEN_W-1:0] em_pf_write_gen,
    input logic [CLASS_W-1:0] em_pf_write_class,
    input logic [KEY_W-1:0] em_pf_write_key,
    input logic em_pf_write_gone,
    input logic em_pf_take,
    input logic em_pf_abandon,
    input logic em_pf_ready,
    input logic [NODE_AW-1:0] em_pf_head_node,
    input logic [GEN_W-1:0] em_pf_head_gen,
    input logic [CLASS_W-1:0] em_pf_head_class,
    input logic [KEY_W-1:0] em_pf_head_key,
    input logic em_pf_head_gone,
    input logic [$clog2(DEPTH):0] em_pf_used,
    input logic em_pf_remove,
    input logic le_kill_valid,
    input logic [NODE_AW-1:0] le_kill_node,
    input logic [GEN_W-1:0] le_kill_gen,
    input logic em_pf_killed,
    input logic em_pf_reuse,
    input logic [NODE_AW-1:0] le_q_node,
    input logic em_gone_valid,
    input logic [NODE_AW-1:0] em_gone_node,
    input logic [GEN_W-1:0] em_gone_gen,
    input logic [$clog2(DEPTH)-1:0] rd_ptr,
    input logic [$clog2(DEPTH)-1:0] wr_ptr
);
  localparam AW = $clog2(DEPTH);
  localparam WORD_W = NODE_AW + GEN_W + CLASS_W + KEY_W;

  logic [WORD_W-1:0] model[DEPTH];
  logic [DEPTH-1:0] model_alive;
  logic [DEPTH-1:0] model_gone;
  logic [AW:0] model_count;
  logic [DEPTH-1:0] model_kill /* verilator public_flat_rd */;
  logic [DEPTH-1:0] model_gone_now;
  logic [DEPTH-1:0] model_drop;

  // A kill drops the entry of its order, and a LINK on a handle drops the
  // gone copies of that handle without counting them.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      model_kill[i] = le_kill_valid && i < int'(model_count) && model_alive[i] &&
        model[i][WORD_W-1-:NODE_AW+GEN_W] == {le_kill_node, le_kill_gen};
      model_gone_now[i] = model_gone[i] ||
        (em_gone_valid && model[i][WORD_W-1-:NODE_AW+GEN_W] == {em_gone_node, em_gone_gen});
      model_drop[i] = model_kill[i] || (em_pf_reuse && i < int'(model_count) && model_alive[i] &&
        model_gone[i] && model[i][WORD_W-1-:NODE_AW] == le_q_node);
    end
  end

  wire model_ready = model_count != 0 && model_alive[0] && !model_drop[0];
  wire model_remove = model_count != 0 && (!model_alive[0] || model_drop[0] || em_pf_take);
  wire [AW:0] model_kept = model_count - (AW + 1)'(model_remove);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= '0;
      model_alive <= '0;
    end else if (em_pf_abandon) begin
      model_count <= '0;
      model_alive <= '0;
    end else begin
      model_count <= model_kept + (AW + 1)'(em_pf_write);
      for (int i = 0; i < DEPTH; i++) begin
        if (em_pf_write && i == int'(model_kept)) model_alive[i] <= 1'b1;
        else if (model_remove)
          model_alive[i] <= i < DEPTH - 1 && model_alive[(i+1)%DEPTH] &&
            !model_drop[(i+1)%DEPTH] && i + 1 < int'(model_count);
        else model_alive[i] <= model_alive[i] && !model_drop[i] && i < int'(model_count);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (em_pf_write && i == int'(model_kept)) begin
        model[i] <= {em_pf_write_node, em_pf_write_gen, em_pf_write_class, em_pf_write_key};
        model_gone[i] <= em_pf_write_gone;
      end else if (model_remove && i < DEPTH - 1) begin
        model[i] <= model[i+1];
        model_gone[i] <= model_gone_now[i+1];
      end else begin
        model_gone[i] <= model_gone_now[i];
      end
    end
  end

  // Public for the same reason as in the skid queue checker
  wire [WORD_W-1:0] model_head /* verilator public_flat_rd */ = model[0];
  wire [WORD_W-1:0] head_word /* verilator public_flat_rd */ =
    {em_pf_head_node, em_pf_head_gen, em_pf_head_class, em_pf_head_key};
  wire killed /* verilator public_flat_rd */ = em_pf_killed;
  wire model_head_gone /* verilator public_flat_rd */ = model_gone_now[0];

  prefetch_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) em_pf_take |-> em_pf_ready);
  prefetch_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    em_pf_write |-> em_pf_fill && int'(model_kept) < DEPTH && !em_pf_abandon);
  prefetch_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n) em_pf_fill |-> int'(model_kept) < DEPTH);
  prefetch_count :
  assert property (@(posedge clk) disable iff (!rst_n) em_pf_used == model_count);
  prefetch_ready :
  assert property (@(posedge clk) disable iff (!rst_n) em_pf_ready == model_ready);
  prefetch_remove :
  assert property (@(posedge clk) disable iff (!rst_n) em_pf_remove == model_remove);
  prefetch_head_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    em_pf_ready |-> head_word == model_head);
  prefetch_head_gone :
  assert property (@(posedge clk) disable iff (!rst_n)
    em_pf_ready |-> em_pf_head_gone == model_head_gone);
  prefetch_killed :
  assert property (@(posedge clk) disable iff (!rst_n) killed == (model_kill != 0));
  prefetch_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ptr == AW'(rd_ptr + model_count));

endmodule

module mg_fns_order_checker #(
    parameter L0_BITS = 8,
    parameter L1_BITS = 6,
    parameter L2_BITS = 6,
    parameter L3_BITS = 6,
    parameter LAT = 2
) (
    input logic clk,
    input logic rst_n,
    input logic fns_req,
    input logic [1:0] fns_level,
    input logic [L0_BITS-1:0] fns_start,
    input logic [(1<<L0_BITS)-1:0] fns_map0,
    input logic [(1<<L1_BITS)-1:0] fns_map1,
    input logic [(1<<L2_BITS)-1:0] fns_map2,
    input logic [(1<<L3_BITS)-1:0] fns_map3,
    input logic fns_valid,
    input logic fns_found,
    input logic [L0_BITS-1:0] fns_index
);
  localparam SLOTS = 1 << L0_BITS;

  logic [SLOTS-1:0] map;
  int first;
  logic want_found;
  logic [L0_BITS-1:0] want_index;

  always_comb begin
    case (fns_level)
      2'd1: begin
        map   = SLOTS'(fns_map1);
        first = int'(fns_start) % (1 << L1_BITS);
      end
      2'd2: begin
        map   = SLOTS'(fns_map2);
        first = int'(fns_start) % (1 << L2_BITS);
      end
      2'd3: begin
        map   = SLOTS'(fns_map3);
        first = int'(fns_start) % (1 << L3_BITS);
      end
      default: begin
        map   = fns_map0;
        first = int'(fns_start);
      end
    endcase
    want_found = 1'b0;
    want_index = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (map[i] && i >= first) begin
        want_found = 1'b1;
        want_index = L0_BITS'(i);
      end
    end
  end

  logic past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  fns_first_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid && fns_req |-> ##LAT fns_valid && fns_found == $past(want_found, LAT) &&
    (!fns_found || fns_index == $past(want_index, LAT)));
  fns_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid && !fns_req |-> ##LAT !fns_valid);

endmodule

bind mg_skid_queue mg_skid_queue_order_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W),
    .PTR_W  (PTR_W)
) u_skid_queue_order_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .fe_push      (fe_push),
    .fe_push_data (fe_push_data),
    .fe_pop       (fe_pop),
    .fe_head_valid(fe_head_valid),
    .fe_head_data (fe_head_data),
    .mem_count    (fe_mem_count),
    .rd_ptr       (fe_rd_ptr),
    .wr_ptr       (fe_wr_ptr)
);

bind mg_due_queue mg_due_queue_order_checker #(
    .LIST_W (LIST_W),
    .DUE_AW (DUE_AW),
    .L1_BASE(LIST_L1_BASE)
) u_due_queue_order_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .le_due_push       (le_due_push),
    .le_due_list       (le_due_list),
    .em_due_front      (em_due_front),
    .em_due_front_list (em_due_front_list),
    .em_due_pop        (em_due_pop),
    .em_due_head       (em_due_head),
    .em_due_retire     (em_due_retire),
    .em_due_rewind     (em_due_rewind),
    .em_due_taken      (em_due_taken),
    .em_due_oldest_list(em_due_oldest_list),
    .em_due_count      (em_due_count),
    .em_due_held       (em_due_held),
    .em_due_l0_count   (em_due_l0_count),
    .ret_ptr           (em_due_ret),
    .rd_ptr            (em_due_rd),
    .wr_ptr            (em_due_wr)
);

bind mg_prefetch mg_prefetch_order_checker #(
    .NODE_AW(NODE_AW),
    .GEN_W  (GEN_W),
    .CLASS_W(CLASS_W),
    .KEY_W  (KEY_W),
    .DEPTH  (PREFETCH_DEPTH)
) u_prefetch_order_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .em_pf_fill       (em_pf_fill),
    .em_pf_write      (em_pf_write),
    .em_pf_write_node (em_pf_write_node),
    .em_pf_write_gen  (em_pf_write_gen),
    .em_pf_write_class(em_pf_write_class),
    .em_pf_write_key  (em_pf_write_key),
    .em_pf_write_gone (em_pf_write_gone),
    .em_pf_take       (em_pf_take),
    .em_pf_abandon    (em_pf_abandon),
    .em_pf_ready      (em_pf_ready),
    .em_pf_head_node  (em_pf_head_node),
    .em_pf_head_gen   (em_pf_head_gen),
    .em_pf_head_class (em_pf_head_class),
    .em_pf_head_key   (em_pf_head_key),
    .em_pf_head_gone  (em_pf_head_gone),
    .em_pf_used       (em_pf_used),
    .em_pf_remove     (em_pf_remove),
    .le_kill_valid    (le_kill_valid),
    .le_kill_node     (le_kill_node),
    .le_kill_gen      (le_kill_gen),
    .em_pf_killed     (em_pf_killed),
    .em_pf_reuse      (em_pf_reuse),
    .le_q_node        (le_q_node),
    .em_gone_valid    (em_gone_valid),
    .em_gone_node     (em_gone_node),
    .em_gone_gen      (em_gone_gen),
    .rd_ptr           (em_pf_rd),
    .wr_ptr           (em_pf_wr)
);

bind mg_fns mg_fns_order_checker #(
    .L0_BITS(L0_BITS),
    .L1_BITS(L1_BITS),
    .L2_BITS(L2_BITS),
    .L3_BITS(L3_BITS),
    .LAT    (FNS_LAT)
) u_fns_order_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .fns_req  (te_st_fns_req),
    .fns_level(te_st_fns_level),
    .fns_start(te_st_fns_start),
    .fns_map0 (st_fns_map0),
    .fns_map1 (st_fns_map1),
    .fns_map2 (st_fns_map2),
    .fns_map3 (st_fns_map3),
    .fns_valid(st_fns_valid),
    .fns_found(st_fns_found),
    .fns_index(st_fns_index)
);
