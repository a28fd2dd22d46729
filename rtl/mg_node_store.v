// Next, prev and info words of every node, each array in its own 1R1W RAM
// with SECDED. Writes are encoded at S6 on three independent ports. A read
// issued at S1 gives the three stored code words in S2 straight from the RAM
// outputs, and the list engine decodes them there.
module mg_node_store (
    clk,
    rst_n,
    le_ns_rd_en,
    le_ns_rd_node,
    ns_next_code,
    ns_prev_code,
    ns_info_code,
    le_ns_next_we,
    le_ns_next_addr,
    le_ns_next_data,
    le_ns_prev_we,
    le_ns_prev_addr,
    le_ns_prev_data,
    le_ns_info_we,
    le_ns_info_addr,
    le_ns_info_data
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

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  // The datapath has no state to reset.
  /* verilator lint_off UNUSEDSIGNAL */
  input rst_n;
  /* verilator lint_on UNUSEDSIGNAL */

  // read, address at S1, code words at S2
  input le_ns_rd_en;
  input [NODE_AW-1:0] le_ns_rd_node;
  output [PTR_CODE_W-1:0] ns_next_code;
  output [PTR_CODE_W-1:0] ns_prev_code;
  output [INFO_CODE_W-1:0] ns_info_code;

  // writes at S6
  input le_ns_next_we;
  input [NODE_AW-1:0] le_ns_next_addr;
  input [NODE_AW-1:0] le_ns_next_data;
  input le_ns_prev_we;
  input [NODE_AW-1:0] le_ns_prev_addr;
  input [NODE_AW-1:0] le_ns_prev_data;
  input le_ns_info_we;
  input [NODE_AW-1:0] le_ns_info_addr;
  input [INFO_W-1:0] le_ns_info_data;

  wire [ PTR_CODE_W-1:0] ns_next_wr_code;
  wire [ PTR_CODE_W-1:0] ns_prev_wr_code;
  wire [INFO_CODE_W-1:0] ns_info_wr_code;

  // next array
  mg_secded_enc #(
      .DATA_W(NODE_AW)
  ) u_next_enc (
      .data(le_ns_next_data),
      .code(ns_next_wr_code)
  );

  mg_ram_1r1w #(
      .ADDR_W(NODE_AW),
      .DATA_W(PTR_CODE_W)
  ) u_next_ram (
      .clk(clk),
      .rd_en(le_ns_rd_en),
      .rd_addr(le_ns_rd_node),
      .rd_data(ns_next_code),
      .wr_en(le_ns_next_we),
      .wr_addr(le_ns_next_addr),
      .wr_data(ns_next_wr_code)
  );

  // prev array
  mg_secded_enc #(
      .DATA_W(NODE_AW)
  ) u_prev_enc (
      .data(le_ns_prev_data),
      .code(ns_prev_wr_code)
  );

  mg_ram_1r1w #(
      .ADDR_W(NODE_AW),
      .DATA_W(PTR_CODE_W)
  ) u_prev_ram (
      .clk(clk),
      .rd_en(le_ns_rd_en),
      .rd_addr(le_ns_rd_node),
      .rd_data(ns_prev_code),
      .wr_en(le_ns_prev_we),
      .wr_addr(le_ns_prev_addr),
      .wr_data(ns_prev_wr_code)
  );

  // info array
  mg_secded_enc #(
      .DATA_W(INFO_W)
  ) u_info_enc (
      .data(le_ns_info_data),
      .code(ns_info_wr_code)
  );

  mg_ram_1r1w #(
      .ADDR_W(NODE_AW),
      .DATA_W(INFO_CODE_W)
  ) u_info_ram (
      .clk(clk),
      .rd_en(le_ns_rd_en),
      .rd_addr(le_ns_rd_node),
      .rd_data(ns_info_code),
      .wr_en(le_ns_info_we),
      .wr_addr(le_ns_info_addr),
      .wr_data(ns_info_wr_code)
  );

endmodule
