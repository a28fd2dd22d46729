// Error log FIFO behind the ERRLOG registers. A full log drops the new entry.
module mg_errlog (
    clk,
    rst_n,
    rg_log_push,
    rg_log_data,
    rg_log_pop,
    rg_log_head,
    rg_log_level,
    rg_log_stored,
    rg_log_lost
);
  parameter WIDTH = 1;
  parameter DEPTH = 16;
  parameter LEVEL_W = 5;

  `include "mg_func.vh"

  // DEPTH must be a power of two so the pointers wrap on their own.
  localparam PTR_W = mg_clog2(DEPTH);
  localparam integer DEPTH_COUNT = DEPTH;
  localparam [LEVEL_W-1:0] FULL_COUNT = DEPTH_COUNT[LEVEL_W-1:0];

  input clk;
  input rst_n;
  input rg_log_push;
  input [WIDTH-1:0] rg_log_data;
  input rg_log_pop;
  output [WIDTH-1:0] rg_log_head;
  output [LEVEL_W-1:0] rg_log_level;
  output rg_log_stored;
  output rg_log_lost;

  reg [WIDTH-1:0] rg_mem[0:DEPTH-1];
  reg [PTR_W-1:0] rg_wr_ptr;
  reg [PTR_W-1:0] rg_rd_ptr;
  reg [LEVEL_W-1:0] rg_count;

  wire rg_empty = rg_count == {LEVEL_W{1'b0}};
  wire rg_full = rg_count == FULL_COUNT;
  wire rg_take = rg_log_pop & ~rg_empty;
  wire rg_store = rg_log_push & (~rg_full | rg_take);

  always @(posedge clk) begin
    if (rg_store) begin
      rg_mem[rg_wr_ptr] <= rg_log_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_wr_ptr <= {PTR_W{1'b0}};
      rg_rd_ptr <= {PTR_W{1'b0}};
      rg_count  <= {LEVEL_W{1'b0}};
    end else begin
      if (rg_store) begin
        rg_wr_ptr <= rg_wr_ptr + 1'b1;
      end
      if (rg_take) begin
        rg_rd_ptr <= rg_rd_ptr + 1'b1;
      end
      rg_count <= rg_count + {{(LEVEL_W - 1) {1'b0}}, rg_store} - {{(LEVEL_W - 1) {1'b0}}, rg_take};
    end
  end

  // An empty log reads as zero rather than a stale entry.
  assign rg_log_head   = rg_empty ? {WIDTH{1'b0}} : rg_mem[rg_rd_ptr];
  assign rg_log_level  = rg_count;
  assign rg_log_stored = rg_store;
  assign rg_log_lost   = rg_log_push & ~rg_store;

endmodule
