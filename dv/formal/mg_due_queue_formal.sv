// Formal checker for the due queue, bound into mg_due_queue
module mg_due_queue_formal #(
    parameter NODE_AW   = 16,
    parameter L0_BITS   = 8,
    parameter L1_BITS   = 6,
    parameter L2_BITS   = 6,
    parameter L3_BITS   = 6,
    parameter POOL_BITS = 6,
    parameter SESS_BITS = 3,
    parameter DATE_BITS = 5,
    parameter WIN_BITS  = 5
) (
    clk,
    rst_n,
    le_due_push,
    le_due_list,
    em_due_front,
    em_due_front_list,
    em_due_pop,
    em_due_head,
    em_due_retire,
    em_due_rewind,
    em_due_taken,
    em_due_oldest_list,
    em_due_count,
    em_due_held,
    em_due_l0_count
);
  `include "mg_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic le_due_push;
  input logic [LIST_W-1:0] le_due_list;
  input logic em_due_front;
  input logic [LIST_W-1:0] em_due_front_list;
  input logic em_due_pop;
  input logic [LIST_W-1:0] em_due_head;
  input logic em_due_retire;
  input logic em_due_rewind;
  input logic em_due_taken;
  input logic [LIST_W-1:0] em_due_oldest_list;
  input logic [DUE_AW:0] em_due_count;
  input logic [DUE_AW:0] em_due_held;
  input logic [DUE_AW:0] em_due_l0_count;

  logic past_valid = 1'b0;

  always_ff @(posedge clk) past_valid <= 1'b1;

  // Reference queue, the oldest unretired list at entry 0. The first
  // model_taken entries are checked out, the rest wait for a pop.
  logic [LIST_W-1:0] model[0:DUE_DEPTH-1];
  logic [DUE_AW:0] model_held;
  logic [DUE_AW:0] model_taken;
  wire [DUE_AW:0] model_count = model_held - model_taken;

  // Environment: the emitter pops only a valid head and retires only a
  // checked-out list, never retires in the cycle of a front push, the
  // overdue list is a pool list and the queue has room for every list.
  always_comb if (!past_valid) assume (!rst_n);
  always_comb assume (!(em_due_pop && model_count == 0 && !le_due_push));
  always_comb assume (!(em_due_retire && model_taken == 0));
  always_comb assume (!(em_due_retire && em_due_front));
  always_comb assume (!em_due_front || em_due_front_list >= LIST_L1_BASE);
  always_comb assume (model_held + le_due_push + em_due_front - em_due_retire <= DUE_DEPTH);

  // A retirement takes entry 0 off, a front push puts one in front of it, and
  // a push goes behind the last list left after that.
  wire [DUE_AW:0] model_kept = model_held - em_due_retire + em_due_front;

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
    for (int i = 0; i < DUE_DEPTH; i++) begin
      if (le_due_push && i == model_kept) model[i] <= le_due_list;
      else if (em_due_front) model[i] <= i == 0 ? em_due_front_list : model[i-1];
      else if (em_due_retire && i < DUE_DEPTH - 1) model[i] <= model[i+1];
    end
  end

  // Storage and level 0 count agree with the reference
  wire [DUE_AW-1:0] ret = mg_due_queue.em_due_ret;
  logic mem_matches;
  logic [DUE_AW:0] model_l0;

  always_comb begin
    mem_matches = 1'b1;
    model_l0 = '0;
    for (int i = 0; i < DUE_DEPTH; i++) begin
      if (i < model_held) begin
        if (mg_due_queue.em_due_mem[DUE_AW'(ret + i)] != model[i]) mem_matches = 1'b0;
        if (model[i] < LIST_L1_BASE) model_l0 = model_l0 + 1'b1;
      end
    end
  end

  wire checked = past_valid && rst_n;
  wire [LIST_W-1:0] model_head = model[DUE_AW'(model_taken)];
  wire [LIST_W-1:0] model_oldest = model[0];

  // Outputs
  a_head_order :
  assert property (@(posedge clk) !checked ||
    em_due_head == (model_count != 0 ? model_head : le_due_list));
  a_count :
  assert property (@(posedge clk) !checked || em_due_count == model_count);
  a_held :
  assert property (@(posedge clk) !checked || em_due_held == model_held);
  a_taken :
  assert property (@(posedge clk) !checked || em_due_taken == (model_taken != 0));
  a_oldest :
  assert property (@(posedge clk) !checked || model_held == 0 ||
    em_due_oldest_list == model_oldest);
  a_l0_count :
  assert property (@(posedge clk) !checked || em_due_l0_count == model_l0);

  // Invariants
  a_bound :
  assert property (@(posedge clk) !checked ||
    (model_held <= DUE_DEPTH && model_taken <= model_held));
  a_read_pointer :
  assert property (@(posedge clk) !checked ||
    mg_due_queue.em_due_rd == DUE_AW'(ret + model_taken));
  a_write_pointer :
  assert property (@(posedge clk) !checked ||
    mg_due_queue.em_due_wr == DUE_AW'(ret + model_held));
  a_mem_order :
  assert property (@(posedge clk) !checked || mem_matches);

endmodule

bind mg_due_queue mg_due_queue_formal #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_due_queue_formal (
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
    .em_due_l0_count   (em_due_l0_count)
);
