// Entry correction at P4 and final values at P5.
// The entry read at P3 is corrected at P4 with the retired record and the P6
// write, and the source register of a drain is taken. At P5 every node word
// and entry gets the P6 write once more, so execute sees final values.
module mg_list_entry_correct (
    entry_list_fwd_p4,
    src_p4,
    list_p4,
    st_entry,
    st_sbe,
    st_dbe,
    st_co_valid,
    st_co_list,
    st_co_entry,
    code_p5,
    node_p5,
    list_p5,
    next_p5,
    prev_p5,
    info_p5,
    word_sbe_p5,
    word_dbe_p5,
    entry_list_p5,
    late_info_p5,
    entry_p5,
    entry_sbe_p5,
    entry_dbe_p5,
    source_entry_p5,
    next_we_p6,
    next_addr_p6,
    next_data_p6,
    prev_we_p6,
    prev_addr_p6,
    prev_data_p6,
    info_we_p6,
    info_addr_p6,
    info_data_p6,
    st_en_p6,
    st_list_p6,
    st_entry_p6,
    st_kind_p6,
    st_reg_p6,
    co_we_p6,
    co_list_p6,
    co_entry_p6,
    st_en_p7,
    st_list_p7,
    st_entry_p7,
    co_we_p7,
    co_list_p7,
    co_entry_p7,
    entry_fwd_p4,
    entry_sbe_fwd_p4,
    entry_dbe_fwd_p4,
    source_fwd_p4,
    next_fwd_p5,
    prev_fwd_p5,
    info_fwd_p5,
    sbe_fwd_p5,
    dbe_fwd_p5,
    entry_list_fwd_p5,
    late_info_fwd_p5,
    entry_fwd_p5,
    entry_sbe_fwd_p5,
    entry_dbe_fwd_p5,
    source_fwd_p5,
    clear_held_p5,
    clear_reg_p5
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

  // P4 stage
  input [LIST_W-1:0] entry_list_fwd_p4;
  input [SRC_W-1:0] src_p4;
  input [LIST_W-1:0] list_p4;
  input [ENTRY_W-1:0] st_entry;
  input st_sbe;
  input st_dbe;
  input [CO_COUNT-1:0] st_co_valid;
  input [CO_COUNT*LIST_W-1:0] st_co_list;
  input [CO_COUNT*ENTRY_W-1:0] st_co_entry;

  // P5 stage
  input [LOP_W-1:0] code_p5;
  input [NODE_AW-1:0] node_p5;
  input [LIST_W-1:0] list_p5;
  input [NODE_AW-1:0] next_p5;
  input [NODE_AW-1:0] prev_p5;
  input [INFO_W-1:0] info_p5;
  input [2:0] word_sbe_p5;
  input [2:0] word_dbe_p5;
  input [LIST_W-1:0] entry_list_p5;
  input late_info_p5;
  input [ENTRY_W-1:0] entry_p5;
  input entry_sbe_p5;
  input entry_dbe_p5;
  input [ENTRY_W-1:0] source_entry_p5;

  // node write at P6
  input next_we_p6;
  input [NODE_AW-1:0] next_addr_p6;
  input [NODE_AW-1:0] next_data_p6;
  input prev_we_p6;
  input [NODE_AW-1:0] prev_addr_p6;
  input [NODE_AW-1:0] prev_data_p6;
  input info_we_p6;
  input [NODE_AW-1:0] info_addr_p6;
  input [INFO_W-1:0] info_data_p6;

  // entry write at P6
  input st_en_p6;
  input [LIST_W-1:0] st_list_p6;
  input [ENTRY_W-1:0] st_entry_p6;
  input [1:0] st_kind_p6;
  input st_reg_p6;
  input co_we_p6;
  input [LIST_W-1:0] co_list_p6;
  input [ENTRY_W-1:0] co_entry_p6;

  // retired entry record
  input st_en_p7;
  input [LIST_W-1:0] st_list_p7;
  input [ENTRY_W-1:0] st_entry_p7;
  input co_we_p7;
  input [LIST_W-1:0] co_list_p7;
  input [ENTRY_W-1:0] co_entry_p7;

  // P4 results
  output [ENTRY_W-1:0] entry_fwd_p4;
  output entry_sbe_fwd_p4;
  output entry_dbe_fwd_p4;
  output [ENTRY_W-1:0] source_fwd_p4;

  // P5 results
  output [NODE_AW-1:0] next_fwd_p5;
  output [NODE_AW-1:0] prev_fwd_p5;
  output [INFO_W-1:0] info_fwd_p5;
  output [2:0] sbe_fwd_p5;
  output [2:0] dbe_fwd_p5;
  output [LIST_W-1:0] entry_list_fwd_p5;
  output late_info_fwd_p5;
  output [ENTRY_W-1:0] entry_fwd_p5;
  output entry_sbe_fwd_p5;
  output entry_dbe_fwd_p5;
  output [ENTRY_W-1:0] source_fwd_p5;
  output reg clear_held_p5;
  output reg clear_reg_p5;

  // The entry was read at the edge where the retired record landed, and the
  // RAM is read-first, so that record is applied before the P6 write.
  wire [ENTRY_W-1:0] entry_retired_p4;
  wire entry_sbe_retired_p4;
  wire entry_dbe_retired_p4;
  wire entry_retired_hit_unused_p4;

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
  ) u_entry_retired_p4 (
      .list(entry_list_fwd_p4),
      .entry_in(st_entry),
      .sbe_in(st_sbe),
      .dbe_in(st_dbe),
      .wr_en(st_en_p7),
      .wr_list(st_list_p7),
      .wr_entry(st_entry_p7),
      .co_we(co_we_p7),
      .co_list(co_list_p7),
      .co_entry(co_entry_p7),
      .entry_out(entry_retired_p4),
      .sbe_out(entry_sbe_retired_p4),
      .dbe_out(entry_dbe_retired_p4),
      .hit_out(entry_retired_hit_unused_p4)
  );

  wire entry_hit_unused_p4;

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
  ) u_entry_fwd_p4 (
      .list(entry_list_fwd_p4),
      .entry_in(entry_retired_p4),
      .sbe_in(entry_sbe_retired_p4),
      .dbe_in(entry_dbe_retired_p4),
      .wr_en(st_en_p6),
      .wr_list(st_list_p6),
      .wr_entry(st_entry_p6),
      .co_we(co_we_p6),
      .co_list(co_list_p6),
      .co_entry(co_entry_p6),
      .entry_out(entry_fwd_p4),
      .sbe_out(entry_sbe_fwd_p4),
      .dbe_out(entry_dbe_fwd_p4),
      .hit_out(entry_hit_unused_p4)
  );

  // Source list of POP, MOVE and CHECKIN from its checkout register, which
  // already holds every write up to the last edge
  wire source_reg_p4 = (src_p4 == SRC_TE) ? (CO_CASC != 0) : (CO_EMIT != 0);
  wire [ENTRY_W-1:0] source_entry_p4 = st_co_entry[source_reg_p4*ENTRY_W+:ENTRY_W];
  wire source_sbe_unused_p4;
  wire source_dbe_unused_p4;
  wire source_hit_unused_p4;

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
  ) u_source_fwd_p4 (
      .list(list_p4),
      .entry_in(source_entry_p4),
      .sbe_in(1'b0),
      .dbe_in(1'b0),
      .wr_en(st_en_p6),
      .wr_list(st_list_p6),
      .wr_entry(st_entry_p6),
      .co_we(co_we_p6),
      .co_list(co_list_p6),
      .co_entry(co_entry_p6),
      .entry_out(source_fwd_p4),
      .sbe_out(source_sbe_unused_p4),
      .dbe_out(source_dbe_unused_p4),
      .hit_out(source_hit_unused_p4)
  );

  // P5 final values

  wire [2:0] hit_fwd_p5;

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
  ) u_node_fwd_p5 (
      .node(node_p5),
      .next_in(next_p5),
      .prev_in(prev_p5),
      .info_in(info_p5),
      .sbe_in(word_sbe_p5),
      .dbe_in(word_dbe_p5),
      .wr_next_we(next_we_p6),
      .wr_next_addr(next_addr_p6),
      .wr_next_data(next_data_p6),
      .wr_prev_we(prev_we_p6),
      .wr_prev_addr(prev_addr_p6),
      .wr_prev_data(prev_data_p6),
      .wr_info_we(info_we_p6),
      .wr_info_addr(info_addr_p6),
      .wr_info_data(info_data_p6),
      .next_out(next_fwd_p5),
      .prev_out(prev_fwd_p5),
      .info_out(info_fwd_p5),
      .sbe_out(sbe_fwd_p5),
      .dbe_out(dbe_fwd_p5),
      .hit_out(hit_fwd_p5)
  );

  wire relist_p5 = (code_p5 == LOP_UNLINK) & hit_fwd_p5[NS_INFO];
  assign entry_list_fwd_p5 = relist_p5 ? info_fwd_p5[INFO_LIST_LSB+:LIST_W] :
    entry_list_p5;
  assign late_info_fwd_p5 = late_info_p5 | hit_fwd_p5[NS_INFO];

  wire entry_hit_unused_p5;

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
  ) u_entry_fwd_p5 (
      .list(entry_list_fwd_p5),
      .entry_in(entry_p5),
      .sbe_in(entry_sbe_p5),
      .dbe_in(entry_dbe_p5),
      .wr_en(st_en_p6),
      .wr_list(st_list_p6),
      .wr_entry(st_entry_p6),
      .co_we(co_we_p6),
      .co_list(co_list_p6),
      .co_entry(co_entry_p6),
      .entry_out(entry_fwd_p5),
      .sbe_out(entry_sbe_fwd_p5),
      .dbe_out(entry_dbe_fwd_p5),
      .hit_out(entry_hit_unused_p5)
  );

  wire source_sbe_unused_p5;
  wire source_dbe_unused_p5;
  wire source_hit_unused_p5;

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
  ) u_source_fwd_p5 (
      .list(list_p5),
      .entry_in(source_entry_p5),
      .sbe_in(1'b0),
      .dbe_in(1'b0),
      .wr_en(st_en_p6),
      .wr_list(st_list_p6),
      .wr_entry(st_entry_p6),
      .co_we(co_we_p6),
      .co_list(co_list_p6),
      .co_entry(co_entry_p6),
      .entry_out(source_fwd_p5),
      .sbe_out(source_sbe_unused_p5),
      .dbe_out(source_dbe_unused_p5),
      .hit_out(source_hit_unused_p5)
  );

  // A CLEAR of a checked-out list writes the RAM and frees the register.
  // Registers hold every write up to the last edge, and the P6 write is
  // folded in here because the CLEAR lands one edge later.
  reg holder_valid;
  reg [LIST_W-1:0] holder_list;
  integer holder;

  always @(*) begin
    clear_held_p5 = 1'b0;
    clear_reg_p5  = 1'b0;
    for (holder = 0; holder < CO_COUNT; holder = holder + 1) begin
      holder_valid = st_co_valid[holder];
      holder_list  = st_co_list[holder*LIST_W+:LIST_W];
      if (st_en_p6 && (st_reg_p6 == (holder != 0))) begin
        if (st_kind_p6 == ST_WR_CHECKOUT) begin
          holder_valid = 1'b1;
          holder_list  = st_list_p6;
        end else if (st_kind_p6 == ST_WR_CHECKIN) begin
          holder_valid = 1'b0;
        end
      end
      if (holder_valid && (holder_list == list_p5)) begin
        clear_held_p5 = 1'b1;
        clear_reg_p5  = (holder != 0);
      end
    end
  end

endmodule
