// Bound checkers for the RAM wrapper, node store, slot table and find-next-set

// The checkers and their binds share one file, and disable iff samples the
// asynchronous reset.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off SYNCASYNCNET */

module mg_ram_1r1w_checker #(
    parameter ADDR_W = 8,
    parameter DATA_W = 8
) (
    input logic clk,
    input logic rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [DATA_W-1:0] rd_data,
    input logic wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [DATA_W-1:0] wr_data
);
  // The wrapper has no reset, so the history starts from its declaration.
  /* verilator lint_off PROCASSINIT */
  logic past_valid = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic last_wr_en;
  logic [ADDR_W-1:0] last_wr_addr;
  logic [DATA_W-1:0] last_wr_data;

  always_ff @(posedge clk) begin
    past_valid   <= 1'b1;
    last_wr_en   <= wr_en;
    last_wr_addr <= wr_addr;
    last_wr_data <= wr_data;
  end

  // output held between reads
  a_rd_hold :
  assert property (@(posedge clk) past_valid && !rd_en |=> $stable(rd_data));

  // A read one edge after a write of its address gets the written word, even
  // when the address is written again at the read edge.
  a_rd_after_wr :
  assert property (@(posedge clk) past_valid && rd_en && last_wr_en && rd_addr == last_wr_addr
                   |=> rd_data == $past(
      last_wr_data
  ));

  c_rd_during_wr :
  cover property (@(posedge clk) past_valid && rd_en && wr_en && rd_addr == wr_addr
                  && last_wr_en && last_wr_addr == rd_addr);
endmodule

module mg_node_store_checker (
    clk,
    rst_n,
    le_ns_rd_en,
    ns_next_code,
    ns_prev_code,
    ns_info_code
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

  // The shared set is included whole and the checker reads only a part of it.
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic le_ns_rd_en;
  input logic [PTR_CODE_W-1:0] ns_next_code;
  input logic [PTR_CODE_W-1:0] ns_prev_code;
  input logic [INFO_CODE_W-1:0] ns_info_code;

  logic past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  a_words_hold :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && !le_ns_rd_en |=> $stable(
      {ns_next_code, ns_prev_code, ns_info_code}
  ));
endmodule

module mg_slot_table_checker (
    clk,
    rst_n,
    le_st_rd_en,
    le_st_rd_list,
    st_entry,
    st_sbe,
    st_dbe,
    le_st_wr_en,
    le_st_wr_list,
    le_st_wr_entry,
    le_st_wr_kind,
    le_st_wr_reg,
    st_co_valid,
    st_co_list,
    st_co_entry,
    le_st_co_we,
    le_st_co_reg,
    le_st_co_entry,
    wheel_map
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

  // The shared set is included whole and the checker reads only a part of it.
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic le_st_rd_en;
  input logic [LIST_W-1:0] le_st_rd_list;
  input logic [ENTRY_W-1:0] st_entry;
  input logic st_sbe;
  input logic st_dbe;
  input logic le_st_wr_en;
  input logic [LIST_W-1:0] le_st_wr_list;
  // Only the count field of the written entry is checked.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [ENTRY_W-1:0] le_st_wr_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [1:0] le_st_wr_kind;
  input logic le_st_wr_reg;
  input logic [CO_COUNT-1:0] st_co_valid;
  input logic [CO_COUNT*LIST_W-1:0] st_co_list;
  input logic [CO_COUNT*ENTRY_W-1:0] st_co_entry;
  input logic le_st_co_we;
  input logic le_st_co_reg;
  input logic [ENTRY_W-1:0] le_st_co_entry;
  input logic [LIST_POOL_BASE-1:0] wheel_map;

  logic past_valid;
  logic [CO_COUNT-1:0] rd_held;
  logic [CO_COUNT-1:0] wr_held;
  logic held_read;
  logic [ENTRY_W-1:0] held_read_entry;
  logic map_written;
  logic [LIST_W-1:0] map_list;
  logic map_bit;
  logic co_written;
  logic co_reg;
  logic [ENTRY_W-1:0] co_written_entry;
  logic [LIST_W-1:0] co_map_list;
  logic [LIST_W-1:0] co_wr_list;

  for (genvar r = 0; r < CO_COUNT; r++) begin : g_held
    assign rd_held[r] = st_co_valid[r] && st_co_list[r*LIST_W+:LIST_W] == le_st_rd_list;
    assign wr_held[r] = st_co_valid[r] && st_co_list[r*LIST_W+:LIST_W] == le_st_wr_list;
  end

  assign co_wr_list = st_co_list[le_st_co_reg*LIST_W+:LIST_W];

  // expected register read and last writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
      held_read <= 1'b0;
      held_read_entry <= '0;
      map_written <= 1'b0;
      map_list <= '0;
      map_bit <= 1'b0;
      co_written <= 1'b0;
      co_reg <= 1'b0;
      co_written_entry <= '0;
      co_map_list <= '0;
    end else begin
      past_valid <= 1'b1;
      map_written <= le_st_wr_en && le_st_wr_kind != 2'd3 && le_st_wr_list < LIST_POOL_BASE;
      map_list <= le_st_wr_list;
      map_bit <= le_st_wr_entry[ENTRY_COUNT_LSB+:COUNT_W] != '0;
      co_written <= le_st_co_we;
      co_reg <= le_st_co_reg;
      co_written_entry <= le_st_co_entry;
      co_map_list <= co_wr_list;
      if (le_st_rd_en) begin
        held_read <= |rd_held;
        for (int r = 0; r < CO_COUNT; r++)
        if (rd_held[r]) held_read_entry <= st_co_entry[r*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // checked-out registers
  for (genvar r = 0; r < CO_COUNT; r++) begin : g_pair
    for (genvar q = r + 1; q < CO_COUNT; q++) begin : g_other
      a_co_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(st_co_valid[r] && st_co_valid[q] &&
                         st_co_list[r*LIST_W+:LIST_W] == st_co_list[q*LIST_W+:LIST_W]));
    end
  end

  a_wr_kind :
  assert property (@(posedge clk) disable iff (!rst_n) le_st_wr_en |-> le_st_wr_kind != 2'd3);

  a_checkout_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   le_st_wr_en && le_st_wr_kind == ST_WR_CHECKOUT
                   |-> !st_co_valid[le_st_wr_reg] && wr_held == '0);

  a_checkin_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   le_st_wr_en && le_st_wr_kind == ST_WR_CHECKIN
                   |-> st_co_valid[le_st_wr_reg] &&
                       st_co_list[le_st_wr_reg*LIST_W+:LIST_W] == le_st_wr_list);

  // The register port writes a held list, never one that the entry port
  // touches in the same cycle.
  a_co_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) le_st_co_we |-> st_co_valid[le_st_co_reg]);

  a_co_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   le_st_co_we && le_st_wr_en |-> !wr_held[le_st_co_reg] &&
                   !(le_st_wr_kind != ST_WR_NORMAL && le_st_wr_reg == le_st_co_reg));

  a_co_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   co_written |-> st_co_entry[co_reg*ENTRY_W+:ENTRY_W] == co_written_entry);

  a_held_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   held_read |-> st_entry == held_read_entry && !st_sbe && !st_dbe);

  a_entry_hold :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && !le_st_rd_en |=> $stable(
      {st_entry, st_sbe, st_dbe}
  ));

  // bitmaps
  a_map_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   map_written |-> ((wheel_map >> map_list) & LIST_POOL_BASE'(1)) ==
                                   LIST_POOL_BASE'(map_bit));

  a_map_co_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   co_written && co_map_list < LIST_POOL_BASE |->
                   ((wheel_map >> co_map_list) & LIST_POOL_BASE'(1)) ==
                   LIST_POOL_BASE'(co_written_entry[ENTRY_COUNT_LSB+:COUNT_W] != '0));

  a_map_only_written :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> ((wheel_map ^ $past(
      wheel_map
  )) & ~(map_written ? (LIST_POOL_BASE'(1) << map_list) :
         '0) & ~(co_written ? (LIST_POOL_BASE'(1) << co_map_list) : '0)) == '0);

  c_read_held :
  cover property (@(posedge clk) disable iff (!rst_n) le_st_rd_en && rd_held != '0);

  c_read_checkin :
  cover property (@(posedge clk) disable iff (!rst_n)
                  le_st_rd_en && le_st_wr_en && le_st_wr_kind == ST_WR_CHECKIN
                  && le_st_rd_list == le_st_wr_list);

  c_read_co_write :
  cover property (@(posedge clk) disable iff (!rst_n)
                  le_st_rd_en && le_st_co_we && rd_held[le_st_co_reg]);
endmodule

module mg_fns_checker (
    clk,
    rst_n,
    fns_req,
    fns_level,
    fns_start,
    fns_map0,
    fns_map1,
    fns_map2,
    fns_map3,
    fns_valid,
    fns_found,
    fns_index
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

  // The shared set is included whole and the checker reads only a part of it.
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic fns_req;
  input logic [1:0] fns_level;
  input logic [L0_BITS-1:0] fns_start;
  input logic [L0_SLOTS-1:0] fns_map0;
  input logic [L1_SLOTS-1:0] fns_map1;
  input logic [L2_SLOTS-1:0] fns_map2;
  input logic [L3_SLOTS-1:0] fns_map3;
  input logic fns_valid;
  input logic fns_found;
  input logic [L0_BITS-1:0] fns_index;

  // reference search, lowest set bit at or above start
  function automatic logic [L0_BITS:0] search(input logic [1:0] level,
                                              input logic [L0_BITS-1:0] start);
    logic [L0_SLOTS-1:0] map;
    int slots;
    int first;
    begin
      case (level)
        FNS_LEVEL0: begin
          map   = fns_map0;
          slots = L0_SLOTS;
        end
        FNS_LEVEL1: begin
          map   = L0_SLOTS'(fns_map1);
          slots = L1_SLOTS;
        end
        FNS_LEVEL2: begin
          map   = L0_SLOTS'(fns_map2);
          slots = L2_SLOTS;
        end
        default: begin
          map   = L0_SLOTS'(fns_map3);
          slots = L3_SLOTS;
        end
      endcase
      first  = int'(start) % slots;
      search = '0;
      for (int i = slots - 1; i >= first; i--) if (map[i]) search = {1'b1, L0_BITS'(i)};
    end
  endfunction

  logic [FNS_LAT-1:0] expect_valid;
  logic [FNS_LAT*(L0_BITS+1)-1:0] expect_result;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid  <= '0;
      expect_result <= '0;
    end else begin
      expect_valid  <= {expect_valid[FNS_LAT-2:0], fns_req};
      expect_result <= {expect_result[(FNS_LAT-1)*(L0_BITS+1)-1:0], search(fns_level, fns_start)};
    end
  end

  a_fns_latency :
  assert property (@(posedge clk) disable iff (!rst_n) fns_valid == expect_valid[FNS_LAT-1]);

  a_fns_result :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fns_valid |-> {fns_found, fns_index} ==
                                 expect_result[(FNS_LAT-1)*(L0_BITS+1)+:L0_BITS+1]);

  c_fns_miss :
  cover property (@(posedge clk) disable iff (!rst_n) fns_valid && !fns_found);
endmodule

bind mg_ram_1r1w mg_ram_1r1w_checker #(
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W)
) u_ram_checker (
    .clk(clk),
    .rd_en(rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .wr_en(wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data)
);

bind mg_node_store mg_node_store_checker #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_node_store_checker (
    .clk(clk),
    .rst_n(rst_n),
    .le_ns_rd_en(le_ns_rd_en),
    .ns_next_code(ns_next_code),
    .ns_prev_code(ns_prev_code),
    .ns_info_code(ns_info_code)
);

bind mg_slot_table mg_slot_table_checker #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_slot_table_checker (
    .clk(clk),
    .rst_n(rst_n),
    .le_st_rd_en(le_st_rd_en),
    .le_st_rd_list(le_st_rd_list),
    .st_entry(st_entry),
    .st_sbe(st_sbe),
    .st_dbe(st_dbe),
    .le_st_wr_en(le_st_wr_en),
    .le_st_wr_list(le_st_wr_list),
    .le_st_wr_entry(le_st_wr_entry),
    .le_st_wr_kind(le_st_wr_kind),
    .le_st_wr_reg(le_st_wr_reg),
    .st_co_valid(st_co_valid),
    .st_co_list(st_co_list),
    .st_co_entry(st_co_entry),
    .le_st_co_we(le_st_co_we),
    .le_st_co_reg(le_st_co_reg),
    .le_st_co_entry(le_st_co_entry),
    .wheel_map(st_wheel_map)
);

bind mg_fns mg_fns_checker #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_fns_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fns_req(te_st_fns_req),
    .fns_level(te_st_fns_level),
    .fns_start(te_st_fns_start),
    .fns_map0(st_fns_map0),
    .fns_map1(st_fns_map1),
    .fns_map2(st_fns_map2),
    .fns_map3(st_fns_map3),
    .fns_valid(st_fns_valid),
    .fns_found(st_fns_found),
    .fns_index(st_fns_index)
);
