// List integrity over the node store and slot table, bound into mg_sweeper

// Assertions are disabled through rst_n, which the design uses as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module mg_list_integrity_checker (
    clk,
    rst_n,
    au_init_done,
    au_hold,
    au_defer,
    le_uncorrectable,
    le_res_valid,
    le_res_code,
    le_res_status,
    le_res_node,
    le_ns_info_we,
    le_ns_info_addr,
    le_ns_info_data,
    st_co_valid,
    st_co_list,
    st_co_entry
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
  input logic au_init_done;
  input logic au_hold;
  input logic au_defer;
  input logic le_uncorrectable;
  input logic le_res_valid;
  input logic [LOP_W-1:0] le_res_code;
  input logic [RES_W-1:0] le_res_status;
  input logic [NODE_AW-1:0] le_res_node;
  input logic le_ns_info_we;
  input logic [NODE_AW-1:0] le_ns_info_addr;
  // Only the state and list fields of the written info word are counted.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [INFO_W-1:0] le_ns_info_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [CO_COUNT-1:0] st_co_valid;
  input logic [CO_COUNT*LIST_W-1:0] st_co_list;
  input logic [CO_COUNT*ENTRY_W-1:0] st_co_entry;

  // A full check of 65,536 nodes every cycle is too slow, so we take one node
  // and one list per cycle, in turn.
  // A test that plants a wrong but valid word in a RAM sets this flag through
  // the simulator, because the planted word is a fault this checker would
  // report before the scrubber finds it. It stays set until reset.
  logic planted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) planted <= 1'b0;
  end

  logic [NODE_AW-1:0] pick;
  logic [LIST_W-1:0] pick_list;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick <= '0;
      pick_list <= '0;
    end else begin
      pick <= pick + 1'b1;
      pick_list <= (int'(pick_list) == LIST_COUNT - 1) ? '0 : pick_list + 1'b1;
    end
  end

  // Stored words, decoded. A word with two flipped bits is left to the
  // design, which faults on it.
  wire [NODE_AW-1:0] next_of_pick;
  wire [NODE_AW-1:0] prev_of_pick;
  wire [INFO_W-1:0] info_of_pick;
  wire [INFO_W-1:0] info_of_prev;
  wire [INFO_W-1:0] info_of_next;
  wire [NODE_AW-1:0] next_of_prev;
  wire [NODE_AW-1:0] prev_of_next;
  wire [INFO_W-1:0] info_old;
  wire [ENTRY_W-1:0] ram_entry_of_owner;
  wire [ENTRY_W-1:0] ram_entry_of_list;
  wire [INFO_W-1:0] info_of_head;
  wire [INFO_W-1:0] info_of_tail;
  wire [11:0] single_unused;
  wire [11:0] double;

  wire [LIST_W-1:0] owner = info_of_pick[INFO_LIST_LSB+:LIST_W];

  // Stored code words
  // Every RAM word a property depends on is read into its own public
  // variable. Verilator would otherwise fold the read into the property and
  // keep a sampled copy of the whole RAM, which it refreshes every cycle.
  wire [PTR_CODE_W-1:0] next_code_of_pick /* verilator public_flat_rd */ =
    mg_sweeper.u_node_store.u_next_ram.mem[pick];
  wire [PTR_CODE_W-1:0] prev_code_of_pick /* verilator public_flat_rd */ =
    mg_sweeper.u_node_store.u_prev_ram.mem[pick];
  wire [INFO_CODE_W-1:0] info_code_of_pick /* verilator public_flat_rd */ =
    mg_sweeper.u_node_store.u_info_ram.mem[pick];
  wire [INFO_CODE_W-1:0] info_code_of_prev /* verilator public_flat_rd */ =
    mg_sweeper.u_node_store.u_info_ram.mem[prev_of_pick];
  wire [INFO_CODE_W-1:0] info_code_of_next /* verilator public_flat_rd */ =
    mg_sweeper.u_node_store.u_info_ram.mem[next_of_pick];
  wire [PTR_CODE_W-1:0] next_code_of_prev /* verilator public_flat_rd */ =
    mg_sweeper.u_node_store.u_next_ram.mem[prev_of_pick];
  wire [PTR_CODE_W-1:0] prev_code_of_next /* verilator public_flat_rd */ =
    mg_sweeper.u_node_store.u_prev_ram.mem[next_of_pick];
  wire [INFO_CODE_W-1:0] info_code_old /* verilator public_flat_rd */ =
    mg_sweeper.u_node_store.u_info_ram.mem[le_ns_info_addr];
  wire [ENTRY_CODE_W-1:0] entry_code_of_owner /* verilator public_flat_rd */ =
    mg_sweeper.u_slot_table.u_ram.mem[owner];
  wire [ENTRY_CODE_W-1:0] entry_code_of_list /* verilator public_flat_rd */ =
    mg_sweeper.u_slot_table.u_ram.mem[pick_list];

  mg_secded_dec #(.DATA_W(NODE_AW)) u_dec_next (
      .code(next_code_of_pick),
      .data(next_of_pick), .single_err(single_unused[0]), .double_err(double[0]));
  mg_secded_dec #(.DATA_W(NODE_AW)) u_dec_prev (
      .code(prev_code_of_pick),
      .data(prev_of_pick), .single_err(single_unused[1]), .double_err(double[1]));
  mg_secded_dec #(.DATA_W(INFO_W)) u_dec_info (
      .code(info_code_of_pick),
      .data(info_of_pick), .single_err(single_unused[2]), .double_err(double[2]));
  mg_secded_dec #(.DATA_W(INFO_W)) u_dec_prev_info (
      .code(info_code_of_prev),
      .data(info_of_prev), .single_err(single_unused[3]), .double_err(double[3]));
  mg_secded_dec #(.DATA_W(INFO_W)) u_dec_next_info (
      .code(info_code_of_next),
      .data(info_of_next), .single_err(single_unused[4]), .double_err(double[4]));
  mg_secded_dec #(.DATA_W(NODE_AW)) u_dec_prev_next (
      .code(next_code_of_prev),
      .data(next_of_prev), .single_err(single_unused[5]), .double_err(double[5]));
  mg_secded_dec #(.DATA_W(NODE_AW)) u_dec_next_prev (
      .code(prev_code_of_next),
      .data(prev_of_next), .single_err(single_unused[6]), .double_err(double[6]));
  mg_secded_dec #(.DATA_W(INFO_W)) u_dec_old (
      .code(info_code_old),
      .data(info_old), .single_err(single_unused[7]), .double_err(double[7]));
  mg_secded_dec #(.DATA_W(ENTRY_W)) u_dec_owner (
      .code(entry_code_of_owner),
      .data(ram_entry_of_owner), .single_err(single_unused[8]), .double_err(double[8]));
  mg_secded_dec #(.DATA_W(ENTRY_W)) u_dec_list (
      .code(entry_code_of_list),
      .data(ram_entry_of_list), .single_err(single_unused[9]), .double_err(double[9]));

  // A checked-out list lives in its register
  function automatic logic [ENTRY_W-1:0] entry_of(input logic [LIST_W-1:0] list,
                                                  input logic [ENTRY_W-1:0] ram_entry);
    entry_of = ram_entry;
    for (int r = 0; r < CO_COUNT; r++) begin
      if (st_co_valid[r] && st_co_list[r*LIST_W+:LIST_W] == list)
        entry_of = st_co_entry[r*ENTRY_W+:ENTRY_W];
    end
  endfunction

  // The walk polarity bit belongs to the audit and is not checked here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENTRY_W-1:0] owner_entry = entry_of(owner, ram_entry_of_owner);
  wire [ENTRY_W-1:0] list_entry = entry_of(pick_list, ram_entry_of_list);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NODE_AW-1:0] owner_head = owner_entry[ENTRY_HEAD_LSB+:NODE_AW];
  wire [NODE_AW-1:0] owner_tail = owner_entry[ENTRY_TAIL_LSB+:NODE_AW];
  wire [COUNT_W-1:0] owner_count = owner_entry[ENTRY_COUNT_LSB+:COUNT_W];
  wire [NODE_AW-1:0] list_head = list_entry[ENTRY_HEAD_LSB+:NODE_AW];
  wire [NODE_AW-1:0] list_tail = list_entry[ENTRY_TAIL_LSB+:NODE_AW];
  wire [COUNT_W-1:0] list_count = list_entry[ENTRY_COUNT_LSB+:COUNT_W];

  wire [INFO_CODE_W-1:0] info_code_of_head /* verilator public_flat_rd */ =
    mg_sweeper.u_node_store.u_info_ram.mem[list_head];
  wire [INFO_CODE_W-1:0] info_code_of_tail /* verilator public_flat_rd */ =
    mg_sweeper.u_node_store.u_info_ram.mem[list_tail];

  mg_secded_dec #(.DATA_W(INFO_W)) u_dec_head (
      .code(info_code_of_head),
      .data(info_of_head), .single_err(single_unused[10]), .double_err(double[10]));
  mg_secded_dec #(.DATA_W(INFO_W)) u_dec_tail (
      .code(info_code_of_tail),
      .data(info_of_tail), .single_err(single_unused[11]), .double_err(double[11]));

  // The function reads only the state and list fields of the info word.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic linked_in(input logic [INFO_W-1:0] info, input logic [LIST_W-1:0] list);
    linked_in = info[INFO_STATE_LSB+:STATE_W] == NODE_LINKED && info[INFO_LIST_LSB+:LIST_W] == list;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Member counts from the info writes, from the end of the init pass on, and
  // only until the first uncorrectable word, whose old contents are lost
  logic counted;
  logic [COUNT_W-1:0] members[LIST_COUNT];
  logic [31:0] seq;
  logic [31:0] link_seq[NODE_COUNT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) counted <= 1'b1;
    else if (le_uncorrectable || (au_init_done && le_ns_info_we && double[7])) counted <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!au_init_done) begin
      for (int l = 0; l < LIST_COUNT; l++) members[l] <= '0;
    end else if (le_ns_info_we) begin
      if (linked_in(info_old, info_old[INFO_LIST_LSB+:LIST_W]) &&
          int'(info_old[INFO_LIST_LSB+:LIST_W]) < LIST_COUNT)
        members[info_old[INFO_LIST_LSB+:LIST_W]] <= members[info_old[INFO_LIST_LSB+:LIST_W]] - 1'b1;
      if (le_ns_info_data[INFO_STATE_LSB+:STATE_W] == NODE_LINKED &&
          int'(le_ns_info_data[INFO_LIST_LSB+:LIST_W]) < LIST_COUNT) begin
        if (linked_in(info_old, le_ns_info_data[INFO_LIST_LSB+:LIST_W]))
          members[le_ns_info_data[INFO_LIST_LSB+:LIST_W]] <=
            members[le_ns_info_data[INFO_LIST_LSB+:LIST_W]];
        else
          members[le_ns_info_data[INFO_LIST_LSB+:LIST_W]] <=
            members[le_ns_info_data[INFO_LIST_LSB+:LIST_W]] + 1'b1;
      end
    end
  end

  // Insertion sequence of every LINK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq <= '0;
    else if (le_res_valid && le_res_code == LOP_LINK && le_res_status == RES_OK) seq <= seq + 1;
  end

  always_ff @(posedge clk) begin
    if (le_res_valid && le_res_code == LOP_LINK && le_res_status == RES_OK)
      link_seq[le_res_node] <= seq;
  end

  // Table entries the properties compare, kept as variables like the RAM words
  wire [31:0] seq_of_pick /* verilator public_flat_rd */ = link_seq[pick];
  wire [31:0] seq_of_next /* verilator public_flat_rd */ = link_seq[next_of_pick];
  wire [COUNT_W-1:0] members_of_list /* verilator public_flat_rd */ = members[pick_list];

  wire live = au_init_done && !au_hold && !au_defer;
  wire pick_linked = live && linked_in(info_of_pick, owner) && int'(owner) < LIST_COUNT &&
    double[2] == 1'b0 && double[8] == 1'b0;
  wire list_live = live && double[9] == 1'b0;

  li_prev_link :
  assert property (@(posedge clk) disable iff (!rst_n || planted)
    pick_linked && pick != owner_head && !double[1] && !double[3] && !double[5] |->
    linked_in(info_of_prev, owner) && next_of_prev == pick);
  li_next_link :
  assert property (@(posedge clk) disable iff (!rst_n || planted)
    pick_linked && pick != owner_tail && !double[0] && !double[4] && !double[6] |->
    linked_in(info_of_next, owner) && prev_of_next == pick);
  li_insertion_order :
  assert property (@(posedge clk) disable iff (!rst_n || planted)
    pick_linked && pick != owner_tail && !double[0] |-> seq_of_next > seq_of_pick);
  li_member_listed :
  assert property (@(posedge clk) disable iff (!rst_n || planted) pick_linked |-> owner_count != 0);
  li_empty_entry :
  assert property (@(posedge clk) disable iff (!rst_n || planted)
    list_live && list_count == 0 |-> list_head == 0 && list_tail == 0);
  li_ends :
  assert property (@(posedge clk) disable iff (!rst_n || planted)
    list_live && list_count != 0 && !double[10] && !double[11] |->
    linked_in(info_of_head, pick_list) && linked_in(info_of_tail, pick_list));
  li_count :
  assert property (@(posedge clk) disable iff (!rst_n || planted)
    list_live && counted && int'(pick_list) < LIST_COUNT |-> list_count == members_of_list);

endmodule

bind mg_sweeper mg_list_integrity_checker #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_list_integrity_checker (
    .clk             (clk),
    .rst_n           (sync_rst_n),
    .au_init_done    (au_init_done),
    .au_hold         (au_hold),
    .au_defer        (au_defer),
    .le_uncorrectable(le_uncorrectable),
    .le_res_valid    (le_res_valid),
    .le_res_code     (le_res_code),
    .le_res_status   (le_res_status),
    .le_res_node     (le_res_node),
    .le_ns_info_we   (le_ns_info_we),
    .le_ns_info_addr (le_ns_info_addr),
    .le_ns_info_data (le_ns_info_data),
    .st_co_valid     (st_co_valid),
    .st_co_list      (st_co_list),
    .st_co_entry     (st_co_entry)
);
