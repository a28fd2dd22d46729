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

  // read, list at S3, entry at S4
  input le_st_rd_en;
  input [LIST_W-1:0] le_st_rd_list;
  output [ENTRY_W-1:0] st_entry;
  output st_sbe;
  output st_dbe;

  // write at S6
  input le_st_wr_en;
  input [LIST_W-1:0] le_st_wr_list;
  input [ENTRY_W-1:0] le_st_wr_entry;
  input [1:0] le_st_wr_kind;
  input le_st_wr_reg;

  // checked-out list registers, with their own entry write port at S6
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
  wire st_wr_normal = le_st_wr_en && (le_st_wr_kind == ST_WR_NORMAL);
  wire st_wr_checkout = le_st_wr_en && (le_st_wr_kind == ST_WR_CHECKOUT);
  wire st_wr_checkin = le_st_wr_en && (le_st_wr_kind == ST_WR_CHECKIN);
  wire [COUNT_W-1:0] st_wr_count = le_st_wr_entry[ENTRY_COUNT_LSB+:COUNT_W];

  // checked-out list registers
  reg [CO_COUNT-1:0] st_co_valid_q;
  reg [CO_COUNT*LIST_W-1:0] st_co_list_q;
  reg [CO_COUNT*ENTRY_W-1:0] st_co_entry_q;
  wire [CO_COUNT-1:0] st_rd_held;
  wire [CO_COUNT-1:0] st_wr_held;
  wire [CO_COUNT*ENTRY_W-1:0] st_rd_held_entry;

  genvar r;
  generate
    for (r = 0; r < CO_COUNT; r = r + 1) begin : g_co
      wire [LIST_W-1:0] st_list = st_co_list_q[r*LIST_W+:LIST_W];
      wire st_selected = (le_st_wr_reg == r);
      wire st_co_selected = le_st_co_we && (le_st_co_reg == r);

      assign st_rd_held[r] = st_co_valid_q[r] && (st_list == le_st_rd_list);
      assign st_wr_held[r] = st_co_valid_q[r] && (st_list == le_st_wr_list);
      assign st_rd_held_entry[r*ENTRY_W+:ENTRY_W] = st_co_entry_q[r*ENTRY_W+:ENTRY_W] &
                                                 {ENTRY_W{st_rd_held[r]}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_co_valid_q[r] <= 1'b0;
          st_co_list_q[r*LIST_W+:LIST_W] <= {LIST_W{1'b0}};
          st_co_entry_q[r*ENTRY_W+:ENTRY_W] <= {ENTRY_W{1'b0}};
        end else if (st_wr_checkout && st_selected) begin
          st_co_valid_q[r] <= 1'b1;
          st_co_list_q[r*LIST_W+:LIST_W] <= le_st_wr_list;
          st_co_entry_q[r*ENTRY_W+:ENTRY_W] <= le_st_wr_entry;
        end else if (st_wr_checkin && st_selected) begin
          st_co_valid_q[r] <= 1'b0;
        end else if (st_co_selected) begin
          st_co_entry_q[r*ENTRY_W+:ENTRY_W] <= le_st_co_entry;
        end else if (st_wr_normal && st_wr_held[r]) begin
          st_co_entry_q[r*ENTRY_W+:ENTRY_W] <= le_st_wr_entry;
        end
      end
    end
  endgenerate

  assign st_co_valid = st_co_valid_q;
  assign st_co_list  = st_co_list_q;
  assign st_co_entry = st_co_entry_q;

  // entry RAM
  wire st_ram_wr_en = (st_wr_normal && !(|st_wr_held)) || st_wr_checkin;
  wire [ENTRY_CODE_W-1:0] st_ram_wr_code;
  wire [ENTRY_CODE_W-1:0] st_ram_rd_code;

  mg_secded_enc #(
      .DATA_W(ENTRY_W)
  ) u_enc (
      .data(le_st_wr_entry),
      .code(st_ram_wr_code)
  );

  mg_ram_1r1w #(
      .ADDR_W(LIST_W),
      .DATA_W(ENTRY_CODE_W)
  ) u_ram (
      .clk(clk),
      .rd_en(le_st_rd_en),
      .rd_addr(le_st_rd_list),
      .rd_data(st_ram_rd_code),
      .wr_en(st_ram_wr_en),
      .wr_addr(le_st_wr_list),
      .wr_data(st_ram_wr_code)
  );

  // A read of a held list captures the register at the read edge, next to
  // the RAM read, so both sources give their entry in S4.
  reg st_rd_from_reg;
  reg [ENTRY_W-1:0] st_rd_reg_entry;
  reg [ENTRY_W-1:0] st_held_entry;
  integer i;

  always @(*) begin
    st_held_entry = {ENTRY_W{1'b0}};
    for (i = 0; i < CO_COUNT; i = i + 1)
    st_held_entry = st_held_entry | st_rd_held_entry[i*ENTRY_W+:ENTRY_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_rd_from_reg  <= 1'b0;
      st_rd_reg_entry <= {ENTRY_W{1'b0}};
    end else if (le_st_rd_en) begin
      st_rd_from_reg  <= |st_rd_held;
      st_rd_reg_entry <= st_held_entry;
    end
  end

  // S4 entry
  wire [ENTRY_W-1:0] st_ram_entry;
  wire st_ram_sbe;
  wire st_ram_dbe;

  mg_secded_dec #(
      .DATA_W(ENTRY_W)
  ) u_dec (
      .code(st_ram_rd_code),
      .data(st_ram_entry),
      .single_err(st_ram_sbe),
      .double_err(st_ram_dbe)
  );

  assign st_entry = st_rd_from_reg ? st_rd_reg_entry : st_ram_entry;
  assign st_sbe   = !st_rd_from_reg && st_ram_sbe;
  assign st_dbe   = !st_rd_from_reg && st_ram_dbe;

  // Occupancy of every wheel list, indexed by list id. Any entry write of a
  // wheel list updates its bit, whether it lands in the RAM or a register. The
  // two write ports never carry the same list in one cycle.
  reg [LIST_POOL_BASE-1:0] st_wheel_map;
  wire st_map_wr = st_wr_normal || st_wr_checkout || st_wr_checkin;
  wire st_map_bit = st_wr_count != {COUNT_W{1'b0}};
  wire [LIST_W-1:0] st_co_wr_list = st_co_list_q[le_st_co_reg*LIST_W+:LIST_W];
  wire st_co_map_wr = le_st_co_we && st_co_valid_q[le_st_co_reg];
  wire st_co_map_bit = le_st_co_entry[ENTRY_COUNT_LSB+:COUNT_W] != {COUNT_W{1'b0}};

  genvar s;
  generate
    for (s = 0; s < LIST_POOL_BASE; s = s + 1) begin : g_map
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) st_wheel_map[s] <= 1'b0;
        else if (st_co_map_wr && (st_co_wr_list == s)) st_wheel_map[s] <= st_co_map_bit;
        else if (st_map_wr && (le_st_wr_list == s)) st_wheel_map[s] <= st_map_bit;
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
      .te_st_fns_req(te_st_fns_req),
      .te_st_fns_level(te_st_fns_level),
      .te_st_fns_start(te_st_fns_start),
      .st_fns_map0(st_wheel_map[LIST_L0_BASE+:L0_SLOTS]),
      .st_fns_map1(st_wheel_map[LIST_L1_BASE+:L1_SLOTS]),
      .st_fns_map2(st_wheel_map[LIST_L2_BASE+:L2_SLOTS]),
      .st_fns_map3(st_wheel_map[LIST_L3_BASE+:L3_SLOTS]),
      .st_fns_valid(st_fns_valid),
      .st_fns_found(st_fns_found),
      .st_fns_index(st_fns_index)
  );

endmodule
