// Node-word forwarding from one write record
module mg_list_forward_node (
    le_node,
    le_next_in,
    le_prev_in,
    le_info_in,
    le_sbe_in,
    le_dbe_in,
    le_wr_next_we,
    le_wr_next_addr,
    le_wr_next_data,
    le_wr_prev_we,
    le_wr_prev_addr,
    le_wr_prev_data,
    le_wr_info_we,
    le_wr_info_addr,
    le_wr_info_data,
    le_next_out,
    le_prev_out,
    le_info_out,
    le_sbe_out,
    le_dbe_out,
    le_hit_out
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

  input [NODE_AW-1:0] le_node;
  input [NODE_AW-1:0] le_next_in;
  input [NODE_AW-1:0] le_prev_in;
  input [INFO_W-1:0] le_info_in;
  input [2:0] le_sbe_in;
  input [2:0] le_dbe_in;
  input le_wr_next_we;
  input [NODE_AW-1:0] le_wr_next_addr;
  input [NODE_AW-1:0] le_wr_next_data;
  input le_wr_prev_we;
  input [NODE_AW-1:0] le_wr_prev_addr;
  input [NODE_AW-1:0] le_wr_prev_data;
  input le_wr_info_we;
  input [NODE_AW-1:0] le_wr_info_addr;
  input [INFO_W-1:0] le_wr_info_data;
  output [NODE_AW-1:0] le_next_out;
  output [NODE_AW-1:0] le_prev_out;
  output [INFO_W-1:0] le_info_out;
  output [2:0] le_sbe_out;
  output [2:0] le_dbe_out;
  output [2:0] le_hit_out;

  // Address match per array
  assign le_hit_out[NS_NEXT] = le_wr_next_we & (le_wr_next_addr == le_node);
  assign le_hit_out[NS_PREV] = le_wr_prev_we & (le_wr_prev_addr == le_node);
  assign le_hit_out[NS_INFO] = le_wr_info_we & (le_wr_info_addr == le_node);

  // A forwarded word replaces the stored one, error flags included
  assign le_next_out = le_hit_out[NS_NEXT] ? le_wr_next_data : le_next_in;
  assign le_prev_out = le_hit_out[NS_PREV] ? le_wr_prev_data : le_prev_in;
  assign le_info_out = le_hit_out[NS_INFO] ? le_wr_info_data : le_info_in;
  assign le_sbe_out = le_sbe_in & ~le_hit_out;
  assign le_dbe_out = le_dbe_in & ~le_hit_out;

endmodule
