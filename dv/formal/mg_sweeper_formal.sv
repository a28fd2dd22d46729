// Formal checker of the expiry requests on the whole of mg_sweeper
module mg_sweeper_formal (
    clk,
    rst_n,
    s_evt_tvalid,
    s_evt_tready,
    s_evt_tdata,
    s_evt_tlast,
    m_exp_tvalid,
    m_exp_tready,
    m_exp_tdata,
    s_rsp_tvalid,
    s_rsp_tdata,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pready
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
  `include "mg_regs.vh"

  // First request of a tick after its edge, idle (Throughput)
  localparam FIRST_REQUEST_CYCLES = 40;
  // Most cycles from an event's last beat to its list operation (Races and
  // ordering)
  localparam EVENT_LATENCY = 64;

  input logic clk;
  input logic rst_n;
  input logic s_evt_tvalid;
  input logic s_evt_tready;
  input logic [EVT_W-1:0] s_evt_tdata;
  input logic s_evt_tlast;
  input logic m_exp_tvalid;
  input logic m_exp_tready;
  input logic [REQ_W-1:0] m_exp_tdata;
  input logic s_rsp_tvalid;
  input logic [RSP_W-1:0] s_rsp_tdata;
  input logic apb_psel;
  input logic apb_penable;
  input logic apb_pwrite;
  input logic [APB_AW-1:0] apb_paddr;
  input logic [APB_DW-1:0] apb_pwdata;
  input logic apb_pready;

  logic past_valid = 1'b0;

  always_ff @(posedge clk) past_valid <= 1'b1;

  // Reset in the first cycle only
  always_comb begin
    if (!past_valid) assume (!rst_n);
    else assume (rst_n);
  end

  // Stream and APB rules at the inputs
  logic last_evt_wait;
  logic [EVT_W-1:0] last_evt_data;
  logic last_evt_last;
  logic last_open;
  logic last_psel;
  logic last_penable;
  logic last_pwrite;
  logic [APB_AW-1:0] last_paddr;
  logic [APB_DW-1:0] last_pwdata;

  always_ff @(posedge clk) begin
    last_evt_wait <= s_evt_tvalid && !s_evt_tready;
    last_evt_data <= s_evt_tdata;
    last_evt_last <= s_evt_tlast;
    last_psel <= apb_psel;
    last_penable <= apb_penable;
    last_open <= apb_psel && (!apb_penable || !apb_pready);
    last_pwrite <= apb_pwrite;
    last_paddr <= apb_paddr;
    last_pwdata <= apb_pwdata;
  end

  always_comb begin
    if (past_valid && last_evt_wait) begin
      assume (s_evt_tvalid && s_evt_tdata == last_evt_data && s_evt_tlast == last_evt_last);
    end
    // A setup, and an access that is still waiting, go on into an access
    if (past_valid && last_open) begin
      assume (apb_psel && apb_penable && apb_pwrite == last_pwrite && apb_paddr == last_paddr &&
              apb_pwdata == last_pwdata);
    end
    if (!past_valid || !last_open) assume (!apb_penable);
  end

`ifdef MG_COVER_STIMULUS
  // A narrower stimulus for the cover tasks. It only removes traces, so a
  // cover reached here is reached by the same inputs in the BMC.
  logic evt_second;
  logic [TIME_W-1:0] last_time;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) evt_second <= 1'b0;
    else if (s_evt_tvalid && s_evt_tready) evt_second <= !evt_second;
  end

  always_ff @(posedge clk) last_time <= mg_sweeper.time_ns;

  wire [OPC_W-1:0] evt_opcode = s_evt_tdata[B0_OPC_LSB+:OPC_W];

  function automatic logic whole_ms(input logic [63:0] value);
    whole_ms = 1'b0;
    for (int k = 0; k < 4; k++) if (value == 64'(k) * 64'd1000000) whole_ms = 1'b1;
  endfunction

  // No register access and no replies, whole milliseconds that never go
  // back, and only CANCEL and CLOSE events on the low handles
  always_comb begin
    assume (!apb_psel);
    assume (!s_rsp_tvalid);
    assume (whole_ms(mg_sweeper.time_ns));
    if (past_valid) assume (mg_sweeper.time_ns >= last_time);
    assume (s_evt_tlast == evt_second);
    if (!evt_second) begin
      assume (evt_opcode == OPC_CANCEL || evt_opcode == OPC_CLOSE);
      assume (s_evt_tdata[63:11] == '0 && s_evt_tdata[7:4] == '0);
    end else begin
      assume (whole_ms(s_evt_tdata));
    end
  end
`endif

`ifdef MG_NO_EVENTS
  // An event ends a latency measurement, and one that comes earlier leaves
  // too few quiet cycles for a measurement to start within the depth.
  always_comb assume (!s_evt_tvalid);
`endif

  // Request fields and new requests, as in the bound checker
  wire [CLASS_W-1:0] req_class = m_exp_tdata[REQ_CLASS_LSB+:CLASS_W];
  wire req_overdue = m_exp_tdata[REQ_OVERDUE_BIT];
  wire [NODE_AW-1:0] req_node = m_exp_tdata[REQ_HANDLE_LSB+:NODE_AW];
  wire [GEN_W-1:0] req_gen = m_exp_tdata[REQ_GEN_LSB+:GEN_W];
  wire [REQ_KEY_W-1:0] req_key = m_exp_tdata[REQ_KEY_LSB+:REQ_KEY_W];

  logic last_tvalid;
  logic last_handshake;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_tvalid <= 1'b0;
      last_handshake <= 1'b0;
    end else begin
      last_tvalid <= m_exp_tvalid;
      last_handshake <= m_exp_tvalid && m_exp_tready;
    end
  end

  wire req_new = m_exp_tvalid && (!last_tvalid || last_handshake);

  // Insertion sequence and list of every filing
  wire link_done = mg_sweeper.le_res_valid && mg_sweeper.le_res_code == LOP_LINK &&
    mg_sweeper.le_res_status == RES_OK;
  wire [NODE_AW-1:0] link_node = mg_sweeper.le_res_node;

  logic [15:0] seq;
  logic [15:0] seq_of[0:NODE_COUNT-1];
  logic [LIST_W-1:0] list_of[0:NODE_COUNT-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq <= '0;
    else if (link_done) seq <= seq + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (link_done) begin
      seq_of[link_node]  <= seq;
      list_of[link_node] <= mg_sweeper.le_res_list;
    end
  end

  // Order
  wire req_time = req_class == CLASS_TIME && !req_overdue;
  wire [LIST_W-1:0] req_list = list_of[req_node];
  wire req_pool = req_class != CLASS_TIME && !req_overdue && req_list >= LIST_POOL_BASE &&
    req_list < LIST_COUNT;
  wire [POOL_BITS-1:0] req_pool_index = POOL_BITS'(req_list - LIST_POOL_BASE);
  wire [15:0] req_seq = seq_of[req_node];

  logic time_seen;
  logic [REQ_KEY_W-1:0] time_tick;
  logic [15:0] time_seq;
  logic [POOL_SIZE-1:0] pool_seen;
  logic [15:0] pool_seq[0:POOL_SIZE-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_seen <= 1'b0;
      pool_seen <= '0;
    end else if (mg_sweeper.fe_snap_begin) begin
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
      time_tick <= req_key;
      time_seq  <= req_seq;
    end
    if (req_new && req_pool) pool_seq[req_pool_index] <= req_seq;
  end

  wire time_in_order = !time_seen || req_key > time_tick ||
    (req_key == time_tick && req_seq > time_seq);
  wire pool_in_order = !pool_seen[req_pool_index] || req_seq > pool_seq[req_pool_index];

  // Generation
  logic [NODE_COUNT-1:0] accepted;
  logic [GEN_W-1:0] accepted_gen[0:NODE_COUNT-1];

  wire rsp_accept = s_rsp_tvalid && s_rsp_tdata[RSP_ACCEPT_BIT];
  wire [NODE_AW-1:0] rsp_node = s_rsp_tdata[RSP_HANDLE_LSB+:NODE_AW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) accepted <= '0;
    else begin
      if (link_done) accepted[link_node] <= 1'b0;
      if (rsp_accept) accepted[rsp_node] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_accept) accepted_gen[rsp_node] <= s_rsp_tdata[RSP_GEN_LSB+:GEN_W];
  end

  wire [INFO_W-1:0] req_info = mg_sweeper.u_node_store.u_info_ram.mem[req_node][INFO_W-1:0];
  wire [STATE_W-1:0] req_state = req_info[INFO_STATE_LSB+:STATE_W];
  wire req_rests = (req_state == NODE_LINKED || req_state == NODE_POPPED) &&
    req_info[INFO_GEN_LSB+:GEN_W] == req_gen;
  wire req_after_accept = accepted[req_node] && accepted_gen[req_node] == req_gen;
  wire lists_live = mg_sweeper.au_init_done && !mg_sweeper.au_hold;

  // Latency, from the edge of the tick the block tracks
  logic [TICK_W-1:0] last_now;

  always_ff @(posedge clk) last_now <= mg_sweeper.te_now_tick;

  wire [LIST_W-1:0] slot_list = LIST_W'(LIST_L0_BASE) +
    LIST_W'(mg_sweeper.te_now_tick[L0_BITS-1:0]);
  wire [COUNT_W-1:0] slot_count =
    mg_sweeper.u_slot_table.u_ram.mem[slot_list][ENTRY_COUNT_LSB+:COUNT_W];

  // An event before the edge can still remove the tick's orders, so the
  // measurement starts only once every earlier event has issued
  logic [6:0] quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet <= '0;
    else if (s_evt_tvalid) quiet <= '0;
    else if (quiet != 7'h7f) quiet <= quiet + 1'b1;
  end

  wire idle = !m_exp_tvalid && mg_sweeper.em_win_level == '0 && mg_sweeper.em_due_level == '0 &&
    mg_sweeper.st_co_valid == '0;
  wire tick_edge = past_valid && mg_sweeper.te_now_tick == last_now + 1'b1 &&
    mg_sweeper.te_cur == last_now;
  // Edges met while an earlier cascade still runs are skipped, as in the
  // simulation checker
  logic cascade_idle_before;

  always_ff @(posedge clk) cascade_idle_before <= mg_sweeper.u_tick_engine.te_casc_idle;

  wire measure_start = tick_edge && mg_sweeper.rg_enable && lists_live && idle &&
    slot_count != '0 && m_exp_tready && quiet > EVENT_LATENCY && cascade_idle_before;
  // At the real rate now_tick holds for far longer than the bound, so a
  // second move of it, forward or back, ends the measurement like an event
  wire measure_stop = m_exp_tvalid || !m_exp_tready || s_evt_tvalid || !lists_live ||
    !mg_sweeper.rg_enable || (past_valid && mg_sweeper.te_now_tick != last_now);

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

  // Requests sent and not yet answered, for the covers
  logic [NODE_COUNT-1:0] sent;
  logic [GEN_W-1:0] sent_gen[0:NODE_COUNT-1];

  wire req_handshake = m_exp_tvalid && m_exp_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sent <= '0;
    else begin
      if (s_rsp_tvalid) sent[rsp_node] <= 1'b0;
      if (req_handshake) sent[req_node] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (req_handshake) sent_gen[req_node] <= req_gen;
  end

  wire [NODE_AW-1:0] kill_node = mg_sweeper.le_kill_node;
  wire [GEN_W-1:0] kill_gen = mg_sweeper.le_kill_gen;
  wire kill_cancel = mg_sweeper.le_kill_valid && !mg_sweeper.le_kill_amend;
  wire kill_committed = (m_exp_tvalid && req_node == kill_node && req_gen == kill_gen) ||
    (sent[kill_node] && sent_gen[kill_node] == kill_gen);

  wire checked = past_valid && rst_n;

  a_time_order :
  assert property (@(posedge clk) !checked || !(req_new && req_time) || time_in_order);
  a_session_order :
  assert property (@(posedge clk) !checked || !(req_new && req_pool) || pool_in_order);
  a_no_stale_generation :
  assert property (@(posedge clk)
    !checked || !(req_new && lists_live) || req_rests || req_after_accept);
  a_first_request :
  assert property (@(posedge clk)
    !checked || !(measuring && !measure_stop) || waited < FIRST_REQUEST_CYCLES);

  c_time_one_slot :
  cover property (@(posedge clk)
    checked && req_new && req_time && time_seen && req_key == time_tick);
  c_time_two_ticks :
  cover property (@(posedge clk)
    checked && req_new && req_time && time_seen && req_key != time_tick);
  c_session :
  cover property (@(posedge clk) checked && req_new && req_pool);
  c_session_second :
  cover property (@(posedge clk) checked && req_new && req_pool && pool_seen[req_pool_index]);
  c_cancel_committed :
  cover property (@(posedge clk) checked && kill_cancel && kill_committed);
  c_first_request_start :
  cover property (@(posedge clk) checked && measure_start);

endmodule

bind mg_sweeper mg_sweeper_formal #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_sweeper_formal (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_evt_tvalid(s_evt_tvalid),
    .s_evt_tready(s_evt_tready),
    .s_evt_tdata (s_evt_tdata),
    .s_evt_tlast (s_evt_tlast),
    .m_exp_tvalid(m_exp_tvalid),
    .m_exp_tready(m_exp_tready),
    .m_exp_tdata (m_exp_tdata),
    .s_rsp_tvalid(s_rsp_tvalid),
    .s_rsp_tdata (s_rsp_tdata),
    .apb_psel    (apb_psel),
    .apb_penable (apb_penable),
    .apb_pwrite  (apb_pwrite),
    .apb_paddr   (apb_paddr),
    .apb_pwdata  (apb_pwdata),
    .apb_pready  (apb_pready)
);
