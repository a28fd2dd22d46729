// Event FIFO with a registered head, so the placement logic reads a flop.
module mg_skid_queue (
    clk,
    rst_n,
    fe_push,
    fe_push_data,
    fe_pop,
    fe_head_valid,
    fe_head_data
);
  parameter WIDTH = 1;
  parameter DEPTH = 15;
  parameter LEVEL_W = 5;

  `include "mg_func.vh"

  localparam MEM_DEPTH = DEPTH - 1;
  localparam PTR_W = mg_clog2(MEM_DEPTH);
  localparam integer LAST_INDEX = MEM_DEPTH - 1;
  localparam [PTR_W-1:0] LAST_PTR = LAST_INDEX[PTR_W-1:0];

  input clk;
  input rst_n;
  input fe_push;
  input [WIDTH-1:0] fe_push_data;
  input fe_pop;
  output fe_head_valid;
  output [WIDTH-1:0] fe_head_data;

  reg [WIDTH-1:0] fe_mem[0:MEM_DEPTH-1];
  reg [PTR_W-1:0] fe_wr_ptr;
  reg [PTR_W-1:0] fe_rd_ptr;
  reg [LEVEL_W-1:0] fe_mem_count;
  reg fe_head_valid_q;
  reg [WIDTH-1:0] fe_head_data_q;

  wire fe_mem_empty = fe_mem_count == {LEVEL_W{1'b0}};
  wire fe_head_free = ~fe_head_valid_q | fe_pop;
  wire fe_head_from_mem = fe_head_free & ~fe_mem_empty;
  wire fe_head_from_push = fe_head_free & fe_mem_empty & fe_push;
  wire fe_mem_write = fe_push & ~fe_head_from_push;

  function [PTR_W-1:0] next_ptr;
    input [PTR_W-1:0] ptr;
    begin
      next_ptr = (ptr == LAST_PTR) ? {PTR_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  // storage
  always @(posedge clk) begin
    if (fe_mem_write) begin
      fe_mem[fe_wr_ptr] <= fe_push_data;
    end
    if (fe_head_from_mem) begin
      fe_head_data_q <= fe_mem[fe_rd_ptr];
    end else if (fe_head_from_push) begin
      fe_head_data_q <= fe_push_data;
    end
  end

  // pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_wr_ptr <= {PTR_W{1'b0}};
      fe_rd_ptr <= {PTR_W{1'b0}};
      fe_mem_count <= {LEVEL_W{1'b0}};
      fe_head_valid_q <= 1'b0;
    end else begin
      if (fe_mem_write) begin
        fe_wr_ptr <= next_ptr(fe_wr_ptr);
      end
      if (fe_head_from_mem) begin
        fe_rd_ptr <= next_ptr(fe_rd_ptr);
      end
      fe_mem_count <= fe_mem_count + {{(LEVEL_W - 1) {1'b0}}, fe_mem_write} -
        {{(LEVEL_W - 1) {1'b0}}, fe_head_from_mem};
      if (fe_head_free) begin
        fe_head_valid_q <= fe_head_from_mem | fe_head_from_push;
      end
    end
  end

  assign fe_head_valid = fe_head_valid_q;
  assign fe_head_data  = fe_head_data_q;

endmodule
