// Stand-in arrays that let the top-level testbench link on a netlist

module mg_standin_array #(
    parameter WIDTH = 1,
    parameter DEPTH = 1
);
  reg [WIDTH-1:0] mem[0:DEPTH-1]  /* verilator public_flat_rw */;
endmodule

module mg_standin_node_store;

  parameter NODE_AW = `NETLIST_NODE_AW;
  parameter L0_BITS = 8;
  parameter L1_BITS = 6;
  parameter L2_BITS = 6;
  parameter L3_BITS = 6;
  parameter POOL_BITS = 6;
  parameter SESS_BITS = 3;
  parameter DATE_BITS = 5;
  parameter WIN_BITS = 5;

  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  mg_standin_array #(
      .WIDTH(22),
      .DEPTH(NODE_COUNT)
  ) u_next_ram ();
  mg_standin_array #(
      .WIDTH(22),
      .DEPTH(NODE_COUNT)
  ) u_prev_ram ();
  mg_standin_array #(
      .WIDTH(55),
      .DEPTH(NODE_COUNT)
  ) u_info_ram ();

endmodule

module mg_standin_slot_table;

  parameter NODE_AW = `NETLIST_NODE_AW;
  parameter L0_BITS = 8;
  parameter L1_BITS = 6;
  parameter L2_BITS = 6;
  parameter L3_BITS = 6;
  parameter POOL_BITS = 6;
  parameter SESS_BITS = 3;
  parameter DATE_BITS = 5;
  parameter WIN_BITS = 5;

  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  mg_standin_array #(
      .WIDTH(57),
      .DEPTH(LIST_COUNT)
  ) u_ram ();

endmodule

module mg_standin_list_engine;

  parameter NODE_AW = `NETLIST_NODE_AW;
  parameter L0_BITS = 8;
  parameter L1_BITS = 6;
  parameter L2_BITS = 6;
  parameter L3_BITS = 6;
  parameter POOL_BITS = 6;
  parameter SESS_BITS = 3;
  parameter DATE_BITS = 5;
  parameter WIN_BITS = 5;

  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  mg_standin_list_checker #(
      .NODES(NODE_COUNT),
      .LISTS(LIST_COUNT)
  ) u_list_checker ();

endmodule

module mg_standin_list_checker #(
    parameter NODES = 1,
    parameter LISTS = 1
);
  reg known_next[0:NODES-1]  /* verilator public_flat_rw */;
  reg known_prev[0:NODES-1]  /* verilator public_flat_rw */;
  reg known_info[0:NODES-1]  /* verilator public_flat_rw */;
  reg known_entry[0:LISTS-1]  /* verilator public_flat_rw */;
  reg [31:0] pair_holds  /* verilator public_flat_rw */;
endmodule

module mg_standin_integrity_checker;
  reg planted  /* verilator public_flat_rw */;
endmodule

// The testbench reaches RAM words and checker state through the RTL
// hierarchy, which a flat netlist does not have. These arrays only carry the
// same names and depths and are connected to nothing, so a test that reads or
// plants a word cannot run on the netlist. NETLIST_NODE_AW must equal the
// NODE_AW the netlist was synthesized with.
bind mg_sweeper mg_standin_node_store u_node_store ();
bind mg_sweeper mg_standin_slot_table u_slot_table ();
bind mg_sweeper mg_standin_list_engine u_list_engine ();
bind mg_sweeper mg_standin_integrity_checker u_list_integrity_checker ();
