// Node-word correction, S2 to S4.
// The code words read at S1 are SECDED decoded at S2, then corrected with the
// retired record and the S6 write, and again with the S6 write at S3 and S4.
// The list whose entry S3 reads, the MOVE destination among them, is chosen
// here as well.
module mg_list_node_correct (
    le_code_s2,
    le_node_s2,
    le_list_s2,
    ns_next_code,
    ns_prev_code,
    ns_info_code,
    le_code_s3,
    le_node_s3,
    le_next_s3,
    le_prev_s3,
    le_info_s3,
    le_word_sbe_s3,
    le_word_dbe_s3,
    le_entry_list_s3,
    le_code_s4,
    le_node_s4,
    le_next_s4,
    le_prev_s4,
    le_info_s4,
    le_word_sbe_s4,
    le_word_dbe_s4,
    le_entry_list_s4,
    le_next_we_s6,
    le_next_addr_s6,
    le_next_data_s6,
    le_prev_we_s6,
    le_prev_addr_s6,
    le_prev_data_s6,
    le_info_we_s6,
    le_info_addr_s6,
    le_info_data_s6,
    le_next_we_s7,
    le_next_addr_s7,
    le_next_data_s7,
    le_prev_we_s7,
    le_prev_addr_s7,
    le_prev_data_s7,
    le_info_we_s7,
    le_info_addr_s7,
    le_info_data_s7,
    le_next_fwd_s2,
    le_prev_fwd_s2,
    le_info_fwd_s2,
    le_sbe_fwd_s2,
    le_dbe_fwd_s2,
    le_move_list_s2,
    le_entry_list_s2,
    le_next_fwd_s3,
    le_prev_fwd_s3,
    le_info_fwd_s3,
    le_sbe_fwd_s3,
    le_dbe_fwd_s3,
    le_hit_fwd_s3,
    le_entry_list_fwd_s3,
    le_next_fwd_s4,
    le_prev_fwd_s4,
    le_info_fwd_s4,
    le_sbe_fwd_s4,
    le_dbe_fwd_s4,
    le_hit_fwd_s4,
    le_entry_list_fwd_s4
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

  // S2 stage
  input [LOP_W-1:0] le_code_s2;
  input [NODE_AW-1:0] le_node_s2;
  input [LIST_W-1:0] le_list_s2;
  input [PTR_CODE_W-1:0] ns_next_code;
  input [PTR_CODE_W-1:0] ns_prev_code;
  input [INFO_CODE_W-1:0] ns_info_code;

  // S3 stage
  input [LOP_W-1:0] le_code_s3;
  input [NODE_AW-1:0] le_node_s3;
  input [NODE_AW-1:0] le_next_s3;
  input [NODE_AW-1:0] le_prev_s3;
  input [INFO_W-1:0] le_info_s3;
  input [2:0] le_word_sbe_s3;
  input [2:0] le_word_dbe_s3;
  input [LIST_W-1:0] le_entry_list_s3;

  // S4 stage
  input [LOP_W-1:0] le_code_s4;
  input [NODE_AW-1:0] le_node_s4;
  input [NODE_AW-1:0] le_next_s4;
  input [NODE_AW-1:0] le_prev_s4;
  input [INFO_W-1:0] le_info_s4;
  input [2:0] le_word_sbe_s4;
  input [2:0] le_word_dbe_s4;
  input [LIST_W-1:0] le_entry_list_s4;

  // write at S6
  input le_next_we_s6;
  input [NODE_AW-1:0] le_next_addr_s6;
  input [NODE_AW-1:0] le_next_data_s6;
  input le_prev_we_s6;
  input [NODE_AW-1:0] le_prev_addr_s6;
  input [NODE_AW-1:0] le_prev_data_s6;
  input le_info_we_s6;
  input [NODE_AW-1:0] le_info_addr_s6;
  input [INFO_W-1:0] le_info_data_s6;

  // retired record
  input le_next_we_s7;
  input [NODE_AW-1:0] le_next_addr_s7;
  input [NODE_AW-1:0] le_next_data_s7;
  input le_prev_we_s7;
  input [NODE_AW-1:0] le_prev_addr_s7;
  input [NODE_AW-1:0] le_prev_data_s7;
  input le_info_we_s7;
  input [NODE_AW-1:0] le_info_addr_s7;
  input [INFO_W-1:0] le_info_data_s7;

  // S2 results
  output [NODE_AW-1:0] le_next_fwd_s2;
  output [NODE_AW-1:0] le_prev_fwd_s2;
  output [INFO_W-1:0] le_info_fwd_s2;
  output [2:0] le_sbe_fwd_s2;
  output [2:0] le_dbe_fwd_s2;
  output reg [LIST_W-1:0] le_move_list_s2;
  output [LIST_W-1:0] le_entry_list_s2;

  // S3 results
  output [NODE_AW-1:0] le_next_fwd_s3;
  output [NODE_AW-1:0] le_prev_fwd_s3;
  output [INFO_W-1:0] le_info_fwd_s3;
  output [2:0] le_sbe_fwd_s3;
  output [2:0] le_dbe_fwd_s3;
  output [2:0] le_hit_fwd_s3;
  output [LIST_W-1:0] le_entry_list_fwd_s3;

  // S4 results
  output [NODE_AW-1:0] le_next_fwd_s4;
  output [NODE_AW-1:0] le_prev_fwd_s4;
  output [INFO_W-1:0] le_info_fwd_s4;
  output [2:0] le_sbe_fwd_s4;
  output [2:0] le_dbe_fwd_s4;
  output [2:0] le_hit_fwd_s4;
  output [LIST_W-1:0] le_entry_list_fwd_s4;

  // S2 decode

  wire [NODE_AW-1:0] le_next_dec_s2;
  wire [NODE_AW-1:0] le_prev_dec_s2;
  wire [INFO_W-1:0] le_info_dec_s2;
  wire [2:0] le_sbe_dec_s2;
  wire [2:0] le_dbe_dec_s2;

  mg_secded_dec #(
      .DATA_W(NODE_AW)
  ) u_next_dec (
      .code(ns_next_code),
      .data(le_next_dec_s2),
      .single_err(le_sbe_dec_s2[NS_NEXT]),
      .double_err(le_dbe_dec_s2[NS_NEXT])
  );

  mg_secded_dec #(
      .DATA_W(NODE_AW)
  ) u_prev_dec (
      .code(ns_prev_code),
      .data(le_prev_dec_s2),
      .single_err(le_sbe_dec_s2[NS_PREV]),
      .double_err(le_dbe_dec_s2[NS_PREV])
  );

  mg_secded_dec #(
      .DATA_W(INFO_W)
  ) u_info_dec (
      .code(ns_info_code),
      .data(le_info_dec_s2),
      .single_err(le_sbe_dec_s2[NS_INFO]),
      .double_err(le_dbe_dec_s2[NS_INFO])
  );

  // S2 node words

  wire [NODE_AW-1:0] le_next_retired_s2;
  wire [NODE_AW-1:0] le_prev_retired_s2;
  wire [INFO_W-1:0] le_info_retired_s2;
  wire [2:0] le_sbe_retired_s2;
  wire [2:0] le_dbe_retired_s2;
  wire [2:0] le_retired_hit_unused_s2;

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
  ) u_node_retired_s2 (
      .le_node(le_node_s2),
      .le_next_in(le_next_dec_s2),
      .le_prev_in(le_prev_dec_s2),
      .le_info_in(le_info_dec_s2),
      .le_sbe_in(le_sbe_dec_s2),
      .le_dbe_in(le_dbe_dec_s2),
      .le_wr_next_we(le_next_we_s7),
      .le_wr_next_addr(le_next_addr_s7),
      .le_wr_next_data(le_next_data_s7),
      .le_wr_prev_we(le_prev_we_s7),
      .le_wr_prev_addr(le_prev_addr_s7),
      .le_wr_prev_data(le_prev_data_s7),
      .le_wr_info_we(le_info_we_s7),
      .le_wr_info_addr(le_info_addr_s7),
      .le_wr_info_data(le_info_data_s7),
      .le_next_out(le_next_retired_s2),
      .le_prev_out(le_prev_retired_s2),
      .le_info_out(le_info_retired_s2),
      .le_sbe_out(le_sbe_retired_s2),
      .le_dbe_out(le_dbe_retired_s2),
      .le_hit_out(le_retired_hit_unused_s2)
  );

  wire [2:0] le_forward_hit_unused_s2;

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
  ) u_node_fwd_s2 (
      .le_node(le_node_s2),
      .le_next_in(le_next_retired_s2),
      .le_prev_in(le_prev_retired_s2),
      .le_info_in(le_info_retired_s2),
      .le_sbe_in(le_sbe_retired_s2),
      .le_dbe_in(le_dbe_retired_s2),
      .le_wr_next_we(le_next_we_s6),
      .le_wr_next_addr(le_next_addr_s6),
      .le_wr_next_data(le_next_data_s6),
      .le_wr_prev_we(le_prev_we_s6),
      .le_wr_prev_addr(le_prev_addr_s6),
      .le_wr_prev_data(le_prev_data_s6),
      .le_wr_info_we(le_info_we_s6),
      .le_wr_info_addr(le_info_addr_s6),
      .le_wr_info_data(le_info_data_s6),
      .le_next_out(le_next_fwd_s2),
      .le_prev_out(le_prev_fwd_s2),
      .le_info_out(le_info_fwd_s2),
      .le_sbe_out(le_sbe_fwd_s2),
      .le_dbe_out(le_dbe_fwd_s2),
      .le_hit_out(le_forward_hit_unused_s2)
  );

  // Cascade destination from the order key, one level below the source
  wire [HYPER_SHIFT-1:0] le_wheel_key_s2 = le_info_fwd_s2[INFO_KEY_LSB+:HYPER_SHIFT];

  always @(*) begin
    if (le_list_s2 >= L3_FIRST) begin
      le_move_list_s2 = L2_FIRST + {{(LIST_W - L2_BITS) {1'b0}}, le_wheel_key_s2[SUPER_SHIFT+:L2_BITS]};
    end else if (le_list_s2 >= L2_FIRST) begin
      le_move_list_s2 = L1_FIRST + {{(LIST_W - L1_BITS) {1'b0}}, le_wheel_key_s2[PAGE_SHIFT+:L1_BITS]};
    end else begin
      le_move_list_s2 = L0_FIRST + {{(LIST_W - L0_BITS) {1'b0}}, le_wheel_key_s2[0+:L0_BITS]};
    end
  end

  // List whose entry is read at S3
  wire le_is_unlink_s2 = (le_code_s2 == LOP_UNLINK);
  wire le_is_move_s2 = (le_code_s2 == LOP_MOVE);
  assign le_entry_list_s2 = le_is_unlink_s2 ? le_info_fwd_s2[INFO_LIST_LSB+:LIST_W] :
    le_is_move_s2 ? le_move_list_s2 : le_list_s2;


  // S3 node words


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
  ) u_node_fwd_s3 (
      .le_node(le_node_s3),
      .le_next_in(le_next_s3),
      .le_prev_in(le_prev_s3),
      .le_info_in(le_info_s3),
      .le_sbe_in(le_word_sbe_s3),
      .le_dbe_in(le_word_dbe_s3),
      .le_wr_next_we(le_next_we_s6),
      .le_wr_next_addr(le_next_addr_s6),
      .le_wr_next_data(le_next_data_s6),
      .le_wr_prev_we(le_prev_we_s6),
      .le_wr_prev_addr(le_prev_addr_s6),
      .le_wr_prev_data(le_prev_data_s6),
      .le_wr_info_we(le_info_we_s6),
      .le_wr_info_addr(le_info_addr_s6),
      .le_wr_info_data(le_info_data_s6),
      .le_next_out(le_next_fwd_s3),
      .le_prev_out(le_prev_fwd_s3),
      .le_info_out(le_info_fwd_s3),
      .le_sbe_out(le_sbe_fwd_s3),
      .le_dbe_out(le_dbe_fwd_s3),
      .le_hit_out(le_hit_fwd_s3)
  );

  // An UNLINK follows its node when an older operation moves it to another
  // list. That operation wrote the new list's entry, so entry forwarding on
  // the new list id supplies the right value.
  wire le_relist_s3 = (le_code_s3 == LOP_UNLINK) & le_hit_fwd_s3[NS_INFO];
  assign le_entry_list_fwd_s3 = le_relist_s3 ? le_info_fwd_s3[INFO_LIST_LSB+:LIST_W] :
    le_entry_list_s3;


  // S4 node words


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
  ) u_node_fwd_s4 (
      .le_node(le_node_s4),
      .le_next_in(le_next_s4),
      .le_prev_in(le_prev_s4),
      .le_info_in(le_info_s4),
      .le_sbe_in(le_word_sbe_s4),
      .le_dbe_in(le_word_dbe_s4),
      .le_wr_next_we(le_next_we_s6),
      .le_wr_next_addr(le_next_addr_s6),
      .le_wr_next_data(le_next_data_s6),
      .le_wr_prev_we(le_prev_we_s6),
      .le_wr_prev_addr(le_prev_addr_s6),
      .le_wr_prev_data(le_prev_data_s6),
      .le_wr_info_we(le_info_we_s6),
      .le_wr_info_addr(le_info_addr_s6),
      .le_wr_info_data(le_info_data_s6),
      .le_next_out(le_next_fwd_s4),
      .le_prev_out(le_prev_fwd_s4),
      .le_info_out(le_info_fwd_s4),
      .le_sbe_out(le_sbe_fwd_s4),
      .le_dbe_out(le_dbe_fwd_s4),
      .le_hit_out(le_hit_fwd_s4)
  );

  wire le_relist_s4 = (le_code_s4 == LOP_UNLINK) & le_hit_fwd_s4[NS_INFO];
  assign le_entry_list_fwd_s4 = le_relist_s4 ? le_info_fwd_s4[INFO_LIST_LSB+:LIST_W] :
    le_entry_list_s4;

endmodule
