// Formal harness for list integrity over the list engine and its RAMs
module mg_list_formal (
    clk,
    rst_n,
    fe_op_valid,
    fe_op_code,
    fe_op_node,
    fe_op_gen,
    fe_op_list,
    fe_op_class,
    fe_op_key,
    fe_op_pair,
    fe_op_amend,
    fe_urgent,
    fe_near_full,
    pick_node,
    pick_list
);
  parameter NODE_AW = 4;
  parameter L0_BITS = 2;
  parameter L1_BITS = 2;
  parameter L2_BITS = 2;
  parameter L3_BITS = 2;
  parameter POOL_BITS = 3;
  parameter SESS_BITS = 1;
  parameter DATE_BITS = 2;
  parameter WIN_BITS = 2;

  `include "mg_defs.vh"

  localparam SEQ_W = 6;
  localparam LIST_SLOTS = 1 << LIST_W;

  input logic clk;
  input logic rst_n;
  input logic fe_op_valid;
  input logic [LOP_W-1:0] fe_op_code;
  input logic [NODE_AW-1:0] fe_op_node;
  input logic [GEN_W-1:0] fe_op_gen;
  input logic [LIST_W-1:0] fe_op_list;
  input logic [CLASS_W-1:0] fe_op_class;
  input logic [KEY_W-1:0] fe_op_key;
  input logic fe_op_pair;
  input logic fe_op_amend;
  input logic fe_urgent;
  input logic fe_near_full;
  input logic [NODE_AW-1:0] pick_node;
  input logic [LIST_W-1:0] pick_list;

  // Units, wired as in mg_sweeper
  wire le_fe_grant;
  wire le_iss_valid;
  wire [SRC_W-1:0] le_iss_src;
  wire [LOP_W-1:0] le_iss_code;
  wire [LIST_W-1:0] le_iss_list;
  wire [KEY_W-1:0] le_iss_key;
  wire le_res_valid;
  wire [SRC_W-1:0] le_res_src;
  wire [LOP_W-1:0] le_res_code;
  wire [RES_W-1:0] le_res_status;
  wire [NODE_AW-1:0] le_res_node;
  wire [GEN_W-1:0] le_res_gen;
  wire [CLASS_W-1:0] le_res_class;
  wire [KEY_W-1:0] le_res_key;
  wire [LIST_W-1:0] le_res_list;
  wire [NODE_AW-1:0] le_res_head;
  wire [COUNT_W-1:0] le_res_count;
  wire le_due_push;
  wire [LIST_W-1:0] le_due_list;
  wire le_q_valid;
  wire [NODE_AW-1:0] le_q_node;
  wire [GEN_W-1:0] le_q_gen;
  wire le_q_any_gen;
  wire le_kill_valid;
  wire [NODE_AW-1:0] le_kill_node;
  wire [GEN_W-1:0] le_kill_gen;
  wire le_kill_amend;
  wire le_ns_rd_en;
  wire [NODE_AW-1:0] le_ns_rd_node;
  wire [NODE_AW-1:0] ns_raw_next;
  wire [NODE_AW-1:0] ns_next;
  wire [NODE_AW-1:0] ns_prev;
  wire [INFO_W-1:0] ns_info;
  wire [2:0] ns_sbe;
  wire [2:0] ns_dbe;
  wire le_ns_next_we;
  wire [NODE_AW-1:0] le_ns_next_addr;
  wire [NODE_AW-1:0] le_ns_next_data;
  wire le_ns_prev_we;
  wire [NODE_AW-1:0] le_ns_prev_addr;
  wire [NODE_AW-1:0] le_ns_prev_data;
  wire le_ns_info_we;
  wire [NODE_AW-1:0] le_ns_info_addr;
  wire [INFO_W-1:0] le_ns_info_data;
  wire le_st_rd_en;
  wire [LIST_W-1:0] le_st_rd_list;
  wire [ENTRY_W-1:0] st_entry;
  wire st_sbe;
  wire st_dbe;
  wire le_st_wr_en;
  wire [LIST_W-1:0] le_st_wr_list;
  wire [ENTRY_W-1:0] le_st_wr_entry;
  wire [1:0] le_st_wr_kind;
  wire le_st_wr_reg;
  wire [CO_COUNT-1:0] st_co_valid;
  wire [CO_COUNT*LIST_W-1:0] st_co_list;
  wire [CO_COUNT*ENTRY_W-1:0] st_co_entry;
  wire le_st_co_we;
  wire le_st_co_reg;
  wire [ENTRY_W-1:0] le_st_co_entry;
  wire le_corrected;
  wire le_uncorrectable;
  wire le_idle;
  wire le_te_grant;
  wire le_em_grant;
  wire le_au_grant;
  wire st_fns_valid;
  wire st_fns_found;
  wire [L0_BITS-1:0] st_fns_index;

  mg_list_engine #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_list_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .fe_op_valid     (fe_op_valid),
      .fe_op_code      (fe_op_code),
      .fe_op_node      (fe_op_node),
      .fe_op_gen       (fe_op_gen),
      .fe_op_list      (fe_op_list),
      .fe_op_class     (fe_op_class),
      .fe_op_key       (fe_op_key),
      .fe_op_pair      (fe_op_pair),
      .fe_op_amend     (fe_op_amend),
      .fe_urgent       (fe_urgent),
      .fe_near_full    (fe_near_full),
      .le_fe_grant     (le_fe_grant),
      .te_op_valid     (1'b0),
      .te_op_code      (LOP_NOP),
      .te_op_node      ({NODE_AW{1'b0}}),
      .te_op_list      ({LIST_W{1'b0}}),
      .te_op_chain     (1'b0),
      .te_op_first     (1'b0),
      .te_op_chk       (1'b0),
      .te_op_chk_lo    ({LIST_W{1'b0}}),
      .te_op_chk_hi    ({LIST_W{1'b0}}),
      .le_te_grant     (le_te_grant),
      .em_op_valid     (1'b0),
      .em_op_code      (LOP_NOP),
      .em_op_node      ({NODE_AW{1'b0}}),
      .em_op_gen       ({GEN_W{1'b0}}),
      .em_op_list      ({LIST_W{1'b0}}),
      .em_op_chain     (1'b0),
      .em_op_first     (1'b0),
      .le_em_grant     (le_em_grant),
      .au_op_valid     (1'b0),
      .au_op_code      (LOP_NOP),
      .au_op_node      ({NODE_AW{1'b0}}),
      .au_op_list      ({LIST_W{1'b0}}),
      .au_op_step      ({CLASS_W{1'b0}}),
      .le_au_grant     (le_au_grant),
      .au_hold         (1'b0),
      .au_scrub_live   (1'b0),
      .au_walk_prev    ({NODE_AW{1'b0}}),
      .au_walk_prev_valid(1'b0),
      .au_walk_mark    (1'b0),
      .le_iss_valid    (le_iss_valid),
      .le_iss_src      (le_iss_src),
      .le_iss_code     (le_iss_code),
      .le_iss_list     (le_iss_list),
      .le_iss_key      (le_iss_key),
      .le_iss_class    (),
      .le_res_valid    (le_res_valid),
      .le_res_src      (le_res_src),
      .le_res_code     (le_res_code),
      .le_res_status   (le_res_status),
      .le_res_node     (le_res_node),
      .le_res_gen      (le_res_gen),
      .le_res_class    (le_res_class),
      .le_res_key      (le_res_key),
      .le_res_list     (le_res_list),
      .le_res_head     (le_res_head),
      .le_res_count    (le_res_count),
      .le_res_last     (),
      .le_res_mark     (),
      .le_walk_unlink  (),
      .le_walk_checkout(),
      .le_walk_mark    (),
      .le_walk_prev    (),
      .le_walk_next    (),
      .le_walk_head    (),
      .le_walk_tail    (),
      .le_due_push     (le_due_push),
      .le_due_list     (le_due_list),
      .le_q_valid      (le_q_valid),
      .le_q_node       (le_q_node),
      .le_q_gen        (le_q_gen),
      .le_q_any_gen    (le_q_any_gen),
      .em_q_live       (1'b0),
      .le_kill_valid   (le_kill_valid),
      .le_kill_node    (le_kill_node),
      .le_kill_gen     (le_kill_gen),
      .le_kill_amend   (le_kill_amend),
      .le_ns_rd_en     (le_ns_rd_en),
      .le_ns_rd_node   (le_ns_rd_node),
      .ns_raw_next     (ns_raw_next),
      .ns_next         (ns_next),
      .ns_prev         (ns_prev),
      .ns_info         (ns_info),
      .ns_sbe          (ns_sbe),
      .ns_dbe          (ns_dbe),
      .le_ns_next_we   (le_ns_next_we),
      .le_ns_next_addr (le_ns_next_addr),
      .le_ns_next_data (le_ns_next_data),
      .le_ns_prev_we   (le_ns_prev_we),
      .le_ns_prev_addr (le_ns_prev_addr),
      .le_ns_prev_data (le_ns_prev_data),
      .le_ns_info_we   (le_ns_info_we),
      .le_ns_info_addr (le_ns_info_addr),
      .le_ns_info_data (le_ns_info_data),
      .le_st_rd_en     (le_st_rd_en),
      .le_st_rd_list   (le_st_rd_list),
      .st_entry        (st_entry),
      .st_sbe          (st_sbe),
      .st_dbe          (st_dbe),
      .le_st_wr_en     (le_st_wr_en),
      .le_st_wr_list   (le_st_wr_list),
      .le_st_wr_entry  (le_st_wr_entry),
      .le_st_wr_kind   (le_st_wr_kind),
      .le_st_wr_reg    (le_st_wr_reg),
      .st_co_valid     (st_co_valid),
      .st_co_list      (st_co_list),
      .st_co_entry     (st_co_entry),
      .le_st_co_we     (le_st_co_we),
      .le_st_co_reg    (le_st_co_reg),
      .le_st_co_entry  (le_st_co_entry),
      .le_corrected    (le_corrected),
      .le_uncorrectable(le_uncorrectable),
      .le_idle         (le_idle)
  );

  mg_node_store #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_node_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .le_ns_rd_en    (le_ns_rd_en),
      .le_ns_rd_node  (le_ns_rd_node),
      .ns_raw_next    (ns_raw_next),
      .ns_next        (ns_next),
      .ns_prev        (ns_prev),
      .ns_info        (ns_info),
      .ns_sbe         (ns_sbe),
      .ns_dbe         (ns_dbe),
      .le_ns_next_we  (le_ns_next_we),
      .le_ns_next_addr(le_ns_next_addr),
      .le_ns_next_data(le_ns_next_data),
      .le_ns_prev_we  (le_ns_prev_we),
      .le_ns_prev_addr(le_ns_prev_addr),
      .le_ns_prev_data(le_ns_prev_data),
      .le_ns_info_we  (le_ns_info_we),
      .le_ns_info_addr(le_ns_info_addr),
      .le_ns_info_data(le_ns_info_data)
  );

  mg_slot_table #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_slot_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .le_st_rd_en    (le_st_rd_en),
      .le_st_rd_list  (le_st_rd_list),
      .st_entry       (st_entry),
      .st_sbe         (st_sbe),
      .st_dbe         (st_dbe),
      .le_st_wr_en    (le_st_wr_en),
      .le_st_wr_list  (le_st_wr_list),
      .le_st_wr_entry (le_st_wr_entry),
      .le_st_wr_kind  (le_st_wr_kind),
      .le_st_wr_reg   (le_st_wr_reg),
      .st_co_valid    (st_co_valid),
      .st_co_list     (st_co_list),
      .st_co_entry    (st_co_entry),
      .le_st_co_we    (le_st_co_we),
      .le_st_co_reg   (le_st_co_reg),
      .le_st_co_entry (le_st_co_entry),
      .te_st_fns_req  (1'b0),
      .te_st_fns_level(2'b00),
      .te_st_fns_start({L0_BITS{1'b0}}),
      .st_fns_valid   (st_fns_valid),
      .st_fns_found   (st_fns_found),
      .st_fns_index   (st_fns_index)
  );

  logic past_valid = 1'b0;

  always_ff @(posedge clk) past_valid <= 1'b1;

  // Start: reset held in the first cycle, every stored word zero, which is
  // a FREE node or an empty list
  always_comb begin
    if (!past_valid) begin
      assume (!rst_n);
      for (int n = 0; n < NODE_COUNT; n++) begin
        assume (u_node_store.u_next_ram.mem[n] == '0);
        assume (u_node_store.u_prev_ram.mem[n] == '0);
        assume (u_node_store.u_info_ram.mem[n] == '0);
      end
      for (int l = 0; l < LIST_SLOTS; l++) assume (u_slot_table.u_ram.mem[l] == '0);
    end else begin
      assume (rst_n);
    end
  end

  // Front end: LINK and UNLINK of any node, and amend pairs whose LINK half
  // follows in the next cycle. Lists only matter here by identity, so three
  // wheel lists and one pool list stand for all of them and collide more.
  logic last_pair;
  logic [NODE_AW-1:0] last_node;
  logic [GEN_W-1:0] last_gen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_pair <= 1'b0;
    else last_pair <= le_fe_grant && fe_op_pair;
  end

  always_ff @(posedge clk) begin
    last_node <= fe_op_node;
    last_gen  <= fe_op_gen;
  end

  always_comb begin
    assume (fe_op_code == LOP_LINK || fe_op_code == LOP_UNLINK);
    assume (fe_op_list < 3 || fe_op_list == LIST_POOL_BASE);
    assume (!fe_op_pair || fe_op_code == LOP_UNLINK);
    if (last_pair) begin
      assume (fe_op_valid && fe_op_code == LOP_LINK && fe_op_amend && !fe_op_pair);
      assume (fe_op_node == last_node && fe_op_gen == last_gen);
    end else begin
      assume (!fe_op_amend);
    end
  end

  // Reference state of every node from the results. A result leaves P5 one
  // cycle ahead of its P6 write, so the reference follows it a cycle late and
  // then agrees with the RAMs in every cycle.
  logic [NODE_COUNT-1:0] ref_linked;
  logic [LIST_W-1:0] ref_list[0:NODE_COUNT-1];
  logic [GEN_W-1:0] ref_gen[0:NODE_COUNT-1];
  logic [SEQ_W-1:0] ref_seq[0:NODE_COUNT-1];
  logic [SEQ_W-1:0] seq;
  logic done_link;
  logic done_unlink;
  logic [NODE_AW-1:0] done_node;
  logic [LIST_W-1:0] done_list;
  logic [GEN_W-1:0] done_gen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_link <= 1'b0;
      done_unlink <= 1'b0;
      ref_linked <= '0;
      seq <= '0;
    end else begin
      done_link <= le_res_valid && le_res_code == LOP_LINK && le_res_status == RES_OK;
      done_unlink <= le_res_valid && le_res_code == LOP_UNLINK && le_res_status == RES_OK;
      if (done_unlink) ref_linked[done_node] <= 1'b0;
      if (done_link) begin
        ref_linked[done_node] <= 1'b1;
        seq <= seq + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    done_node <= le_res_node;
    done_list <= le_res_list;
    done_gen  <= le_res_gen;
    if (done_link) begin
      ref_list[done_node] <= done_list;
      ref_gen[done_node] <= done_gen;
      ref_seq[done_node] <= seq;
    end
  end

  // Stored structure, data bits at the bottom of every codeword
  logic [NODE_AW-1:0] next[0:NODE_COUNT-1];
  logic [NODE_AW-1:0] prev[0:NODE_COUNT-1];
  logic [STATE_W-1:0] state[0:NODE_COUNT-1];
  logic [LIST_W-1:0] owner[0:NODE_COUNT-1];
  logic [GEN_W-1:0] gen[0:NODE_COUNT-1];
  logic [NODE_AW-1:0] head[0:LIST_COUNT-1];
  logic [NODE_AW-1:0] tail[0:LIST_COUNT-1];
  logic [COUNT_W-1:0] count[0:LIST_COUNT-1];

  always_comb begin
    for (int n = 0; n < NODE_COUNT; n++) begin
      next[n]  = u_node_store.u_next_ram.mem[n][NODE_AW-1:0];
      prev[n]  = u_node_store.u_prev_ram.mem[n][NODE_AW-1:0];
      state[n] = u_node_store.u_info_ram.mem[n][INFO_STATE_LSB+:STATE_W];
      owner[n] = u_node_store.u_info_ram.mem[n][INFO_LIST_LSB+:LIST_W];
      gen[n]   = u_node_store.u_info_ram.mem[n][INFO_GEN_LSB+:GEN_W];
    end
    for (int l = 0; l < LIST_COUNT; l++) begin
      head[l]  = u_slot_table.u_ram.mem[l][ENTRY_HEAD_LSB+:NODE_AW];
      tail[l]  = u_slot_table.u_ram.mem[l][ENTRY_TAIL_LSB+:NODE_AW];
      count[l] = u_slot_table.u_ram.mem[l][ENTRY_COUNT_LSB+:COUNT_W];
    end
  end

  // Integrity, stated for one node and one list that the solver picks and
  // holds.
  // Each member but the head has a member in front of it that points back,
  // each member but the tail one behind it, and the node behind is always
  // the younger one. Together with the counts this makes every list one
  // chain from head to tail in insertion order.
  logic [NODE_AW-1:0] last_pick_node;
  logic [LIST_W-1:0] last_pick_list;

  always_ff @(posedge clk) begin
    last_pick_node <= pick_node;
    last_pick_list <= pick_list;
  end

  always_comb begin
    assume (pick_list < LIST_COUNT);
    if (past_valid) assume (pick_node == last_pick_node && pick_list == last_pick_list);
  end

  wire n_linked = ref_linked[pick_node];
  wire [LIST_W-1:0] n_list = ref_list[pick_node];
  wire [NODE_AW-1:0] n_prev = prev[pick_node];
  wire [NODE_AW-1:0] n_next = next[pick_node];
  wire [NODE_AW-1:0] n_head = head[n_list];
  wire [NODE_AW-1:0] n_tail = tail[n_list];
  wire [SEQ_W-1:0] n_age = seq - ref_seq[pick_node];
  wire [SEQ_W-1:0] n_next_age = seq - ref_seq[n_next];

  wire node_ok = state[pick_node] == (n_linked ? NODE_LINKED : NODE_FREE) &&
    (!n_linked || (owner[pick_node] == n_list && gen[pick_node] == ref_gen[pick_node]));
  wire prev_ok = !n_linked || pick_node == n_head ||
    (ref_linked[n_prev] && ref_list[n_prev] == n_list && next[n_prev] == pick_node);
  wire next_ok = !n_linked || pick_node == n_tail ||
    (ref_linked[n_next] && ref_list[n_next] == n_list && prev[n_next] == pick_node);
  wire order_ok = !n_linked || pick_node == n_tail || n_next_age < n_age;

  logic [COUNT_W-1:0] members;

  always_comb begin
    members = '0;
    for (int n = 0; n < NODE_COUNT; n++) begin
      if (ref_linked[n] && ref_list[n] == pick_list) members = members + 1'b1;
    end
  end

  wire [NODE_AW-1:0] l_head = head[pick_list];
  wire [NODE_AW-1:0] l_tail = tail[pick_list];
  wire [COUNT_W-1:0] l_count = count[pick_list];
  wire ends_ok = l_count == 0 ? (l_head == 0 && l_tail == 0) :
    (ref_linked[l_head] && ref_list[l_head] == pick_list &&
     ref_linked[l_tail] && ref_list[l_tail] == pick_list);

  wire quiet = past_valid && rst_n;

  a_no_fault :
  assert property (@(posedge clk) !past_valid || !rst_n || !le_uncorrectable);
  a_node_state :
  assert property (@(posedge clk) !quiet || node_ok);
  a_prev_link :
  assert property (@(posedge clk) !quiet || prev_ok);
  a_next_link :
  assert property (@(posedge clk) !quiet || next_ok);
  a_insertion_order :
  assert property (@(posedge clk) !quiet || order_ok);
  a_count :
  assert property (@(posedge clk) !quiet || l_count == members);
  a_head_tail :
  assert property (@(posedge clk) !quiet || ends_ok);

endmodule
