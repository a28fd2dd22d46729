// Node-word forwarding from one write record
module mg_list_forward_node (
    node,
    next_in,
    prev_in,
    info_in,
    sbe_in,
    dbe_in,
    wr_next_we,
    wr_next_addr,
    wr_next_data,
    wr_prev_we,
    wr_prev_addr,
    wr_prev_data,
    wr_info_we,
    wr_info_addr,
    wr_info_data,
    next_out,
    prev_out,
    info_out,
    sbe_out,
    dbe_out,
    hit_out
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

  input [NODE_AW-1:0] node;
  input [NODE_AW-1:0] next_in;
  input [NODE_AW-1:0] prev_in;
  input [INFO_W-1:0] info_in;
  input [2:0] sbe_in;
  input [2:0] dbe_in;
  input wr_next_we;
  input [NODE_AW-1:0] wr_next_addr;
  input [NODE_AW-1:0] wr_next_data;
  input wr_prev_we;
  input [NODE_AW-1:0] wr_prev_addr;
  input [NODE_AW-1:0] wr_prev_data;
  input wr_info_we;
  input [NODE_AW-1:0] wr_info_addr;
  input [INFO_W-1:0] wr_info_data;
  output [NODE_AW-1:0] next_out;
  output [NODE_AW-1:0] prev_out;
  output [INFO_W-1:0] info_out;
  output [2:0] sbe_out;
  output [2:0] dbe_out;
  output [2:0] hit_out;

  // Address match per array
  assign hit_out[NS_NEXT] = wr_next_we & (wr_next_addr == node);
  assign hit_out[NS_PREV] = wr_prev_we & (wr_prev_addr == node);
  assign hit_out[NS_INFO] = wr_info_we & (wr_info_addr == node);

  // A forwarded word replaces the stored one, error flags included
  assign next_out = hit_out[NS_NEXT] ? wr_next_data : next_in;
  assign prev_out = hit_out[NS_PREV] ? wr_prev_data : prev_in;
  assign info_out = hit_out[NS_INFO] ? wr_info_data : info_in;
  assign sbe_out = sbe_in & ~hit_out;
  assign dbe_out = dbe_in & ~hit_out;

endmodule
