// Expiry request order, generation and latency, bound into mg_sweeper
module mg_expiry_checker (
    clk,
    rst_n,
    time_ns,
    s_evt_tvalid,
    m_exp_tvalid,
    m_exp_tready,
    m_exp_tdata,
    s_rsp_tvalid,
    s_rsp_tdata,
    rg_enable,
    au_init_done,
    au_hold,
    fe_snap_begin,
    te_cur,
    em_win_level,
    em_due_level,
    le_res_valid,
    le_res_code,
    le_res_status,
    le_res_node,
    le_res_list,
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

  // First request of a tick after its edge, idle (Throughput)
  localparam FIRST_REQUEST_CYCLES = 40;
  // Most cycles from an event's last beat to its list operation (Races and
  // ordering)
  localparam EVENT_LATENCY = 64;

  input logic clk;
  input logic rst_n;
  input logic [TIME_W-1:0] time_ns;
  input logic s_evt_tvalid;
  input logic m_exp_tvalid;
  input logic m_exp_tready;
  input logic [REQ_W-1:0] m_exp_tdata;
  input logic s_rsp_tvalid;
  input logic [RSP_W-1:0] s_rsp_tdata;
  input logic rg_enable;
  input logic au_init_done;
  input logic au_hold;
  input logic fe_snap_begin;
  input logic [TICK_W-1:0] te_cur;
  input logic [WIN_BITS:0] em_win_level;
  input logic [DUE_AW:0] em_due_level;
  input logic le_res_valid;
  input logic [LOP_W-1:0] le_res_code;
  input logic [RES_W-1:0] le_res_status;
  input logic [NODE_AW-1:0] le_res_node;
  input logic [LIST_W-1:0] le_res_list;
  input logic [CO_COUNT-1:0] st_co_valid;
  input logic [CO_COUNT*LIST_W-1:0] st_co_list;
  input logic [CO_COUNT*ENTRY_W-1:0] st_co_entry;

  // Request fields, decoded
  wire [CLASS_W-1:0] req_class = m_exp_tdata[REQ_CLASS_LSB+:CLASS_W];
  wire req_overdue = m_exp_tdata[REQ_OVERDUE_BIT];
  wire [NODE_AW-1:0] req_node = m_exp_tdata[REQ_HANDLE_LSB+:NODE_AW];
  wire [GEN_W-1:0] req_gen = m_exp_tdata[REQ_GEN_LSB+:GEN_W];
  wire [REQ_KEY_W-1:0] req_key = m_exp_tdata[REQ_KEY_LSB+:REQ_KEY_W];

  // A new request is one whose TVALID rose or that follows a handshake at once
  logic past_valid;
  logic last_tvalid;
  logic last_handshake;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
      last_tvalid <= 1'b0;
      last_handshake <= 1'b0;
    end else begin
      past_valid <= 1'b1;
      last_tvalid <= m_exp_tvalid;
      last_handshake <= m_exp_tvalid && m_exp_tready;
    end
  end

  wire req_new = m_exp_tvalid && (!last_tvalid || last_handshake);

  // Insertion sequence and list of every filing. The list engine applies
  // operations in stream order, so the count of completed LINKs is the
  // insertion sequence. The tables hold results up to the previous cycle,
  // which is what a request committed in this cycle was taken from.
  wire link_done = le_res_valid && le_res_code == LOP_LINK && le_res_status == RES_OK;

  logic [31:0] seq;
  logic [31:0] seq_of[NODE_COUNT];
  logic [LIST_W-1:0] list_of[NODE_COUNT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq <= '0;
    else if (link_done) seq <= seq + 1;
  end

  always_ff @(posedge clk) begin
    if (link_done) begin
      seq_of[le_res_node]  <= seq;
      list_of[le_res_node] <= le_res_list;
    end
  end

  // Order. TIME requests leave in (tick, insertion sequence) order, and the
  // requests of one session list in insertion order. Overdue requests after a
  // rebuild are outside both, and a snapshot starts the order again.
  wire req_time = req_class == CLASS_TIME && !req_overdue;
  // Table entries the properties depend on are read into public variables, so
  // that the simulator samples the entry and not a copy of the whole table,
  // which it would refresh every cycle.
  wire [LIST_W-1:0] req_list /* verilator public_flat_rd */ = list_of[req_node];
  wire req_pool = req_class != CLASS_TIME && !req_overdue && int'(req_list) >= LIST_POOL_BASE &&
    int'(req_list) < LIST_COUNT;
  wire [POOL_BITS-1:0] req_pool_index = POOL_BITS'(req_list - LIST_POOL_BASE);
  wire [31:0] req_seq /* verilator public_flat_rd */ = seq_of[req_node];

  // A TIME key is T[31:0] and wraps every 2^32 ticks, so we compare full
  // ticks. The full tick is the latest one at or before cur with the key in
  // its low bits, which is exact because the key was made from an earlier cur
  // and cur never falls back.
  localparam CUR_HIGH_W = TICK_W - REQ_KEY_W;
  wire [CUR_HIGH_W-1:0] cur_high = te_cur[TICK_W-1:REQ_KEY_W];
  wire key_above_cur = req_key > te_cur[REQ_KEY_W-1:0];
  wire [TICK_W-1:0] req_tick = {key_above_cur ? cur_high - CUR_HIGH_W'(1) : cur_high, req_key};

  logic time_seen;
  logic [TICK_W-1:0] time_tick;
  logic [31:0] time_seq;
  logic [POOL_SIZE-1:0] pool_seen;
  logic [31:0] pool_seq[POOL_SIZE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_seen <= 1'b0;
      pool_seen <= '0;
    end else if (fe_snap_begin) begin
      time_seen <= 1'b0;
      pool_seen <= '0;
    end else if (req_new && req_time) begin
      time_seen <= 1'b1;
    end else if (req_new && req_pool) begin
      pool_seen[req_pool_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (req_new && req_time) begin
      time_tick <= req_tick;
      time_seq  <= req_seq;
    end
    if (req_new && req_pool) pool_seq[req_pool_index] <= req_seq;
  end

  wire time_in_order = !time_seen || req_tick > time_tick ||
    (req_tick == time_tick && req_seq > time_seq);
  wire [31:0] pool_last_seq /* verilator public_flat_rd */ = pool_seq[req_pool_index];
  wire pool_in_order = !pool_seen[req_pool_index] || req_seq > pool_last_seq;

  ex_time_order :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    req_new && req_time |-> time_in_order);
  ex_session_order :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    req_new && req_pool |-> pool_in_order);

  // Generation. A committed request names an order that rests in the block,
  // LINKED or POPPED with its generation. The one exception is an order
  // requested again after an AMEND, whose first request the book accepted.
  logic accepted[NODE_COUNT];
  logic [GEN_W-1:0] accepted_gen[NODE_COUNT];

  wire rsp_accept = s_rsp_tvalid && s_rsp_tdata[RSP_ACCEPT_BIT];
  wire [NODE_AW-1:0] rsp_node = s_rsp_tdata[RSP_HANDLE_LSB+:NODE_AW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NODE_COUNT; n++) accepted[n] <= 1'b0;
    end else begin
      if (link_done) accepted[le_res_node] <= 1'b0;
      if (rsp_accept) accepted[rsp_node] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_accept) accepted_gen[rsp_node] <= s_rsp_tdata[RSP_GEN_LSB+:GEN_W];
  end

  // Only the state and generation fields of the info word are compared.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INFO_W-1:0] req_info;
  /* verilator lint_on UNUSEDSIGNAL */
  wire req_info_single_unused;
  wire req_info_double;

  wire [INFO_CODE_W-1:0] req_info_code /* verilator public_flat_rd */ =
    mg_sweeper.u_node_store.u_info_ram.mem[req_node];

  mg_secded_dec #(.DATA_W(INFO_W)) u_dec_req_info (
      .code(req_info_code),
      .data(req_info), .single_err(req_info_single_unused), .double_err(req_info_double));

  wire [STATE_W-1:0] req_state = req_info[INFO_STATE_LSB+:STATE_W];
  wire req_rests = (req_state == NODE_LINKED || req_state == NODE_POPPED) &&
    req_info[INFO_GEN_LSB+:GEN_W] == req_gen;
  wire req_accepted /* verilator public_flat_rd */ = accepted[req_node];
  wire [GEN_W-1:0] req_accepted_gen /* verilator public_flat_rd */ = accepted_gen[req_node];
  wire req_after_accept = req_accepted && req_accepted_gen == req_gen;
  wire lists_live = au_init_done && !au_hold;

  ex_no_stale_generation :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    req_new && lists_live && !req_info_double |-> req_rests || req_after_accept);

  // Latency. At a tick edge with the block caught up and idle, and the level
  // 0 slot of the new tick holding orders, the first request must rise
  // within FIRST_REQUEST_CYCLES while the grant stays high and no event
  // arrives. An event or a withheld grant ends the measurement.

  // The quotient is cut to 45 bits, because every 64-bit time in ns is below
  // 2^45 ms.
  /* verilator lint_off WIDTHTRUNC */
  wire [TICK_W-1:0] tick = TICK_W'(time_ns / NS_PER_TICK);
  /* verilator lint_on WIDTHTRUNC */
  logic [TICK_W-1:0] last_tick;

  always_ff @(posedge clk) last_tick <= tick;

  wire [LIST_W-1:0] slot_list = LIST_W'(LIST_L0_BASE) + LIST_W'(tick[L0_BITS-1:0]);
  wire [ENTRY_W-1:0] slot_ram_entry;
  wire slot_single_unused;
  wire slot_double;

  wire [ENTRY_CODE_W-1:0] slot_code /* verilator public_flat_rd */ =
    mg_sweeper.u_slot_table.u_ram.mem[slot_list];

  mg_secded_dec #(.DATA_W(ENTRY_W)) u_dec_slot (
      .code(slot_code),
      .data(slot_ram_entry), .single_err(slot_single_unused), .double_err(slot_double));

  // Only the count field of the slot entry is tested.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ENTRY_W-1:0] slot_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    slot_entry = slot_ram_entry;
    for (int r = 0; r < CO_COUNT; r++) begin
      if (st_co_valid[r] && st_co_list[r*LIST_W+:LIST_W] == slot_list)
        slot_entry = st_co_entry[r*ENTRY_W+:ENTRY_W];
    end
  end

  wire slot_full = slot_entry[ENTRY_COUNT_LSB+:COUNT_W] != '0 && !slot_double;

  // An event before the edge can still remove the tick's orders, so the
  // measurement starts only once every earlier event has issued
  logic [6:0] quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet <= '0;
    else if (s_evt_tvalid) quiet <= '0;
    else if (quiet != 7'h7f) quiet <= quiet + 1'b1;
  end

  wire idle = !m_exp_tvalid && em_win_level == '0 && em_due_level == '0;
  wire tick_edge = past_valid && tick == last_tick + 1'b1 && te_cur == last_tick;
  // At the real rate a cascade ends long before the next tick edge. A test
  // that runs time faster can meet an edge while an earlier cascade is still
  // moving its slot, which the figure does not cover, so such edges are skipped.
  logic cascade_idle_before;

  always_ff @(posedge clk) cascade_idle_before <= mg_sweeper.u_tick_engine.te_casc_idle;

  wire measure_start = tick_edge && rg_enable && lists_live && idle && slot_full && m_exp_tready &&
    quiet > EVENT_LATENCY && cascade_idle_before;
  wire measure_stop = m_exp_tvalid || !m_exp_tready || s_evt_tvalid || !lists_live || !rg_enable;

  logic measuring;
  logic [7:0] waited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measuring <= 1'b0;
      waited <= '0;
    end else if (measure_start) begin
      measuring <= 1'b1;
      waited <= 8'd1;
    end else if (measuring && measure_stop) begin
      measuring <= 1'b0;
    end else if (measuring && waited != 8'hff) begin
      waited <= waited + 1'b1;
    end
  end

  ex_first_request :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    measuring && !measure_stop |-> waited < FIRST_REQUEST_CYCLES);

endmodule

bind mg_sweeper mg_expiry_checker #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_expiry_checker (
    .clk          (clk),
    .rst_n        (sync_rst_n),
    .time_ns      (time_ns),
    .s_evt_tvalid (s_evt_tvalid),
    .m_exp_tvalid (m_exp_tvalid),
    .m_exp_tready (m_exp_tready),
    .m_exp_tdata  (m_exp_tdata),
    .s_rsp_tvalid (s_rsp_tvalid),
    .s_rsp_tdata  (s_rsp_tdata),
    .rg_enable    (rg_enable),
    .au_init_done (au_init_done),
    .au_hold      (au_hold),
    .fe_snap_begin(fe_snap_begin),
    .te_cur       (te_cur),
    .em_win_level (em_win_level),
    .em_due_level (em_due_level),
    .le_res_valid (le_res_valid),
    .le_res_code  (le_res_code),
    .le_res_status(le_res_status),
    .le_res_node  (le_res_node),
    .le_res_list  (le_res_list),
    .st_co_valid  (st_co_valid),
    .st_co_list   (st_co_list),
    .st_co_entry  (st_co_entry)
);
