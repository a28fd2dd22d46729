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
    em_op_valid,
    em_op_code,
    em_op_node,
    em_op_gen,
    em_op_list,
    em_op_chain,
    em_op_first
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

  // Property group that a task asserts
  parameter GROUP = 0;

  `include "mg_defs.vh"

  localparam GROUP_ALL = 0;
  localparam GROUP_MEMBERS = 1;
  localparam GROUP_CHAIN = 2;
  localparam GROUP_PIPE = 3;
  localparam GROUP_POP = 4;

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
  input logic em_op_valid;
  input logic [LOP_W-1:0] em_op_code;
  input logic [NODE_AW-1:0] em_op_node;
  input logic [GEN_W-1:0] em_op_gen;
  input logic [LIST_W-1:0] em_op_list;
  input logic em_op_chain;
  input logic em_op_first;

  // Units, wired as in mg_sweeper
  wire le_fe_grant;
  wire le_iss_valid;
  wire [SRC_W-1:0] le_iss_src;
  wire [LOP_W-1:0] le_iss_code;
  wire [LIST_W-1:0] le_iss_list;
  wire [KEY_W-1:0] le_iss_key;
  wire [GEN_W+NODE_AW-1:0] le_em_order_s4;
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
  wire [PTR_CODE_W-1:0] ns_next_code;
  wire [PTR_CODE_W-1:0] ns_prev_code;
  wire [INFO_CODE_W-1:0] ns_info_code;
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
      .em_op_valid     (em_op_valid),
      .em_op_code      (em_op_code),
      .em_op_node      (em_op_node),
      .em_op_gen       (em_op_gen),
      .em_op_list      (em_op_list),
      .em_op_chain     (em_op_chain),
      .em_op_first     (em_op_first),
      .le_em_grant     (le_em_grant),
      .au_op_valid     (1'b0),
      .au_op_code      (LOP_NOP),
      .au_op_node      ({NODE_AW{1'b0}}),
      .au_op_list      ({LIST_W{1'b0}}),
      .au_op_step      ({CLASS_W{1'b0}}),
      .au_op_guard     (1'b0),
      .le_au_grant     (le_au_grant),
      .au_hold         (1'b0),
      .au_scrub_live   (1'b0),
      .au_walk_prev    ({NODE_AW{1'b0}}),
      .au_walk_prev_valid(1'b0),
      .au_walk_mark    (1'b0),
      .au_walk_first   ({NODE_AW{1'b0}}),
      .au_walk_first_valid(1'b0),
      .au_walk_expect  ({COUNT_W{1'b0}}),
      .le_iss_valid    (le_iss_valid),
      .le_iss_src      (le_iss_src),
      .le_iss_code     (le_iss_code),
      .le_iss_list     (le_iss_list),
      .le_iss_key      (le_iss_key),
      .le_iss_class    (),
      .le_em_order_s4  (le_em_order_s4),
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
      .le_walk_append  (),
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
      .ns_next_code    (ns_next_code),
      .ns_prev_code    (ns_prev_code),
      .ns_info_code    (ns_info_code),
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
      .ns_next_code   (ns_next_code),
      .ns_prev_code   (ns_prev_code),
      .ns_info_code   (ns_info_code),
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

  // Front end: LINK and UNLINK of any node, and pairs whose LINK half of the
  // same node follows in the next cycle. An amend's LINK keeps the UNLINK's
  // generation, and the plain LINK of a reusing INSERT takes any. Lists only
  // matter here by identity, so three wheel lists and one pool list stand for
  // all of them and collide more.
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
      assume (fe_op_valid && fe_op_code == LOP_LINK && !fe_op_pair && fe_op_node == last_node);
      assume (!fe_op_amend || fe_op_gen == last_gen);
    end else begin
      assume (!fe_op_amend);
    end
  end

  // Emitter: only the POP order tasks let it run, because the reference
  // below knows no POP. As mg_drain does outside the hold, it checks out one
  // of the four lists, pops it from the head that the CHECKOUT returned and
  // then along the chain, and checks it in again. A POP or CHECKIN waits for
  // the CHECKOUT result, an empty list is never popped, and the generation
  // is free.
  logic drain_wait;
  logic drain_held;
  logic drain_popped;
  logic [LIST_W-1:0] drain_list;
  logic [NODE_AW-1:0] drain_head;
  logic drain_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_wait <= 1'b0;
      drain_held <= 1'b0;
      drain_popped <= 1'b0;
    end else begin
      if (le_em_grant && em_op_code == LOP_CHECKOUT) drain_wait <= 1'b1;
      if (le_em_grant && em_op_code == LOP_POP) drain_popped <= 1'b1;
      if (le_res_valid && le_res_src == SRC_EM && le_res_code == LOP_CHECKOUT) begin
        drain_wait <= 1'b0;
        drain_held <= le_res_status == RES_OK;
        drain_popped <= 1'b0;
      end
      if (le_em_grant && em_op_code == LOP_CHECKIN) drain_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (le_em_grant && em_op_code == LOP_CHECKOUT) drain_list <= em_op_list;
    if (le_res_valid && le_res_src == SRC_EM && le_res_code == LOP_CHECKOUT) begin
      drain_head  <= le_res_head;
      drain_empty <= le_res_count == '0;
    end
  end

  always_comb begin
    assume (GROUP == GROUP_POP || !em_op_valid);
    if (em_op_valid) begin
      assume (em_op_code == LOP_CHECKOUT || em_op_code == LOP_POP || em_op_code == LOP_CHECKIN);
      assume (em_op_list < 3 || em_op_list == LIST_POOL_BASE);
      if (em_op_code == LOP_CHECKOUT) assume (!drain_wait && !drain_held);
      else assume (drain_held && em_op_list == drain_list);
      if (em_op_code == LOP_POP) begin
        assume (drain_popped ? em_op_chain && !em_op_first :
                !em_op_chain && em_op_first && em_op_node == drain_head && !drain_empty);
      end
    end
  end

  // No placement into the drained list. The block never links or moves an
  // order into a list that the emitter holds, from its CHECKOUT grant to its
  // CHECKIN grant, and a POP result relies on it because a LINK one stage
  // ahead changes the generation after le_em_order_s4 has loaded.
  always_comb begin
    assume (!(past_valid && le_fe_grant && (fe_op_code == LOP_LINK || fe_op_code == LOP_MOVE) &&
              (drain_wait || drain_held) && fe_op_list == drain_list));
  end

  // Reference of every node's list, generation and place in its list, from
  // the results. A result leaves S5 one cycle ahead of its S6 write, so the
  // reference follows it a cycle late and then agrees with the RAMs in every
  // cycle. An unlink moves every member behind the node one place forward.
  logic [NODE_COUNT-1:0] ref_linked;
  logic [LIST_W-1:0] ref_list[0:NODE_COUNT-1];
  logic [GEN_W-1:0] ref_gen[0:NODE_COUNT-1];
  logic [NODE_AW-1:0] ref_rank[0:NODE_COUNT-1];
  logic [COUNT_W-1:0] ref_length[0:LIST_COUNT-1];
  logic done_link;
  logic done_unlink;
  logic [NODE_AW-1:0] done_node;
  logic [LIST_W-1:0] done_list;
  logic [GEN_W-1:0] done_gen;

  // The reference after the pending update, which lands with the S6 write
  logic [NODE_COUNT-1:0] new_linked;
  logic [LIST_W-1:0] new_list[0:NODE_COUNT-1];
  logic [GEN_W-1:0] new_ref_gen[0:NODE_COUNT-1];
  logic [NODE_AW-1:0] new_rank[0:NODE_COUNT-1];
  logic [COUNT_W-1:0] new_length[0:LIST_COUNT-1];

  wire [LIST_W-1:0] gone_list = ref_list[done_node];
  wire [NODE_AW-1:0] gone_rank = ref_rank[done_node];

  always_comb begin
    new_linked = ref_linked;
    for (int n = 0; n < NODE_COUNT; n++) begin
      new_list[n] = ref_list[n];
      new_ref_gen[n] = ref_gen[n];
      new_rank[n] = ref_rank[n];
    end
    for (int l = 0; l < LIST_COUNT; l++) new_length[l] = ref_length[l];
    if (done_unlink) begin
      for (int n = 0; n < NODE_COUNT; n++) begin
        if (ref_linked[n] && ref_list[n] == gone_list && ref_rank[n] > gone_rank)
          new_rank[n] = ref_rank[n] - 1'b1;
      end
      new_linked[done_node] = 1'b0;
      new_length[gone_list] = ref_length[gone_list] - 1'b1;
    end
    if (done_link) begin
      new_linked[done_node] = 1'b1;
      new_list[done_node] = done_list;
      new_ref_gen[done_node] = done_gen;
      new_rank[done_node] = ref_length[done_list][NODE_AW-1:0];
      new_length[done_list] = ref_length[done_list] + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_link <= 1'b0;
      done_unlink <= 1'b0;
      ref_linked <= '0;
      for (int l = 0; l < LIST_COUNT; l++) ref_length[l] <= '0;
    end else begin
      done_link <= le_res_valid && le_res_code == LOP_LINK && le_res_status == RES_OK;
      done_unlink <= le_res_valid && le_res_code == LOP_UNLINK && le_res_status == RES_OK;
      ref_linked <= new_linked;
      for (int l = 0; l < LIST_COUNT; l++) ref_length[l] <= new_length[l];
    end
  end

  always_ff @(posedge clk) begin
    done_node <= le_res_node;
    done_list <= le_res_list;
    done_gen  <= le_res_gen;
    for (int n = 0; n < NODE_COUNT; n++) begin
      ref_list[n] <= new_list[n];
      ref_gen[n]  <= new_ref_gen[n];
      ref_rank[n] <= new_rank[n];
    end
  end

  // Stored structure, data bits at the bottom of every codeword
  logic [NODE_AW-1:0] next[0:NODE_COUNT-1];
  logic [NODE_AW-1:0] prev[0:NODE_COUNT-1];
  logic [ENTRY_W-1:0] entry[0:LIST_SLOTS-1];

  always_comb begin
    for (int n = 0; n < NODE_COUNT; n++) begin
      next[n]  = u_node_store.u_next_ram.mem[n][NODE_AW-1:0];
      prev[n]  = u_node_store.u_prev_ram.mem[n][NODE_AW-1:0];
    end
    for (int l = 0; l < LIST_SLOTS; l++) entry[l] = u_slot_table.u_ram.mem[l][ENTRY_W-1:0];
  end

  // The stored words once the S6 write has landed
  logic [NODE_AW-1:0] new_next[0:NODE_COUNT-1];
  logic [NODE_AW-1:0] new_prev[0:NODE_COUNT-1];
  logic [INFO_W-1:0] new_info[0:NODE_COUNT-1];
  logic [ENTRY_W-1:0] new_entry[0:LIST_SLOTS-1];

  always_comb begin
    for (int n = 0; n < NODE_COUNT; n++) begin
      new_next[n] = le_ns_next_we && le_ns_next_addr == n ? le_ns_next_data : next[n];
      new_prev[n] = le_ns_prev_we && le_ns_prev_addr == n ? le_ns_prev_data : prev[n];
      new_info[n] = le_ns_info_we && le_ns_info_addr == n ? le_ns_info_data :
        u_node_store.u_info_ram.mem[n][INFO_W-1:0];
    end
    for (int l = 0; l < LIST_SLOTS; l++)
      new_entry[l] = le_st_wr_en && le_st_wr_list == l ? le_st_wr_entry : entry[l];
  end

  // Integrity of every node and list. The reference rank numbers the members
  // of a list from 0 at the head, so a member of rank r is the next of the
  // member of rank r-1 and the prev of the member of rank r+1, and no two
  // members share a rank. With the count equal to the members this makes each
  // list one chain from head to tail, in insertion order, with no node twice.
  logic [NODE_COUNT-1:0] node_ok;
  logic [NODE_COUNT-1:0] rank_ok;
  logic [NODE_COUNT-1:0] next_ok;
  logic [NODE_COUNT-1:0] prev_ok;
  logic [NODE_COUNT-1:0] unique_ok;
  logic [LIST_COUNT-1:0] count_ok;
  logic [LIST_COUNT-1:0] length_ok;
  logic [LIST_SLOTS-1:0] empty_ok;
  logic [COUNT_W-1:0] members[0:LIST_COUNT-1];

  always_comb begin
    for (int n = 0; n < NODE_COUNT; n++) begin
      automatic logic [LIST_W-1:0] l = new_list[n];
      automatic logic [NODE_AW-1:0] r = new_rank[n];
      automatic logic [NODE_AW-1:0] behind = new_next[n];
      automatic logic [NODE_AW-1:0] ahead = new_prev[n];
      automatic logic [INFO_W-1:0] info = new_info[n];
      automatic logic [ENTRY_W-1:0] own = new_entry[l];
      automatic logic is_head = r == 0;
      automatic logic is_tail = {1'b0, r} == new_length[l] - 1'b1;

      node_ok[n] = (new_linked[n] ?
        (info[INFO_STATE_LSB+:STATE_W] == NODE_LINKED && info[INFO_LIST_LSB+:LIST_W] == l &&
         info[INFO_GEN_LSB+:GEN_W] == new_ref_gen[n] && (l < 3 || l == LIST_POOL_BASE)) :
        info[INFO_STATE_LSB+:STATE_W] == NODE_FREE) && !info[INFO_MARK_BIT] &&
        (info[INFO_LIST_LSB+:LIST_W] < 3 || info[INFO_LIST_LSB+:LIST_W] == LIST_POOL_BASE);
      rank_ok[n] = !new_linked[n] ||
        ({1'b0, r} < new_length[l] && (own[ENTRY_HEAD_LSB+:NODE_AW] == n) == is_head &&
         (own[ENTRY_TAIL_LSB+:NODE_AW] == n) == is_tail);
      next_ok[n] = !new_linked[n] || is_tail ||
        (new_linked[behind] && new_list[behind] == l && new_rank[behind] == r + 1'b1 &&
         new_prev[behind] == n);
      prev_ok[n] = !new_linked[n] || is_head ||
        (new_linked[ahead] && new_list[ahead] == l && new_rank[ahead] == r - 1'b1 &&
         new_next[ahead] == n);
      unique_ok[n] = 1'b1;
      for (int m = 0; m < n; m++) begin
        if (new_linked[n] && new_linked[m] && new_list[m] == l && new_rank[m] == r)
          unique_ok[n] = 1'b0;
      end
    end

    for (int l = 0; l < LIST_COUNT; l++) begin
      members[l] = '0;
      for (int n = 0; n < NODE_COUNT; n++) begin
        if (new_linked[n] && new_list[n] == l) members[l] = members[l] + 1'b1;
      end
      count_ok[l]  = new_entry[l][ENTRY_COUNT_LSB+:COUNT_W] == new_length[l];
      length_ok[l] = new_length[l] == members[l];
      empty_ok[l]  = !new_entry[l][ENTRY_POLARITY_BIT] &&
        (new_entry[l][ENTRY_COUNT_LSB+:COUNT_W] != 0 || new_entry[l] == '0);
    end
    for (int l = LIST_COUNT; l < LIST_SLOTS; l++) empty_ok[l] = new_entry[l] == '0;
  end

  // Stages in flight carry only what the front end issues here, and the LINK
  // half of a pair runs one stage behind its UNLINK
  function automatic logic fe_op(input logic [SRC_W-1:0] src, input logic [LOP_W-1:0] code,
                                 input logic [LIST_W-1:0] list);
    fe_op = src == SRC_FE && (code == LOP_LINK || code == LOP_UNLINK) &&
      (list < 3 || list == LIST_POOL_BASE);
  endfunction

  wire [5:1] stage_valid = {u_list_engine.u_pipe.le_valid_s5, u_list_engine.u_pipe.le_valid_s4,
    u_list_engine.u_pipe.le_valid_s3, u_list_engine.u_pipe.le_valid_s2, u_list_engine.u_pipe.le_valid_s1};
  wire [5:1] stage_pair = {u_list_engine.u_pipe.le_pair_s5, u_list_engine.u_pipe.u_stage_regs.le_pair_s4,
    u_list_engine.u_pipe.u_stage_regs.le_pair_s3, u_list_engine.u_pipe.u_stage_regs.le_pair_s2, u_list_engine.u_pipe.u_stage_regs.le_pair_s1};
  wire [5:1] stage_amend = {u_list_engine.u_pipe.le_amend_s5, u_list_engine.u_pipe.u_stage_regs.le_amend_s4,
    u_list_engine.u_pipe.u_stage_regs.le_amend_s3, u_list_engine.u_pipe.u_stage_regs.le_amend_s2, u_list_engine.u_pipe.u_stage_regs.le_amend_s1};
  wire [NODE_AW-1:0] stage_node[1:5];
  wire [LOP_W-1:0] stage_code[1:5];
  wire [GEN_W-1:0] stage_gen[1:5];

  assign stage_node[1] = u_list_engine.u_pipe.le_node_s1;
  assign stage_node[2] = u_list_engine.u_pipe.le_node_s2;
  assign stage_node[3] = u_list_engine.u_pipe.le_node_s3;
  assign stage_node[4] = u_list_engine.u_pipe.le_node_s4;
  assign stage_node[5] = u_list_engine.u_pipe.le_node_s5;
  assign stage_code[1] = u_list_engine.u_pipe.le_code_s1;
  assign stage_code[2] = u_list_engine.u_pipe.le_code_s2;
  assign stage_code[3] = u_list_engine.u_pipe.le_code_s3;
  assign stage_code[4] = u_list_engine.u_pipe.le_code_s4;
  assign stage_code[5] = u_list_engine.u_pipe.le_code_s5;
  assign stage_gen[1] = u_list_engine.u_pipe.u_stage_regs.le_gen_s1;
  assign stage_gen[2] = u_list_engine.u_pipe.u_stage_regs.le_gen_s2;
  assign stage_gen[3] = u_list_engine.u_pipe.u_stage_regs.le_gen_s3;
  assign stage_gen[4] = u_list_engine.u_pipe.u_stage_regs.le_gen_s4;
  assign stage_gen[5] = u_list_engine.u_pipe.le_gen_s5;

  wire ops_ok = (!u_list_engine.u_pipe.le_valid_s1 || fe_op(u_list_engine.u_pipe.u_stage_regs.le_src_s1,
      u_list_engine.u_pipe.le_code_s1, u_list_engine.u_pipe.u_stage_regs.le_list_s1)) &&
    (!u_list_engine.u_pipe.le_valid_s2 || fe_op(u_list_engine.u_pipe.le_src_s2,
      u_list_engine.u_pipe.le_code_s2, u_list_engine.u_pipe.le_list_s2)) &&
    (!u_list_engine.u_pipe.le_valid_s3 || fe_op(u_list_engine.u_pipe.u_stage_regs.le_src_s3,
      u_list_engine.u_pipe.le_code_s3, u_list_engine.u_pipe.u_stage_regs.le_list_s3)) &&
    (!u_list_engine.u_pipe.le_valid_s4 || fe_op(u_list_engine.u_pipe.le_src_s4,
      u_list_engine.u_pipe.le_code_s4, u_list_engine.u_pipe.le_list_s4)) &&
    (!u_list_engine.u_pipe.le_valid_s5 || fe_op(u_list_engine.u_pipe.le_src_s5,
      u_list_engine.u_pipe.le_code_s5, u_list_engine.u_pipe.le_list_s5));

  logic pairs_ok;

  always_comb begin
    pairs_ok = u_list_engine.u_arbiter.le_pair_lock == last_pair &&
      (!last_pair || (stage_valid[1] && stage_pair[1] && stage_node[1] == last_node &&
                      stage_gen[1] == last_gen));
    for (int s = 1; s < 5; s++) begin
      if (stage_valid[s] && stage_amend[s] && !(stage_valid[s+1] && stage_pair[s+1] &&
          stage_node[s+1] == stage_node[s] && stage_gen[s+1] == stage_gen[s]))
        pairs_ok = 1'b0;
      if (stage_valid[s+1] && stage_pair[s+1] && !(stage_valid[s] && stage_code[s] == LOP_LINK &&
          !stage_pair[s] && stage_node[s] == stage_node[s+1]))
        pairs_ok = 1'b0;
    end
    if (stage_valid[1] && stage_pair[1] && !last_pair) pairs_ok = 1'b0;
    for (int s = 1; s <= 5; s++) begin
      if (stage_valid[s] && stage_pair[s] && (stage_code[s] != LOP_UNLINK || stage_amend[s]))
        pairs_ok = 1'b0;
      if (stage_valid[s] && stage_amend[s] && stage_code[s] != LOP_LINK) pairs_ok = 1'b0;
    end
    if (stage_valid[5] && stage_amend[5] &&
        u_list_engine.u_pipe.le_pair_ok != (done_unlink && done_node == stage_node[5]))
      pairs_ok = 1'b0;
  end

  // The words read from the RAMs, once corrected at S2 and S4, equal the
  // stored words with the S6 write applied, which is what the RAMs will hold
  // when the stage moves on
  wire read_ok = (!u_list_engine.u_pipe.le_valid_s2 ||
    (u_list_engine.u_pipe.le_next_fwd_s2 == new_next[u_list_engine.u_pipe.le_node_s2] &&
     u_list_engine.u_pipe.le_prev_fwd_s2 == new_prev[u_list_engine.u_pipe.le_node_s2] &&
     u_list_engine.u_pipe.le_info_fwd_s2 == new_info[u_list_engine.u_pipe.le_node_s2])) &&
    (!u_list_engine.u_pipe.le_valid_s4 ||
     u_list_engine.u_pipe.le_entry_fwd_s4 == new_entry[u_list_engine.u_pipe.le_entry_list_fwd_s4]);

  // The retired record holds the writes that landed at the last edge
  wire record_ok =
    (!u_list_engine.u_pipe.le_next_we_s7 ||
     next[u_list_engine.u_pipe.le_next_addr_s7] == u_list_engine.u_pipe.le_next_data_s7) &&
    (!u_list_engine.u_pipe.le_prev_we_s7 ||
     prev[u_list_engine.u_pipe.le_prev_addr_s7] == u_list_engine.u_pipe.le_prev_data_s7) &&
    (!u_list_engine.u_pipe.le_info_we_s7 ||
     u_node_store.u_info_ram.mem[u_list_engine.u_pipe.le_info_addr_s7][INFO_W-1:0] ==
     u_list_engine.u_pipe.le_info_data_s7) &&
    (!u_list_engine.u_pipe.le_st_en_s7 ||
     entry[u_list_engine.u_pipe.le_st_list_s7] == u_list_engine.u_pipe.le_st_entry_s7) &&
    !u_list_engine.u_pipe.le_co_we_s7 && !u_list_engine.u_pipe.le_co_we_s6 &&
    (!le_st_wr_en || (le_st_wr_kind == ST_WR_NORMAL &&
                      (le_st_wr_list < 3 || le_st_wr_list == LIST_POOL_BASE)));

  // The entry each stage reads or holds is the one of its list, which for
  // an UNLINK is the list in the node's info word
  function automatic logic list_of_op(input logic valid, input logic [LOP_W-1:0] code,
                                      input logic [LIST_W-1:0] list,
                                      input logic [INFO_W-1:0] info,
                                      input logic [LIST_W-1:0] entry_list);
    list_of_op = !valid ||
      entry_list == (code == LOP_UNLINK ? info[INFO_LIST_LSB+:LIST_W] : list);
  endfunction

  wire lists_ok =
    list_of_op(u_list_engine.u_pipe.le_valid_s3, u_list_engine.u_pipe.le_code_s3,
               u_list_engine.u_pipe.u_stage_regs.le_list_s3, u_list_engine.u_pipe.le_info_s3,
               u_list_engine.u_pipe.le_entry_list_s3) &&
    list_of_op(u_list_engine.u_pipe.le_valid_s4, u_list_engine.u_pipe.le_code_s4,
               u_list_engine.u_pipe.le_list_s4, u_list_engine.u_pipe.le_info_s4,
               u_list_engine.u_pipe.le_entry_list_s4) &&
    list_of_op(u_list_engine.u_pipe.le_valid_s5, u_list_engine.u_pipe.le_code_s5,
               u_list_engine.u_pipe.le_list_s5, u_list_engine.u_pipe.le_info_s5,
               u_list_engine.u_pipe.le_entry_list_s5);

  // The reference update in flight is the one of the S6 write
  wire [INFO_W-1:0] done_info = le_ns_info_data;
  wire done_ok = !(done_link && done_unlink) && le_ns_info_we == (done_link || done_unlink) &&
    (!le_ns_info_we || le_ns_info_addr == done_node) &&
    (!done_link || (done_info[INFO_STATE_LSB+:STATE_W] == NODE_LINKED &&
                    done_info[INFO_LIST_LSB+:LIST_W] == done_list &&
                    done_info[INFO_GEN_LSB+:GEN_W] == done_gen &&
                    (done_list < 3 || done_list == LIST_POOL_BASE))) &&
    (!done_unlink || (done_info[INFO_STATE_LSB+:STATE_W] == NODE_FREE &&
                      done_info[INFO_LIST_LSB+:LIST_W] == ref_list[done_node] &&
                      done_info[INFO_GEN_LSB+:GEN_W] == ref_gen[done_node])) &&
    (!done_link || !ref_linked[done_node]) && (!done_unlink || ref_linked[done_node]) &&
    le_st_wr_en == (done_link || done_unlink) &&
    (!done_link || le_st_wr_list == done_list) &&
    (!done_unlink || le_st_wr_list == ref_list[done_node]);

  // The RAM outputs hold the words read at the last edge, which are the
  // stored words unless the retired record landed on them at that edge
  wire [NODE_AW-1:0] node_read = u_list_engine.u_pipe.le_node_s2;
  wire [LIST_W-1:0] list_read = u_list_engine.u_pipe.le_entry_list_s4;
  wire ram_out_ok = (!u_list_engine.u_pipe.le_valid_s2 ||
    ((u_list_engine.u_pipe.le_next_we_s7 && u_list_engine.u_pipe.le_next_addr_s7 == node_read) ||
     u_node_store.u_next_ram.rd_word == u_node_store.u_next_ram.mem[node_read]) &&
    ((u_list_engine.u_pipe.le_prev_we_s7 && u_list_engine.u_pipe.le_prev_addr_s7 == node_read) ||
     u_node_store.u_prev_ram.rd_word == u_node_store.u_prev_ram.mem[node_read]) &&
    ((u_list_engine.u_pipe.le_info_we_s7 && u_list_engine.u_pipe.le_info_addr_s7 == node_read) ||
     u_node_store.u_info_ram.rd_word == u_node_store.u_info_ram.mem[node_read])) &&
    (!u_list_engine.u_pipe.le_valid_s4 ||
     (u_list_engine.u_pipe.le_st_en_s7 && u_list_engine.u_pipe.le_st_list_s7 == list_read) ||
     u_slot_table.u_ram.rd_word == u_slot_table.u_ram.mem[list_read]);

  // Words held in flight equal the stored words. Each stage forwards the S6
  // write as it passes it on, so a registered word already carries every
  // write that has landed and none that is still pending.
  wire [5:3] words_ok;

  assign words_ok[3] = !u_list_engine.u_pipe.le_valid_s3 ||
    (u_list_engine.u_pipe.le_next_s3 == next[u_list_engine.u_pipe.le_node_s3] &&
     u_list_engine.u_pipe.le_prev_s3 == prev[u_list_engine.u_pipe.le_node_s3] &&
     u_list_engine.u_pipe.le_info_s3 == u_node_store.u_info_ram.mem[u_list_engine.u_pipe.le_node_s3][INFO_W-1:0]);
  assign words_ok[4] = !u_list_engine.u_pipe.le_valid_s4 ||
    (u_list_engine.u_pipe.le_next_s4 == next[u_list_engine.u_pipe.le_node_s4] &&
     u_list_engine.u_pipe.le_prev_s4 == prev[u_list_engine.u_pipe.le_node_s4] &&
     u_list_engine.u_pipe.le_info_s4 == u_node_store.u_info_ram.mem[u_list_engine.u_pipe.le_node_s4][INFO_W-1:0]);
  assign words_ok[5] = !u_list_engine.u_pipe.le_valid_s5 ||
    (u_list_engine.u_pipe.le_next_s5 == next[u_list_engine.u_pipe.le_node_s5] &&
     u_list_engine.u_pipe.le_prev_s5 == prev[u_list_engine.u_pipe.le_node_s5] &&
     u_list_engine.u_pipe.le_info_s5 == u_node_store.u_info_ram.mem[u_list_engine.u_pipe.le_node_s5][INFO_W-1:0]);
  wire entry_ok = !u_list_engine.u_pipe.le_valid_s5 ||
    u_list_engine.u_pipe.le_entry_s5 == entry[u_list_engine.u_pipe.le_entry_list_s5];

  // Nothing in this harness checks a list out, so the registers stay empty
  wire co_idle = st_co_valid == '0 && !u_slot_table.st_rd_from_reg;

  // The pass-through never flags an error, so none is in flight either.
  // Induction needs this, because a free flag at S3 to S5 turns a good
  // operation into a fault once it reaches S5.
  wire flags_ok =
    u_list_engine.u_pipe.le_word_sbe_s3 == '0 && u_list_engine.u_pipe.le_word_dbe_s3 == '0 &&
    u_list_engine.u_pipe.le_word_sbe_s4 == '0 && u_list_engine.u_pipe.le_word_dbe_s4 == '0 &&
    u_list_engine.u_pipe.le_word_sbe_s5 == '0 && u_list_engine.u_pipe.le_word_dbe_s5 == '0 &&
    !u_list_engine.u_pipe.le_entry_sbe_s5 && !u_list_engine.u_pipe.le_entry_dbe_s5;

  // Relink of one node on one list, every step executed on words that the
  // write of the result ahead of it forwarded at S5. The first LINK is only
  // asked for a forwarded entry, which a LINK of another node on the same list
  // gives, because a forwarded info word would need an UNLINK of the node
  // just ahead of it and so a fifth operation.
  wire res_ok = le_res_valid && le_res_status == RES_OK;
  wire info_forwarded = le_ns_info_we && le_ns_info_addr == le_res_node;
  wire entry_forwarded = le_st_wr_en && le_st_wr_list == le_res_list;
  logic relink_linked;
  logic relink_unlinked;
  logic relink_done;
  logic [NODE_AW-1:0] relink_node;
  logic [LIST_W-1:0] relink_list;

  wire same_target = le_res_node == relink_node && le_res_list == relink_list;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relink_linked <= 1'b0;
      relink_unlinked <= 1'b0;
      relink_done <= 1'b0;
    end else begin
      relink_linked <= res_ok && le_res_code == LOP_LINK && entry_forwarded;
      relink_unlinked <= relink_linked && res_ok && le_res_code == LOP_UNLINK && same_target &&
        info_forwarded && entry_forwarded;
      relink_done <= relink_unlinked && res_ok && le_res_code == LOP_LINK && same_target &&
        info_forwarded && entry_forwarded;
    end
  end

  always_ff @(posedge clk) begin
    relink_node <= le_res_node;
    relink_list <= le_res_list;
  end

  wire quiet = past_valid && rst_n;

  // One bit per property, in the order of the assertions below
  localparam PROP_COUNT = 22;
  localparam [PROP_COUNT-1:0] CHAIN_PROPS = 22'h00000e;
  localparam [PROP_COUNT-1:0] MEMBER_PROPS = 22'h0000f1;
  localparam [PROP_COUNT-1:0] PIPE_PROPS = 22'h3fff00;
  localparam [PROP_COUNT-1:0] ASSERTED =
    GROUP == GROUP_MEMBERS ? MEMBER_PROPS :
    GROUP == GROUP_CHAIN ? CHAIN_PROPS :
    GROUP == GROUP_PIPE ? PIPE_PROPS :
    GROUP == GROUP_POP ? {PROP_COUNT{1'b0}} : {PROP_COUNT{1'b1}};

  wire [PROP_COUNT-1:0] prop_ok = {
    flags_ok, entry_ok, words_ok[5], words_ok[4], words_ok[3], done_ok, lists_ok, record_ok,
    read_ok, ram_out_ok, pairs_ok, ops_ok, co_idle, !le_uncorrectable, &empty_ok, &length_ok,
    &count_ok, &unique_ok, &prev_ok, &next_ok, &rank_ok, &node_ok
  };

  // A task assumes every property that it does not assert in the state before
  // the one its clocked assertions sample, two edges back. The first property
  // to fail on any trace is then caught by the task that asserts it, and the
  // tasks together check every property as far as the shortest depth.
  logic [PROP_COUNT-1:0] prop_held;
  logic [PROP_COUNT-1:0] prop_before;

  always_ff @(posedge clk) begin
    prop_held   <= ~{PROP_COUNT{quiet}} | prop_ok;
    prop_before <= prop_held;
  end

  always_comb begin
    if (GROUP != GROUP_ALL && GROUP != GROUP_POP) assume (&(prop_before | ASSERTED));
  end

  wire [PROP_COUNT-1:0] prop_on = {PROP_COUNT{quiet}} & ASSERTED;

  // List integrity
  a_node_state :
  assert property (@(posedge clk) !prop_on[0] || prop_ok[0]);
  a_rank :
  assert property (@(posedge clk) !prop_on[1] || prop_ok[1]);
  a_next_link :
  assert property (@(posedge clk) !prop_on[2] || prop_ok[2]);
  a_prev_link :
  assert property (@(posedge clk) !prop_on[3] || prop_ok[3]);
  a_unique :
  assert property (@(posedge clk) !prop_on[4] || prop_ok[4]);
  a_count :
  assert property (@(posedge clk) !prop_on[5] || prop_ok[5]);
  a_length :
  assert property (@(posedge clk) !prop_on[6] || prop_ok[6]);
  a_empty :
  assert property (@(posedge clk) !prop_on[7] || prop_ok[7]);

  // Pipeline state
  a_no_fault :
  assert property (@(posedge clk) !prop_on[8] || prop_ok[8]);
  a_registers_idle :
  assert property (@(posedge clk) !prop_on[9] || prop_ok[9]);
  a_stage_ops :
  assert property (@(posedge clk) !prop_on[10] || prop_ok[10]);
  a_stage_pairs :
  assert property (@(posedge clk) !prop_on[11] || prop_ok[11]);
  a_ram_outputs :
  assert property (@(posedge clk) !prop_on[12] || prop_ok[12]);
  a_stage_reads :
  assert property (@(posedge clk) !prop_on[13] || prop_ok[13]);
  a_write_record :
  assert property (@(posedge clk) !prop_on[14] || prop_ok[14]);
  a_stage_lists :
  assert property (@(posedge clk) !prop_on[15] || prop_ok[15]);
  a_pending_result :
  assert property (@(posedge clk) !prop_on[16] || prop_ok[16]);
  a_stage_words_p3 :
  assert property (@(posedge clk) !prop_on[17] || prop_ok[17]);
  a_stage_words_p4 :
  assert property (@(posedge clk) !prop_on[18] || prop_ok[18]);
  a_stage_words_p5 :
  assert property (@(posedge clk) !prop_on[19] || prop_ok[19]);
  a_stage_entry_p5 :
  assert property (@(posedge clk) !prop_on[20] || prop_ok[20]);
  a_stage_flags :
  assert property (@(posedge clk) !prop_on[21] || prop_ok[21]);

  // POP order at S4. The emitter compares a POP against its window with
  // le_em_order_s4, a cycle ahead of the result, so a POP that succeeds must
  // report at S5 the node and generation that the copy held in the cycle
  // before. The covers show a successful POP, a second one of the same
  // checkout, and such a POP whose node word was forwarded while the copy
  // loaded at S3 or after it.
  logic [GEN_W+NODE_AW-1:0] em_order_s5;
  logic info_hit_s4;
  logic info_hit_s5;
  logic late_hit_s5;

  always_ff @(posedge clk) begin
    em_order_s5 <= le_em_order_s4;
    info_hit_s4 <= u_list_engine.u_pipe.le_valid_s3 &&
      u_list_engine.u_pipe.le_hit_fwd_s3[NS_INFO];
    info_hit_s5 <= info_hit_s4;
    late_hit_s5 <= u_list_engine.u_pipe.le_valid_s4 &&
      u_list_engine.u_pipe.le_hit_fwd_s4[NS_INFO];
  end

  wire pop_ok = le_res_valid && le_res_src == SRC_EM && le_res_code == LOP_POP &&
    le_res_status == RES_OK;

  // A second successful POP of one checkout, which chains from the first
  logic popped_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) popped_before <= 1'b0;
    else if (le_res_valid && le_res_src == SRC_EM && le_res_code == LOP_CHECKOUT)
      popped_before <= 1'b0;
    else if (pop_ok) popped_before <= 1'b1;
  end

  a_pop_order_s4 :
  assert property (@(posedge clk) !(GROUP == GROUP_POP && quiet && pop_ok) ||
                   {le_res_gen, le_res_node} == em_order_s5);

  generate
    if (GROUP == GROUP_POP) begin : g_pop_covers
      c_pop :
      cover property (@(posedge clk) quiet && pop_ok);
      c_pop_second :
      cover property (@(posedge clk) quiet && pop_ok && popped_before);
      c_pop_forwarded_s3 :
      cover property (@(posedge clk) quiet && pop_ok && info_hit_s5);
      c_pop_forwarded_late :
      cover property (@(posedge clk) quiet && pop_ok && late_hit_s5);
    end else begin : g_list_covers
      c_relink :
      cover property (@(posedge clk) quiet && relink_done);
    end
  endgenerate

endmodule
