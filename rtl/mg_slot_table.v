// Head, tail and count of every list, with the checked-out list registers,
// the wheel occupancy bitmaps and the find-next-set.
// Entries live SECDED-coded in one 1R1W RAM. A checked-out list lives in its
// register instead, and a read or an update of that list goes to the register.
// A second write port updates a register directly, so that a MOVE can change
// its checked-out source and its destination in one cycle. Reads and writes
// that meet on one list at one edge see the value from before the write,
// because the list engine forwards its own writes.
module mg_slot_table (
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
    te_st_fns_req,
    te_st_fns_level,
    te_st_fns_start,
    st_fns_valid,
    st_fns_found,
    st_fns_index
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
  input rst_n;

  // read, list at P3, entry at P4
  input le_st_rd_en;
  input [LIST_W-1:0] le_st_rd_list;
  output [ENTRY_W-1:0] st_entry;
  output st_sbe;
  output st_dbe;

  // write at P6
  input le_st_wr_en;
  input [LIST_W-1:0] le_st_wr_list;
  input [ENTRY_W-1:0] le_st_wr_entry;
  input [1:0] le_st_wr_kind;
  input le_st_wr_reg;

  // checked-out list registers, with their own entry write port at P6
  output [CO_COUNT-1:0] st_co_valid;
  output [CO_COUNT*LIST_W-1:0] st_co_list;
  output [CO_COUNT*ENTRY_W-1:0] st_co_entry;
  input le_st_co_we;
  input le_st_co_reg;
  input [ENTRY_W-1:0] le_st_co_entry;

  // find-next-set over one wheel level, FNS_LAT cycles
  input te_st_fns_req;
  input [1:0] te_st_fns_level;
  input [L0_BITS-1:0] te_st_fns_start;
  output st_fns_valid;
  output st_fns_found;
  output [L0_BITS-1:0] st_fns_index;

  // write decode
  wire wr_normal = le_st_wr_en && (le_st_wr_kind == ST_WR_NORMAL);
  wire wr_checkout = le_st_wr_en && (le_st_wr_kind == ST_WR_CHECKOUT);
  wire wr_checkin = le_st_wr_en && (le_st_wr_kind == ST_WR_CHECKIN);
  wire [COUNT_W-1:0] wr_count = le_st_wr_entry[ENTRY_COUNT_LSB+:COUNT_W];

  // checked-out list registers
  reg [CO_COUNT-1:0] co_valid;
  reg [CO_COUNT*LIST_W-1:0] co_list;
  reg [CO_COUNT*ENTRY_W-1:0] co_entry;
  wire [CO_COUNT-1:0] rd_held;
  wire [CO_COUNT-1:0] wr_held;
  wire [CO_COUNT*ENTRY_W-1:0] rd_held_entry;

  genvar r;
  generate
    for (r = 0; r < CO_COUNT; r = r + 1) begin : g_co
      wire [LIST_W-1:0] list = co_list[r*LIST_W+:LIST_W];
      wire selected = (le_st_wr_reg == r);
      wire co_selected = le_st_co_we && (le_st_co_reg == r);

      assign rd_held[r] = co_valid[r] && (list == le_st_rd_list);
      assign wr_held[r] = co_valid[r] && (list == le_st_wr_list);
      assign rd_held_entry[r*ENTRY_W+:ENTRY_W] = co_entry[r*ENTRY_W+:ENTRY_W] &
                                                 {ENTRY_W{rd_held[r]}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          co_valid[r] <= 1'b0;
          co_list[r*LIST_W+:LIST_W] <= {LIST_W{1'b0}};
          co_entry[r*ENTRY_W+:ENTRY_W] <= {ENTRY_W{1'b0}};
        end else if (wr_checkout && selected) begin
          co_valid[r] <= 1'b1;
          co_list[r*LIST_W+:LIST_W] <= le_st_wr_list;
          co_entry[r*ENTRY_W+:ENTRY_W] <= le_st_wr_entry;
        end else if (wr_checkin && selected) begin
          co_valid[r] <= 1'b0;
        end else if (co_selected) begin
          co_entry[r*ENTRY_W+:ENTRY_W] <= le_st_co_entry;
        end else if (wr_normal && wr_held[r]) begin
          co_entry[r*ENTRY_W+:ENTRY_W] <= le_st_wr_entry;
        end
      end
    end
  endgenerate

  assign st_co_valid = co_valid;
  assign st_co_list  = co_list;
  assign st_co_entry = co_entry;

  // entry RAM
  wire ram_wr_en = (wr_normal && !(|wr_held)) || wr_checkin;
  wire [ENTRY_CODE_W-1:0] ram_wr_code;
  wire [ENTRY_CODE_W-1:0] ram_rd_code;

  mg_secded_enc #(
      .DATA_W(ENTRY_W)
  ) u_enc (
      .data(le_st_wr_entry),
      .code(ram_wr_code)
  );

  mg_ram_1r1w #(
      .ADDR_W(LIST_W),
      .DATA_W(ENTRY_CODE_W)
  ) u_ram (
      .clk(clk),
      .rd_en(le_st_rd_en),
      .rd_addr(le_st_rd_list),
      .rd_data(ram_rd_code),
      .wr_en(ram_wr_en),
      .wr_addr(le_st_wr_list),
      .wr_data(ram_wr_code)
  );

  // A read of a held list captures the register at the read edge, next to
  // the RAM read, so both sources give their entry in P4.
  reg rd_from_reg;
  reg [ENTRY_W-1:0] rd_reg_entry;
  reg [ENTRY_W-1:0] held_entry;
  integer i;

  always @(*) begin
    held_entry = {ENTRY_W{1'b0}};
    for (i = 0; i < CO_COUNT; i = i + 1)
    held_entry = held_entry | rd_held_entry[i*ENTRY_W+:ENTRY_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_from_reg  <= 1'b0;
      rd_reg_entry <= {ENTRY_W{1'b0}};
    end else if (le_st_rd_en) begin
      rd_from_reg  <= |rd_held;
      rd_reg_entry <= held_entry;
    end
  end

  // P4 entry
  wire [ENTRY_W-1:0] ram_entry;
  wire ram_sbe;
  wire ram_dbe;

  mg_secded_dec #(
      .DATA_W(ENTRY_W)
  ) u_dec (
      .code(ram_rd_code),
      .data(ram_entry),
      .single_err(ram_sbe),
      .double_err(ram_dbe)
  );

  assign st_entry = rd_from_reg ? rd_reg_entry : ram_entry;
  assign st_sbe   = !rd_from_reg && ram_sbe;
  assign st_dbe   = !rd_from_reg && ram_dbe;

  // Occupancy of every wheel list, indexed by list id. Any entry write of a
  // wheel list updates its bit, whether it lands in the RAM or a register. The
  // two write ports never carry the same list in one cycle.
  reg [LIST_POOL_BASE-1:0] wheel_map;
  wire map_wr = wr_normal || wr_checkout || wr_checkin;
  wire map_bit = wr_count != {COUNT_W{1'b0}};
  wire [LIST_W-1:0] co_wr_list = co_list[le_st_co_reg*LIST_W+:LIST_W];
  wire co_map_wr = le_st_co_we && co_valid[le_st_co_reg];
  wire co_map_bit = le_st_co_entry[ENTRY_COUNT_LSB+:COUNT_W] != {COUNT_W{1'b0}};

  genvar s;
  generate
    for (s = 0; s < LIST_POOL_BASE; s = s + 1) begin : g_map
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) wheel_map[s] <= 1'b0;
        else if (co_map_wr && (co_wr_list == s)) wheel_map[s] <= co_map_bit;
        else if (map_wr && (le_st_wr_list == s)) wheel_map[s] <= map_bit;
      end
    end
  endgenerate

  // find-next-set
  mg_fns #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_fns (
      .clk(clk),
      .rst_n(rst_n),
      .fns_req(te_st_fns_req),
      .fns_level(te_st_fns_level),
      .fns_start(te_st_fns_start),
      .fns_map0(wheel_map[LIST_L0_BASE+:L0_SLOTS]),
      .fns_map1(wheel_map[LIST_L1_BASE+:L1_SLOTS]),
      .fns_map2(wheel_map[LIST_L2_BASE+:L2_SLOTS]),
      .fns_map3(wheel_map[LIST_L3_BASE+:L3_SLOTS]),
      .fns_valid(st_fns_valid),
      .fns_found(st_fns_found),
      .fns_index(st_fns_index)
  );

endmodule
