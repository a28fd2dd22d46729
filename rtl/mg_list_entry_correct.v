// Entry correction at S4 and final values at S5.
// The entry read at S3 is corrected at S4 with the retired record and the S6
// write, and the source register of a drain is taken. At S5 every node word
// and entry gets the S6 write once more, so execute sees final values.
module mg_list_entry_correct (
    le_entry_list_fwd_s4,
    le_src_s4,
    le_list_s4,
    st_entry,
    st_sbe,
    st_dbe,
    st_co_valid,
    st_co_list,
    st_co_entry,
    le_code_s5,
    le_node_s5,
    le_list_s5,
    le_next_s5,
    le_prev_s5,
    le_info_s5,
    le_word_sbe_s5,
    le_word_dbe_s5,
    le_entry_list_s5,
    le_late_info_s5,
    le_entry_s5,
    le_entry_sbe_s5,
    le_entry_dbe_s5,
    le_source_entry_s5,
    le_next_we_s6,
    le_next_addr_s6,
    le_next_data_s6,
    le_prev_we_s6,
    le_prev_addr_s6,
    le_prev_data_s6,
    le_info_we_s6,
    le_info_addr_s6,
    le_info_data_s6,
    le_st_en_s6,
    le_st_list_s6,
    le_st_entry_s6,
    le_st_kind_s6,
    le_st_reg_s6,
    le_co_we_s6,
    le_co_list_s6,
    le_co_entry_s6,
    le_st_en_s7,
    le_st_list_s7,
    le_st_entry_s7,
    le_co_we_s7,
    le_co_list_s7,
    le_co_entry_s7,
    le_entry_fwd_s4,
    le_entry_sbe_fwd_s4,
    le_entry_dbe_fwd_s4,
    le_source_fwd_s4,
    le_next_fwd_s5,
    le_prev_fwd_s5,
    le_info_fwd_s5,
    le_sbe_fwd_s5,
    le_dbe_fwd_s5,
    le_entry_list_fwd_s5,
    le_late_info_fwd_s5,
    le_entry_fwd_s5,
    le_entry_sbe_fwd_s5,
    le_entry_dbe_fwd_s5,
    le_source_fwd_s5,
    le_clear_held_s5,
    le_clear_reg_s5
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

  // S4 stage
  input [LIST_W-1:0] le_entry_list_fwd_s4;
  input [SRC_W-1:0] le_src_s4;
  input [LIST_W-1:0] le_list_s4;
  input [ENTRY_W-1:0] st_entry;
  input st_sbe;
  input st_dbe;
  input [CO_COUNT-1:0] st_co_valid;
  input [CO_COUNT*LIST_W-1:0] st_co_list;
  input [CO_COUNT*ENTRY_W-1:0] st_co_entry;

  // S5 stage
  input [LOP_W-1:0] le_code_s5;
  input [NODE_AW-1:0] le_node_s5;
  input [LIST_W-1:0] le_list_s5;
  input [NODE_AW-1:0] le_next_s5;
  input [NODE_AW-1:0] le_prev_s5;
  input [INFO_W-1:0] le_info_s5;
  input [2:0] le_word_sbe_s5;
  input [2:0] le_word_dbe_s5;
  input [LIST_W-1:0] le_entry_list_s5;
  input le_late_info_s5;
  input [ENTRY_W-1:0] le_entry_s5;
  input le_entry_sbe_s5;
  input le_entry_dbe_s5;
  input [ENTRY_W-1:0] le_source_entry_s5;

  // node write at S6
  input le_next_we_s6;
  input [NODE_AW-1:0] le_next_addr_s6;
  input [NODE_AW-1:0] le_next_data_s6;
  input le_prev_we_s6;
  input [NODE_AW-1:0] le_prev_addr_s6;
  input [NODE_AW-1:0] le_prev_data_s6;
  input le_info_we_s6;
  input [NODE_AW-1:0] le_info_addr_s6;
  input [INFO_W-1:0] le_info_data_s6;

  // entry write at S6
  input le_st_en_s6;
  input [LIST_W-1:0] le_st_list_s6;
  input [ENTRY_W-1:0] le_st_entry_s6;
  input [1:0] le_st_kind_s6;
  input le_st_reg_s6;
  input le_co_we_s6;
  input [LIST_W-1:0] le_co_list_s6;
  input [ENTRY_W-1:0] le_co_entry_s6;

  // retired entry record
  input le_st_en_s7;
  input [LIST_W-1:0] le_st_list_s7;
  input [ENTRY_W-1:0] le_st_entry_s7;
  input le_co_we_s7;
  input [LIST_W-1:0] le_co_list_s7;
  input [ENTRY_W-1:0] le_co_entry_s7;

  // S4 results
  output [ENTRY_W-1:0] le_entry_fwd_s4;
  output le_entry_sbe_fwd_s4;
  output le_entry_dbe_fwd_s4;
  output [ENTRY_W-1:0] le_source_fwd_s4;

  // S5 results
  output [NODE_AW-1:0] le_next_fwd_s5;
  output [NODE_AW-1:0] le_prev_fwd_s5;
  output [INFO_W-1:0] le_info_fwd_s5;
  output [2:0] le_sbe_fwd_s5;
  output [2:0] le_dbe_fwd_s5;
  output [LIST_W-1:0] le_entry_list_fwd_s5;
  output le_late_info_fwd_s5;
  output [ENTRY_W-1:0] le_entry_fwd_s5;
  output le_entry_sbe_fwd_s5;
  output le_entry_dbe_fwd_s5;
  output [ENTRY_W-1:0] le_source_fwd_s5;
  output reg le_clear_held_s5;
  output reg le_clear_reg_s5;

  // The entry was read at the edge where the retired record landed, and the
  // RAM is read-first, so that record is applied before the S6 write.
  wire [ENTRY_W-1:0] le_entry_retired_s4;
  wire le_entry_sbe_retired_s4;
  wire le_entry_dbe_retired_s4;
  wire le_entry_retired_hit_unused_s4;

  mg_list_forward_entry #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_entry_retired_s4 (
      .le_list(le_entry_list_fwd_s4),
      .le_entry_in(st_entry),
      .le_sbe_in(st_sbe),
      .le_dbe_in(st_dbe),
      .le_wr_en(le_st_en_s7),
      .le_wr_list(le_st_list_s7),
      .le_wr_entry(le_st_entry_s7),
      .le_co_we(le_co_we_s7),
      .le_co_list(le_co_list_s7),
      .le_co_entry(le_co_entry_s7),
      .le_entry_out(le_entry_retired_s4),
      .le_sbe_out(le_entry_sbe_retired_s4),
      .le_dbe_out(le_entry_dbe_retired_s4),
      .le_hit_out(le_entry_retired_hit_unused_s4)
  );

  wire le_entry_hit_unused_s4;

  mg_list_forward_entry #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_entry_fwd_s4 (
      .le_list(le_entry_list_fwd_s4),
      .le_entry_in(le_entry_retired_s4),
      .le_sbe_in(le_entry_sbe_retired_s4),
      .le_dbe_in(le_entry_dbe_retired_s4),
      .le_wr_en(le_st_en_s6),
      .le_wr_list(le_st_list_s6),
      .le_wr_entry(le_st_entry_s6),
      .le_co_we(le_co_we_s6),
      .le_co_list(le_co_list_s6),
      .le_co_entry(le_co_entry_s6),
      .le_entry_out(le_entry_fwd_s4),
      .le_sbe_out(le_entry_sbe_fwd_s4),
      .le_dbe_out(le_entry_dbe_fwd_s4),
      .le_hit_out(le_entry_hit_unused_s4)
  );

  // Source list of POP, MOVE and CHECKIN from its checkout register, which
  // already holds every write up to the last edge
  wire le_source_reg_s4 = (le_src_s4 == SRC_TE) ? (CO_CASC != 0) : (CO_EMIT != 0);
  wire [ENTRY_W-1:0] le_source_entry_s4 = st_co_entry[le_source_reg_s4*ENTRY_W+:ENTRY_W];
  wire le_source_sbe_unused_s4;
  wire le_source_dbe_unused_s4;
  wire le_source_hit_unused_s4;

  mg_list_forward_entry #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_source_fwd_s4 (
      .le_list(le_list_s4),
      .le_entry_in(le_source_entry_s4),
      .le_sbe_in(1'b0),
      .le_dbe_in(1'b0),
      .le_wr_en(le_st_en_s6),
      .le_wr_list(le_st_list_s6),
      .le_wr_entry(le_st_entry_s6),
      .le_co_we(le_co_we_s6),
      .le_co_list(le_co_list_s6),
      .le_co_entry(le_co_entry_s6),
      .le_entry_out(le_source_fwd_s4),
      .le_sbe_out(le_source_sbe_unused_s4),
      .le_dbe_out(le_source_dbe_unused_s4),
      .le_hit_out(le_source_hit_unused_s4)
  );

  // S5 final values

  wire [2:0] le_hit_fwd_s5;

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
  ) u_node_fwd_s5 (
      .le_node(le_node_s5),
      .le_next_in(le_next_s5),
      .le_prev_in(le_prev_s5),
      .le_info_in(le_info_s5),
      .le_sbe_in(le_word_sbe_s5),
      .le_dbe_in(le_word_dbe_s5),
      .le_wr_next_we(le_next_we_s6),
      .le_wr_next_addr(le_next_addr_s6),
      .le_wr_next_data(le_next_data_s6),
      .le_wr_prev_we(le_prev_we_s6),
      .le_wr_prev_addr(le_prev_addr_s6),
      .le_wr_prev_data(le_prev_data_s6),
      .le_wr_info_we(le_info_we_s6),
      .le_wr_info_addr(le_info_addr_s6),
      .le_wr_info_data(le_info_data_s6),
      .le_next_out(le_next_fwd_s5),
      .le_prev_out(le_prev_fwd_s5),
      .le_info_out(le_info_fwd_s5),
      .le_sbe_out(le_sbe_fwd_s5),
      .le_dbe_out(le_dbe_fwd_s5),
      .le_hit_out(le_hit_fwd_s5)
  );

  wire le_relist_s5 = (le_code_s5 == LOP_UNLINK) & le_hit_fwd_s5[NS_INFO];
  assign le_entry_list_fwd_s5 = le_relist_s5 ? le_info_fwd_s5[INFO_LIST_LSB+:LIST_W] :
    le_entry_list_s5;
  assign le_late_info_fwd_s5 = le_late_info_s5 | le_hit_fwd_s5[NS_INFO];

  wire le_entry_hit_unused_s5;

  mg_list_forward_entry #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_entry_fwd_s5 (
      .le_list(le_entry_list_fwd_s5),
      .le_entry_in(le_entry_s5),
      .le_sbe_in(le_entry_sbe_s5),
      .le_dbe_in(le_entry_dbe_s5),
      .le_wr_en(le_st_en_s6),
      .le_wr_list(le_st_list_s6),
      .le_wr_entry(le_st_entry_s6),
      .le_co_we(le_co_we_s6),
      .le_co_list(le_co_list_s6),
      .le_co_entry(le_co_entry_s6),
      .le_entry_out(le_entry_fwd_s5),
      .le_sbe_out(le_entry_sbe_fwd_s5),
      .le_dbe_out(le_entry_dbe_fwd_s5),
      .le_hit_out(le_entry_hit_unused_s5)
  );

  wire le_source_sbe_unused_s5;
  wire le_source_dbe_unused_s5;
  wire le_source_hit_unused_s5;

  mg_list_forward_entry #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_source_fwd_s5 (
      .le_list(le_list_s5),
      .le_entry_in(le_source_entry_s5),
      .le_sbe_in(1'b0),
      .le_dbe_in(1'b0),
      .le_wr_en(le_st_en_s6),
      .le_wr_list(le_st_list_s6),
      .le_wr_entry(le_st_entry_s6),
      .le_co_we(le_co_we_s6),
      .le_co_list(le_co_list_s6),
      .le_co_entry(le_co_entry_s6),
      .le_entry_out(le_source_fwd_s5),
      .le_sbe_out(le_source_sbe_unused_s5),
      .le_dbe_out(le_source_dbe_unused_s5),
      .le_hit_out(le_source_hit_unused_s5)
  );

  // A CLEAR of a checked-out list writes the RAM and frees the register.
  // Registers hold every write up to the last edge, and the S6 write is
  // folded in here because the CLEAR lands one edge later.
  reg le_holder_valid;
  reg [LIST_W-1:0] le_holder_list;
  integer holder;

  always @(*) begin
    le_clear_held_s5 = 1'b0;
    le_clear_reg_s5  = 1'b0;
    for (holder = 0; holder < CO_COUNT; holder = holder + 1) begin
      le_holder_valid = st_co_valid[holder];
      le_holder_list  = st_co_list[holder*LIST_W+:LIST_W];
      if (le_st_en_s6 && (le_st_reg_s6 == (holder != 0))) begin
        if (le_st_kind_s6 == ST_WR_CHECKOUT) begin
          le_holder_valid = 1'b1;
          le_holder_list  = le_st_list_s6;
        end else if (le_st_kind_s6 == ST_WR_CHECKIN) begin
          le_holder_valid = 1'b0;
        end
      end
      if (le_holder_valid && (le_holder_list == le_list_s5)) begin
        le_clear_held_s5 = 1'b1;
        le_clear_reg_s5  = (holder != 0);
      end
    end
  end

endmodule
