// List-entry forwarding from one write record
module mg_list_forward_entry (
    list,
    entry_in,
    sbe_in,
    dbe_in,
    wr_en,
    wr_list,
    wr_entry,
    co_we,
    co_list,
    co_entry,
    entry_out,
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

  input [LIST_W-1:0] list;
  input [ENTRY_W-1:0] entry_in;
  input sbe_in;
  input dbe_in;
  input wr_en;
  input [LIST_W-1:0] wr_list;
  input [ENTRY_W-1:0] wr_entry;
  input co_we;
  input [LIST_W-1:0] co_list;
  input [ENTRY_W-1:0] co_entry;
  output [ENTRY_W-1:0] entry_out;
  output sbe_out;
  output dbe_out;
  output hit_out;

  // Every write kind sets the value of its list, in RAM or in a register.
  // One operation never writes the same list through both ports.
  wire wr_hit = wr_en & (wr_list == list);
  wire co_hit = co_we & (co_list == list);

  assign hit_out   = wr_hit | co_hit;
  assign entry_out = wr_hit ? wr_entry : co_hit ? co_entry : entry_in;
  assign sbe_out   = sbe_in & ~hit_out;
  assign dbe_out   = dbe_in & ~hit_out;

endmodule
