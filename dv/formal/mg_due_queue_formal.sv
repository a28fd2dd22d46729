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
    em_due_valid,
    em_due_head,
    em_due_count,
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
  input logic em_due_valid;
  input logic [LIST_W-1:0] em_due_head;
  input logic [DUE_AW:0] em_due_count;
  input logic [DUE_AW:0] em_due_l0_count;

  logic past_valid = 1'b0;

  always_ff @(posedge clk) past_valid <= 1'b1;

  // Reference queue, entry 0 at the front
  logic [LIST_W-1:0] model[0:DUE_DEPTH-1];
  logic [DUE_AW:0] model_count;

  // Environment: the emitter pops only a valid head, never pops and pushes
  // at the front together, and the queue has room for every list.
  always_comb if (!past_valid) assume (!rst_n);
  always_comb assume (!(em_due_pop && !em_due_valid));
  always_comb assume (!(em_due_pop && em_due_front));
  always_comb assume (model_count + le_due_push + em_due_front - em_due_pop <= DUE_DEPTH);

  // A push into an empty queue goes straight to the head.
  wire [DUE_AW:0] model_after_pop = model_count + le_due_push - em_due_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      model_count <= model_after_pop + em_due_front;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DUE_DEPTH; i++) begin
      if (em_due_front) begin
        if (i == 0) model[i] <= em_due_front_list;
        else if (le_due_push && i == model_count + 1) model[i] <= le_due_list;
        else model[i] <= model[i-1];
      end else if (em_due_pop) begin
        if (model_count == 0) model[i] <= model[i];
        else if (le_due_push && i == model_count - 1) model[i] <= le_due_list;
        else if (i < DUE_DEPTH - 1) model[i] <= model[i+1];
      end else if (le_due_push && i == model_count) begin
        model[i] <= le_due_list;
      end
    end
  end

  // Storage and level 0 count agree with the reference
  wire [DUE_AW-1:0] rd = mg_due_queue.em_due_rd;
  logic mem_matches;
  logic [DUE_AW:0] model_l0;

  always_comb begin
    mem_matches = 1'b1;
    model_l0 = '0;
    for (int i = 0; i < DUE_DEPTH; i++) begin
      if (i < model_count) begin
        if (mg_due_queue.em_due_mem[DUE_AW'(rd + i)] != model[i]) mem_matches = 1'b0;
        if (model[i] < LIST_L1_BASE) model_l0 = model_l0 + 1'b1;
      end
    end
  end

  wire checked = past_valid && rst_n;
  wire [LIST_W-1:0] model_front = model[0];

  // Outputs
  a_valid :
  assert property (@(posedge clk) !checked || em_due_valid == (model_count != 0 || le_due_push));
  a_head_order :
  assert property (@(posedge clk) !checked || !em_due_valid ||
    em_due_head == (model_count != 0 ? model_front : le_due_list));
  a_count :
  assert property (@(posedge clk) !checked || em_due_count == model_count);
  a_l0_count :
  assert property (@(posedge clk) !checked || em_due_l0_count == model_l0);

  // Invariants
  a_bound :
  assert property (@(posedge clk) !checked || model_count <= DUE_DEPTH);
  a_write_pointer :
  assert property (@(posedge clk) !checked ||
    mg_due_queue.em_due_wr == DUE_AW'(rd + model_count));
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
    .clk              (clk),
    .rst_n            (rst_n),
    .le_due_push      (le_due_push),
    .le_due_list      (le_due_list),
    .em_due_front     (em_due_front),
    .em_due_front_list(em_due_front_list),
    .em_due_pop       (em_due_pop),
    .em_due_valid     (em_due_valid),
    .em_due_head      (em_due_head),
    .em_due_count     (em_due_count),
    .em_due_l0_count  (em_due_l0_count)
);
