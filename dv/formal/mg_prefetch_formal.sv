// Formal checker for the prefetch queue, bound into mg_prefetch
module mg_prefetch_formal #(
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
    em_pf_fill,
    em_pf_write,
    em_pf_write_node,
    em_pf_write_gen,
    em_pf_write_class,
    em_pf_write_key,
    em_pf_write_index,
    em_pf_write_gone,
    em_pf_take,
    em_pf_abandon,
    em_pf_ready,
    em_pf_head_node,
    em_pf_head_gen,
    em_pf_head_class,
    em_pf_head_key,
    em_pf_head_index,
    em_pf_head_gone,
    em_pf_oldest_index,
    em_pf_oldest,
    em_pf_used,
    em_pf_remove,
    le_kill_valid,
    le_kill_node,
    le_kill_gen,
    em_pf_killed,
    em_pf_reuse,
    le_q_node,
    em_gone_valid,
    em_gone_node,
    em_gone_gen
);
  `include "mg_defs.vh"

  localparam PF_AW = $clog2(PREFETCH_DEPTH);
  localparam PF_ENTRY_W = NODE_AW + GEN_W + CLASS_W + KEY_W + DUE_AW;

  input logic clk;
  input logic rst_n;
  input logic em_pf_fill;
  input logic em_pf_write;
  input logic [NODE_AW-1:0] em_pf_write_node;
  input logic [GEN_W-1:0] em_pf_write_gen;
  input logic [CLASS_W-1:0] em_pf_write_class;
  input logic [KEY_W-1:0] em_pf_write_key;
  input logic [DUE_AW-1:0] em_pf_write_index;
  input logic em_pf_write_gone;
  input logic em_pf_take;
  input logic em_pf_abandon;
  input logic em_pf_ready;
  input logic [NODE_AW-1:0] em_pf_head_node;
  input logic [GEN_W-1:0] em_pf_head_gen;
  input logic [CLASS_W-1:0] em_pf_head_class;
  input logic [KEY_W-1:0] em_pf_head_key;
  input logic [DUE_AW-1:0] em_pf_head_index;
  input logic em_pf_head_gone;
  input logic [DUE_AW-1:0] em_pf_oldest_index;
  input logic em_pf_oldest;
  input logic [PF_AW:0] em_pf_used;
  input logic em_pf_remove;
  input logic le_kill_valid;
  input logic [NODE_AW-1:0] le_kill_node;
  input logic [GEN_W-1:0] le_kill_gen;
  input logic em_pf_killed;
  input logic em_pf_reuse;
  input logic [NODE_AW-1:0] le_q_node;
  input logic em_gone_valid;
  input logic [NODE_AW-1:0] em_gone_node;
  input logic [GEN_W-1:0] em_gone_gen;

  logic past_valid = 1'b0;

  always_ff @(posedge clk) past_valid <= 1'b1;

  // Reference queue, entry 0 at the front. A killed entry stays in place
  // until it reaches the front.
  logic [PF_ENTRY_W-1:0] model[0:PREFETCH_DEPTH-1];
  logic [PREFETCH_DEPTH-1:0] model_alive;
  logic [PREFETCH_DEPTH-1:0] model_gone;
  logic [PF_AW:0] model_count;

  // A LINK on a handle also drops the gone copies of that handle
  logic [PREFETCH_DEPTH-1:0] model_kill;
  logic [PREFETCH_DEPTH-1:0] model_gone_now;
  logic [PREFETCH_DEPTH-1:0] model_drop;
  always_comb begin
    for (int i = 0; i < PREFETCH_DEPTH; i++) begin
      model_kill[i] = le_kill_valid && i < model_count && model_alive[i] &&
        model[i][PF_ENTRY_W-1-:NODE_AW+GEN_W] == {le_kill_node, le_kill_gen};
      model_gone_now[i] = model_gone[i] ||
        (em_gone_valid && model[i][PF_ENTRY_W-1-:NODE_AW+GEN_W] == {em_gone_node, em_gone_gen});
      model_drop[i] = model_kill[i] || (em_pf_reuse && i < model_count && model_alive[i] &&
        model_gone[i] && model[i][PF_ENTRY_W-1-:NODE_AW] == le_q_node);
    end
  end

  wire model_ready = model_count != 0 && model_alive[0] && !model_drop[0];
  wire model_remove = model_count != 0 && (!model_alive[0] || model_drop[0] || em_pf_take);
  wire [PF_AW:0] model_kept = model_count - model_remove;
  wire [PF_ENTRY_W-1:0] write_entry = {
    em_pf_write_node, em_pf_write_gen, em_pf_write_class, em_pf_write_key, em_pf_write_index
  };

  // Environment: the request register takes only a ready head, and the
  // credits never let a write find the queue full. Every write is a fill, and
  // a fill without a write still stores its data, so it needs room too.
  always_comb if (!past_valid) assume (!rst_n);
  always_comb assume (!(em_pf_take && !em_pf_ready));
  always_comb assume (!(em_pf_write && !em_pf_fill));
  always_comb assume (!(em_pf_fill && model_kept == PREFETCH_DEPTH));
  always_comb assume (!(em_pf_write && em_pf_abandon));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= '0;
      model_alive <= '0;
    end else if (em_pf_abandon) begin
      model_count <= '0;
      model_alive <= '0;
    end else begin
      model_count <= model_kept + em_pf_write;
      for (int i = 0; i < PREFETCH_DEPTH; i++) begin
        if (em_pf_write && i == model_kept) model_alive[i] <= 1'b1;
        else if (model_remove) model_alive[i] <= (i < PREFETCH_DEPTH - 1) &&
          model_alive[(i+1)%PREFETCH_DEPTH] && !model_drop[(i+1)%PREFETCH_DEPTH] &&
          i + 1 < model_count;
        else model_alive[i] <= model_alive[i] && !model_drop[i] && i < model_count;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PREFETCH_DEPTH; i++) begin
      if (em_pf_write && i == model_kept) begin
        model[i] <= write_entry;
        model_gone[i] <= em_pf_write_gone;
      end else if (model_remove && i < PREFETCH_DEPTH - 1) begin
        model[i] <= model[i+1];
        model_gone[i] <= model_gone_now[i+1];
      end else begin
        model_gone[i] <= model_gone_now[i];
      end
    end
  end

  // Entries agree with the reference
  wire [PF_AW-1:0] rd = mg_prefetch.em_pf_rd;
  logic entries_match;

  always_comb begin
    entries_match = 1'b1;
    for (int i = 0; i < PREFETCH_DEPTH; i++) begin
      if (i < model_count) begin
        if (mg_prefetch.em_pf_valid[PF_AW'(rd + i)] != model_alive[i]) entries_match = 1'b0;
        if (model_alive[i] && {mg_prefetch.em_pf_node[PF_AW'(rd + i)],
                               mg_prefetch.em_pf_gen[PF_AW'(rd + i)],
                               mg_prefetch.em_pf_class[PF_AW'(rd + i)],
                               mg_prefetch.em_pf_key[PF_AW'(rd + i)],
                               mg_prefetch.em_pf_index[PF_AW'(rd + i)]} != model[i])
          entries_match = 1'b0;
        if (model_alive[i] && mg_prefetch.em_pf_gone_now[PF_AW'(rd + i)] != model_gone[i])
          entries_match = 1'b0;
      end else if (mg_prefetch.em_pf_valid[PF_AW'(rd + i)]) begin
        entries_match = 1'b0;
      end
    end
  end

  logic model_oldest;

  always_comb begin
    model_oldest = 1'b0;
    for (int i = 0; i < PREFETCH_DEPTH; i++) begin
      if (i < model_count && model_alive[i] && model[i][DUE_AW-1:0] == em_pf_oldest_index)
        model_oldest = 1'b1;
    end
  end

  wire checked = past_valid && rst_n;
  wire [PF_ENTRY_W-1:0] model_front = model[0];

  // Outputs
  a_count :
  assert property (@(posedge clk) !checked || em_pf_used == model_count);
  a_ready :
  assert property (@(posedge clk) !checked || em_pf_ready == model_ready);
  a_remove :
  assert property (@(posedge clk) !checked || em_pf_remove == model_remove);
  a_head_order :
  assert property (@(posedge clk) !checked || !em_pf_ready ||
    {em_pf_head_node, em_pf_head_gen, em_pf_head_class, em_pf_head_key, em_pf_head_index} ==
    model_front);
  a_oldest :
  assert property (@(posedge clk) !checked || em_pf_oldest == model_oldest);
  a_head_gone :
  assert property (@(posedge clk) !checked || !em_pf_ready || em_pf_head_gone == model_gone_now[0]);
  a_killed :
  assert property (@(posedge clk) !checked || em_pf_killed == (model_kill != 0));

  // Invariants
  a_bound :
  assert property (@(posedge clk) !checked || model_count <= PREFETCH_DEPTH);
  a_write_pointer :
  assert property (@(posedge clk) !checked ||
    mg_prefetch.em_pf_wr == PF_AW'(rd + model_count));
  a_entries :
  assert property (@(posedge clk) !checked || entries_match);

endmodule

bind mg_prefetch mg_prefetch_formal #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_prefetch_formal (
    .clk               (clk),
    .rst_n             (rst_n),
    .em_pf_fill        (em_pf_fill),
    .em_pf_write       (em_pf_write),
    .em_pf_write_node  (em_pf_write_node),
    .em_pf_write_gen   (em_pf_write_gen),
    .em_pf_write_class (em_pf_write_class),
    .em_pf_write_key   (em_pf_write_key),
    .em_pf_write_index (em_pf_write_index),
    .em_pf_write_gone  (em_pf_write_gone),
    .em_pf_take        (em_pf_take),
    .em_pf_abandon     (em_pf_abandon),
    .em_pf_ready       (em_pf_ready),
    .em_pf_head_node   (em_pf_head_node),
    .em_pf_head_gen    (em_pf_head_gen),
    .em_pf_head_class  (em_pf_head_class),
    .em_pf_head_key    (em_pf_head_key),
    .em_pf_head_index  (em_pf_head_index),
    .em_pf_head_gone   (em_pf_head_gone),
    .em_pf_oldest_index(em_pf_oldest_index),
    .em_pf_oldest      (em_pf_oldest),
    .em_pf_used        (em_pf_used),
    .em_pf_remove      (em_pf_remove),
    .le_kill_valid     (le_kill_valid),
    .le_kill_node      (le_kill_node),
    .le_kill_gen       (le_kill_gen),
    .em_pf_killed      (em_pf_killed),
    .em_pf_reuse       (em_pf_reuse),
    .le_q_node         (le_q_node),
    .em_gone_valid     (em_gone_valid),
    .em_gone_node      (em_gone_node),
    .em_gone_gen       (em_gone_gen)
);
