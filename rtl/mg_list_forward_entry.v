// List-entry forwarding from one write record
module mg_list_forward_entry (
    le_list,
    le_entry_in,
    le_sbe_in,
    le_dbe_in,
    le_wr_en,
    le_wr_list,
    le_wr_entry,
    le_co_we,
    le_co_list,
    le_co_entry,
    le_entry_out,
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

  input [LIST_W-1:0] le_list;
  input [ENTRY_W-1:0] le_entry_in;
  input le_sbe_in;
  input le_dbe_in;
  input le_wr_en;
  input [LIST_W-1:0] le_wr_list;
  input [ENTRY_W-1:0] le_wr_entry;
  input le_co_we;
  input [LIST_W-1:0] le_co_list;
  input [ENTRY_W-1:0] le_co_entry;
  output [ENTRY_W-1:0] le_entry_out;
  output le_sbe_out;
  output le_dbe_out;
  output le_hit_out;

  // Every write kind sets the value of its list, in RAM or in a register.
  // One operation never writes the same list through both ports.
  wire le_wr_hit = le_wr_en & (le_wr_list == le_list);
  wire le_co_hit = le_co_we & (le_co_list == le_list);

  assign le_hit_out   = le_wr_hit | le_co_hit;
  assign le_entry_out = le_wr_hit ? le_wr_entry : le_co_hit ? le_co_entry : le_entry_in;
  assign le_sbe_out   = le_sbe_in & ~le_hit_out;
  assign le_dbe_out   = le_dbe_in & ~le_hit_out;

endmodule
