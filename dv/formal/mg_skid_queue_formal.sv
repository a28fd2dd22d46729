// Formal checker for the skid queue, bound into mg_skid_queue
module mg_skid_queue_formal #(
    parameter WIDTH   = 1,
    parameter DEPTH   = 15,
    parameter LEVEL_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic fe_push,
    input logic [WIDTH-1:0] fe_push_data,
    input logic fe_pop,
    input logic fe_head_valid,
    input logic [WIDTH-1:0] fe_head_data
);
  localparam MEM_DEPTH = DEPTH - 1;
  localparam COUNT_W = $clog2(DEPTH + 1);

  logic past_valid = 1'b0;

  always_ff @(posedge clk) past_valid <= 1'b1;

  // Environment
  always_comb if (!past_valid) assume (!rst_n);

  wire [COUNT_W-1:0] model_count_now;
  always_comb assume (!(fe_pop && !fe_head_valid));
  always_comb assume (!(fe_push && !fe_pop && model_count_now == DEPTH));

  // Reference queue, entry 0 at the front
  logic [WIDTH-1:0] model[0:DEPTH-1];
  logic [COUNT_W-1:0] model_count;
  assign model_count_now = model_count;

  wire [COUNT_W-1:0] model_after_pop = model_count - (fe_pop ? 1'b1 : 1'b0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      model_count <= model_after_pop + (fe_push ? 1'b1 : 1'b0);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (fe_pop && i < DEPTH - 1) model[i] <= model[i+1];
      if (fe_push && i == model_after_pop) model[i] <= fe_push_data;
    end
  end

  // Storage agrees with the reference
  localparam PTR_W = $clog2(MEM_DEPTH);

  wire [LEVEL_W-1:0] mem_count = mg_skid_queue.fe_mem_count;
  wire [PTR_W-1:0] rd = mg_skid_queue.fe_rd_ptr;
  logic [PTR_W-1:0] slot[0:MEM_DEPTH];
  logic mem_matches;

  always_comb begin
    mem_matches = 1'b1;
    for (int i = 0; i <= MEM_DEPTH; i++) begin
      slot[i] = (rd >= MEM_DEPTH - i) ? PTR_W'(rd + i - MEM_DEPTH) : PTR_W'(rd + i);
    end
    for (int i = 0; i < MEM_DEPTH; i++) begin
      if (i < mem_count && mg_skid_queue.fe_mem[slot[i]] != model[i+1]) mem_matches = 1'b0;
    end
  end

  wire checked = past_valid && rst_n;
  wire [WIDTH-1:0] model_front = model[0];

  // Outputs
  a_head_valid :
  assert property (@(posedge clk) !checked || fe_head_valid == (model_count != 0));
  a_head_order :
  assert property (@(posedge clk) !checked || !fe_head_valid || fe_head_data == model_front);

  // Invariants
  a_count :
  assert property (@(posedge clk) !checked ||
    model_count == mem_count + (fe_head_valid ? 1'b1 : 1'b0));
  a_mem_bound :
  assert property (@(posedge clk) !checked || mem_count <= MEM_DEPTH);
  a_mem_behind_head :
  assert property (@(posedge clk) !checked || mem_count == 0 || fe_head_valid);
  a_read_pointer :
  assert property (@(posedge clk) !checked || rd < MEM_DEPTH);
  a_write_pointer :
  assert property (@(posedge clk) !checked || mg_skid_queue.fe_wr_ptr == slot[mem_count]);
  a_mem_order :
  assert property (@(posedge clk) !checked || mem_matches);

endmodule

bind mg_skid_queue mg_skid_queue_formal #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
) u_skid_queue_formal (
    .clk          (clk),
    .rst_n        (rst_n),
    .fe_push      (fe_push),
    .fe_push_data (fe_push_data),
    .fe_pop       (fe_pop),
    .fe_head_valid(fe_head_valid),
    .fe_head_data (fe_head_data)
);
