// Node-word correction, P2 to P4.
// The node words read at P1 are corrected at P2 with the retired record and
// the P6 write, and again with the P6 write at P3 and P4. The list whose
// entry P3 reads, the MOVE destination among them, is chosen here as well.
module mg_list_node_correct (
    code_p2,
    node_p2,
    list_p2,
    ns_next,
    ns_prev,
    ns_info,
    ns_sbe,
    ns_dbe,
    code_p3,
    node_p3,
    next_p3,
    prev_p3,
    info_p3,
    word_sbe_p3,
    word_dbe_p3,
    entry_list_p3,
    code_p4,
    node_p4,
    next_p4,
    prev_p4,
    info_p4,
    word_sbe_p4,
    word_dbe_p4,
    entry_list_p4,
    next_we_p6,
    next_addr_p6,
    next_data_p6,
    prev_we_p6,
    prev_addr_p6,
    prev_data_p6,
    info_we_p6,
    info_addr_p6,
    info_data_p6,
    next_we_p7,
    next_addr_p7,
    next_data_p7,
    prev_we_p7,
    prev_addr_p7,
    prev_data_p7,
    info_we_p7,
    info_addr_p7,
    info_data_p7,
    next_fwd_p2,
    prev_fwd_p2,
    info_fwd_p2,
    sbe_fwd_p2,
    dbe_fwd_p2,
    move_list_p2,
    entry_list_p2,
    next_fwd_p3,
    prev_fwd_p3,
    info_fwd_p3,
    sbe_fwd_p3,
    dbe_fwd_p3,
    hit_fwd_p3,
    entry_list_fwd_p3,
    next_fwd_p4,
    prev_fwd_p4,
    info_fwd_p4,
    sbe_fwd_p4,
    dbe_fwd_p4,
    hit_fwd_p4,
    entry_list_fwd_p4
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

  localparam [LIST_W-1:0] L0_FIRST = LIST_L0_BASE;
  localparam [LIST_W-1:0] L1_FIRST = LIST_L1_BASE;
  localparam [LIST_W-1:0] L2_FIRST = LIST_L2_BASE;
  localparam [LIST_W-1:0] L3_FIRST = LIST_L3_BASE;

  // P2 stage
  input [LOP_W-1:0] code_p2;
  input [NODE_AW-1:0] node_p2;
  input [LIST_W-1:0] list_p2;
  input [NODE_AW-1:0] ns_next;
  input [NODE_AW-1:0] ns_prev;
  input [INFO_W-1:0] ns_info;
  input [2:0] ns_sbe;
  input [2:0] ns_dbe;

  // P3 stage
  input [LOP_W-1:0] code_p3;
  input [NODE_AW-1:0] node_p3;
  input [NODE_AW-1:0] next_p3;
  input [NODE_AW-1:0] prev_p3;
  input [INFO_W-1:0] info_p3;
  input [2:0] word_sbe_p3;
  input [2:0] word_dbe_p3;
  input [LIST_W-1:0] entry_list_p3;

  // P4 stage
  input [LOP_W-1:0] code_p4;
  input [NODE_AW-1:0] node_p4;
  input [NODE_AW-1:0] next_p4;
  input [NODE_AW-1:0] prev_p4;
  input [INFO_W-1:0] info_p4;
  input [2:0] word_sbe_p4;
  input [2:0] word_dbe_p4;
  input [LIST_W-1:0] entry_list_p4;

  // write at P6
  input next_we_p6;
  input [NODE_AW-1:0] next_addr_p6;
  input [NODE_AW-1:0] next_data_p6;
  input prev_we_p6;
  input [NODE_AW-1:0] prev_addr_p6;
  input [NODE_AW-1:0] prev_data_p6;
  input info_we_p6;
  input [NODE_AW-1:0] info_addr_p6;
  input [INFO_W-1:0] info_data_p6;

  // retired record
  input next_we_p7;
  input [NODE_AW-1:0] next_addr_p7;
  input [NODE_AW-1:0] next_data_p7;
  input prev_we_p7;
  input [NODE_AW-1:0] prev_addr_p7;
  input [NODE_AW-1:0] prev_data_p7;
  input info_we_p7;
  input [NODE_AW-1:0] info_addr_p7;
  input [INFO_W-1:0] info_data_p7;

  // P2 results
  output [NODE_AW-1:0] next_fwd_p2;
  output [NODE_AW-1:0] prev_fwd_p2;
  output [INFO_W-1:0] info_fwd_p2;
  output [2:0] sbe_fwd_p2;
  output [2:0] dbe_fwd_p2;
  output reg [LIST_W-1:0] move_list_p2;
  output [LIST_W-1:0] entry_list_p2;

  // P3 results
  output [NODE_AW-1:0] next_fwd_p3;
  output [NODE_AW-1:0] prev_fwd_p3;
  output [INFO_W-1:0] info_fwd_p3;
  output [2:0] sbe_fwd_p3;
  output [2:0] dbe_fwd_p3;
  output [2:0] hit_fwd_p3;
  output [LIST_W-1:0] entry_list_fwd_p3;

  // P4 results
  output [NODE_AW-1:0] next_fwd_p4;
  output [NODE_AW-1:0] prev_fwd_p4;
  output [INFO_W-1:0] info_fwd_p4;
  output [2:0] sbe_fwd_p4;
  output [2:0] dbe_fwd_p4;
  output [2:0] hit_fwd_p4;
  output [LIST_W-1:0] entry_list_fwd_p4;

  // P2 node words

  wire [NODE_AW-1:0] next_retired_p2;
  wire [NODE_AW-1:0] prev_retired_p2;
  wire [INFO_W-1:0] info_retired_p2;
  wire [2:0] sbe_retired_p2;
  wire [2:0] dbe_retired_p2;
  wire [2:0] retired_hit_unused_p2;

  mg_list_forward_node #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_node_retired_p2 (
      .node(node_p2),
      .next_in(ns_next),
      .prev_in(ns_prev),
      .info_in(ns_info),
      .sbe_in(ns_sbe),
      .dbe_in(ns_dbe),
      .wr_next_we(next_we_p7),
      .wr_next_addr(next_addr_p7),
      .wr_next_data(next_data_p7),
      .wr_prev_we(prev_we_p7),
      .wr_prev_addr(prev_addr_p7),
      .wr_prev_data(prev_data_p7),
      .wr_info_we(info_we_p7),
      .wr_info_addr(info_addr_p7),
      .wr_info_data(info_data_p7),
      .next_out(next_retired_p2),
      .prev_out(prev_retired_p2),
      .info_out(info_retired_p2),
      .sbe_out(sbe_retired_p2),
      .dbe_out(dbe_retired_p2),
      .hit_out(retired_hit_unused_p2)
  );

  wire [2:0] forward_hit_unused_p2;

  mg_list_forward_node #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_node_fwd_p2 (
      .node(node_p2),
      .next_in(next_retired_p2),
      .prev_in(prev_retired_p2),
      .info_in(info_retired_p2),
      .sbe_in(sbe_retired_p2),
      .dbe_in(dbe_retired_p2),
      .wr_next_we(next_we_p6),
      .wr_next_addr(next_addr_p6),
      .wr_next_data(next_data_p6),
      .wr_prev_we(prev_we_p6),
      .wr_prev_addr(prev_addr_p6),
      .wr_prev_data(prev_data_p6),
      .wr_info_we(info_we_p6),
      .wr_info_addr(info_addr_p6),
      .wr_info_data(info_data_p6),
      .next_out(next_fwd_p2),
      .prev_out(prev_fwd_p2),
      .info_out(info_fwd_p2),
      .sbe_out(sbe_fwd_p2),
      .dbe_out(dbe_fwd_p2),
      .hit_out(forward_hit_unused_p2)
  );

  // Cascade destination from the order key, one level below the source
  wire [HYPER_SHIFT-1:0] wheel_key_p2 = info_fwd_p2[INFO_KEY_LSB+:HYPER_SHIFT];

  always @(*) begin
    if (list_p2 >= L3_FIRST) begin
      move_list_p2 = L2_FIRST + {{(LIST_W - L2_BITS) {1'b0}}, wheel_key_p2[SUPER_SHIFT+:L2_BITS]};
    end else if (list_p2 >= L2_FIRST) begin
      move_list_p2 = L1_FIRST + {{(LIST_W - L1_BITS) {1'b0}}, wheel_key_p2[PAGE_SHIFT+:L1_BITS]};
    end else begin
      move_list_p2 = L0_FIRST + {{(LIST_W - L0_BITS) {1'b0}}, wheel_key_p2[0+:L0_BITS]};
    end
  end

  // List whose entry is read at P3
  wire is_unlink_p2 = (code_p2 == LOP_UNLINK);
  wire is_move_p2 = (code_p2 == LOP_MOVE);
  assign entry_list_p2 = is_unlink_p2 ? info_fwd_p2[INFO_LIST_LSB+:LIST_W] :
    is_move_p2 ? move_list_p2 : list_p2;


  // P3 node words


  mg_list_forward_node #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_node_fwd_p3 (
      .node(node_p3),
      .next_in(next_p3),
      .prev_in(prev_p3),
      .info_in(info_p3),
      .sbe_in(word_sbe_p3),
      .dbe_in(word_dbe_p3),
      .wr_next_we(next_we_p6),
      .wr_next_addr(next_addr_p6),
      .wr_next_data(next_data_p6),
      .wr_prev_we(prev_we_p6),
      .wr_prev_addr(prev_addr_p6),
      .wr_prev_data(prev_data_p6),
      .wr_info_we(info_we_p6),
      .wr_info_addr(info_addr_p6),
      .wr_info_data(info_data_p6),
      .next_out(next_fwd_p3),
      .prev_out(prev_fwd_p3),
      .info_out(info_fwd_p3),
      .sbe_out(sbe_fwd_p3),
      .dbe_out(dbe_fwd_p3),
      .hit_out(hit_fwd_p3)
  );

  // An UNLINK follows its node when an older operation moves it to another
  // list. That operation wrote the new list's entry, so entry forwarding on
  // the new list id supplies the right value.
  wire relist_p3 = (code_p3 == LOP_UNLINK) & hit_fwd_p3[NS_INFO];
  assign entry_list_fwd_p3 = relist_p3 ? info_fwd_p3[INFO_LIST_LSB+:LIST_W] :
    entry_list_p3;


  // P4 node words


  mg_list_forward_node #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_node_fwd_p4 (
      .node(node_p4),
      .next_in(next_p4),
      .prev_in(prev_p4),
      .info_in(info_p4),
      .sbe_in(word_sbe_p4),
      .dbe_in(word_dbe_p4),
      .wr_next_we(next_we_p6),
      .wr_next_addr(next_addr_p6),
      .wr_next_data(next_data_p6),
      .wr_prev_we(prev_we_p6),
      .wr_prev_addr(prev_addr_p6),
      .wr_prev_data(prev_data_p6),
      .wr_info_we(info_we_p6),
      .wr_info_addr(info_addr_p6),
      .wr_info_data(info_data_p6),
      .next_out(next_fwd_p4),
      .prev_out(prev_fwd_p4),
      .info_out(info_fwd_p4),
      .sbe_out(sbe_fwd_p4),
      .dbe_out(dbe_fwd_p4),
      .hit_out(hit_fwd_p4)
  );

  wire relist_p4 = (code_p4 == LOP_UNLINK) & hit_fwd_p4[NS_INFO];
  assign entry_list_fwd_p4 = relist_p4 ? info_fwd_p4[INFO_LIST_LSB+:LIST_W] :
    entry_list_p4;

endmodule
