// Formal checker for the request window, bound into mg_emitter
module mg_window_formal #(
    parameter NODE_AW   = 16,
    parameter L0_BITS   = 8,
    parameter L1_BITS   = 6,
    parameter L2_BITS   = 6,
    parameter L3_BITS   = 6,
    parameter POOL_BITS = 6,
    parameter SESS_BITS = 3,
    parameter DATE_BITS = 5,
    parameter WIN_BITS  = 5
) (
    clk,
    rst_n,
    m_exp_tvalid,
    m_exp_tready,
    m_exp_tdata,
    s_rsp_tvalid,
    s_rsp_tready,
    s_rsp_tdata,
    s_evt_tvalid,
    s_evt_tready,
    s_evt_tlast,
    fe_evt_settled,
    fe_snap_begin,
    em_win_level,
    le_em_order_s4
);
  `include "mg_defs.vh"

  localparam TAGS = 1 << TAG_W;

  input logic clk;
  input logic rst_n;
  input logic m_exp_tvalid;
  input logic m_exp_tready;
  input logic [REQ_W-1:0] m_exp_tdata;
  input logic s_rsp_tvalid;
  input logic s_rsp_tready;
  input logic [RSP_W-1:0] s_rsp_tdata;
  input logic s_evt_tvalid;
  input logic s_evt_tready;
  input logic s_evt_tlast;
  input logic fe_evt_settled;
  input logic fe_snap_begin;
  input logic [WIN_BITS:0] em_win_level;
  input logic [GEN_W+NODE_AW-1:0] le_em_order_s4;

  logic past_valid = 1'b0;

  always_ff @(posedge clk) past_valid <= 1'b1;

  always_comb if (!past_valid) assume (!rst_n);

  // Outstanding tags as seen at the ports. The reply is registered before it
  // is matched, as in the emitter.
  wire handshake = m_exp_tvalid && m_exp_tready;
  wire [TAG_W-1:0] req_tag = m_exp_tdata[REQ_TAG_LSB+:TAG_W];
  wire [HANDLE_W-1:0] req_handle = m_exp_tdata[REQ_HANDLE_LSB+:HANDLE_W];
  wire [GEN_W-1:0] req_gen = m_exp_tdata[REQ_GEN_LSB+:GEN_W];

  logic [TAG_W-1:0] sent;
  logic [TAGS-1:0] open;
  logic [TAGS-1:0] held;
  logic [HANDLE_W-1:0] open_handle[0:TAGS-1];
  logic [GEN_W-1:0] open_gen[0:TAGS-1];
  logic rsp_valid;
  logic [RSP_W-1:0] rsp_data;

  // Events whose last beat came up to the reply handshake, and settles
  logic evt_arrived;
  logic [EVT_COUNT_W-1:0] evt_count;
  logic [EVT_COUNT_W-1:0] settle_count;
  wire [EVT_COUNT_W-1:0] evt_target = evt_count + evt_arrived;

  // Held stale-rejects in reply order, entry 0 the oldest
  logic [TAG_W-1:0] held_tag[0:WINDOW-1];
  logic [EVT_COUNT_W-1:0] held_target[0:WINDOW-1];
  logic [WIN_BITS:0] held_count;

  wire [TAG_W-1:0] release_tag = held_tag[0];
  wire [EVT_COUNT_W-1:0] release_target = held_target[0];
  wire [EVT_COUNT_W-1:0] release_past = settle_count - release_target;
  // The window decides a release a cycle ahead, so a reply held in the last
  // cycle cannot be released in this one.
  logic rsp_hold_q;
  wire [WIN_BITS:0] held_ready = held_count - rsp_hold_q;
  wire release_now = held_ready != 0 && !release_past[EVT_COUNT_W-1];

  wire [TAG_W-1:0] rsp_tag = rsp_data[RSP_TAG_LSB+:TAG_W];
  wire rsp_accept = rsp_data[RSP_ACCEPT_BIT];
  wire [HANDLE_W-1:0] rsp_handle = rsp_data[RSP_HANDLE_LSB+:HANDLE_W];
  wire [GEN_W-1:0] rsp_gen = rsp_data[RSP_GEN_LSB+:GEN_W];
  wire [HANDLE_W-1:0] rsp_open_handle = open_handle[rsp_tag];
  wire [GEN_W-1:0] rsp_open_gen = open_gen[rsp_tag];
  wire rsp_match = rsp_valid && open[rsp_tag] && !held[rsp_tag] &&
    rsp_open_handle == rsp_handle && rsp_open_gen == rsp_gen;
  wire rsp_settled = held_count == 0 && evt_target == settle_count;
  wire rsp_close = rsp_match && (rsp_accept || rsp_settled);
  wire rsp_hold = rsp_match && !rsp_accept && !rsp_settled && !fe_snap_begin;
  wire [WIN_BITS:0] held_kept = held_count - release_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent <= '0;
      open <= '0;
      held <= '0;
      rsp_valid <= 1'b0;
      evt_arrived <= 1'b0;
      evt_count <= '0;
      settle_count <= '0;
      held_count <= '0;
      rsp_hold_q <= 1'b0;
    end else begin
      rsp_valid <= s_rsp_tvalid && s_rsp_tready;
      rsp_hold_q <= rsp_hold;
      evt_arrived <= s_evt_tvalid && s_evt_tready && s_evt_tlast;
      evt_count <= evt_target;
      if (fe_evt_settled) settle_count <= settle_count + 1'b1;
      held_count <= held_kept + rsp_hold;
      if (rsp_close) open[rsp_tag] <= 1'b0;
      if (rsp_hold) held[rsp_tag] <= 1'b1;
      if (release_now) begin
        open[release_tag] <= 1'b0;
        held[release_tag] <= 1'b0;
      end
      if (fe_snap_begin) begin
        open <= '0;
        held <= '0;
        held_count <= '0;
      end
      if (handshake) begin
        sent <= sent + 1'b1;
        open[req_tag] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_rsp_tvalid && s_rsp_tready) rsp_data <= s_rsp_tdata;
    if (handshake) begin
      open_handle[req_tag] <= req_handle;
      open_gen[req_tag] <= req_gen;
    end
    for (int i = 0; i < WINDOW; i++) begin
      if (rsp_hold && i == held_kept) begin
        held_tag[i] <= rsp_tag;
        held_target[i] <= evt_target;
      end else if (release_now && i < WINDOW - 1) begin
        held_tag[i] <= held_tag[i+1];
        held_target[i] <= held_target[i+1];
      end
    end
  end

  // Tracker state against the window
  logic [TAG_W:0] open_count;
  logic open_dup;
  logic tags_tied;
  logic tags_recent;
  logic held_tied;
  logic [TAG_W:0] held_tags;

  always_comb begin
    held_tied = 1'b1;
    held_tags = '0;
    for (int t = 0; t < TAGS; t++) begin
      held_tags = held_tags + held[t];
      if (held[t] && !open[t]) held_tied = 1'b0;
      if (held[t] != (open[t] && mg_emitter.u_window.em_win_held[t%WINDOW])) held_tied = 1'b0;
    end
    for (int i = 0; i < WINDOW; i++) begin
      if (mg_emitter.u_window.em_win_held[i] && !mg_emitter.u_window.em_win_open[i])
        held_tied = 1'b0;
      if (i < held_count) begin
        if (!held[held_tag[i]]) held_tied = 1'b0;
        if (mg_emitter.u_window.em_held_slot[WIN_BITS'(mg_emitter.u_window.em_held_rd + i)] !=
            held_tag[i][WIN_BITS-1:0] ||
            mg_emitter.u_window.em_held_target[WIN_BITS'(mg_emitter.u_window.em_held_rd + i)] !=
            held_target[i])
          held_tied = 1'b0;
        for (int j = 0; j < WINDOW; j++) begin
          if (j < i && held_tag[j] == held_tag[i]) held_tied = 1'b0;
        end
      end
    end
  end

  always_comb begin
    open_count = '0;
    open_dup = 1'b0;
    tags_tied = 1'b1;
    tags_recent = 1'b1;
    for (int t = 0; t < TAGS; t++) begin
      open_count = open_count + open[t];
      if (open[t] && open_handle[t] == req_handle && open_gen[t] == req_gen) open_dup = 1'b1;
      if (open[t] && !(TAG_W'(sent - TAG_W'(t) - 1'b1) < WINDOW)) tags_recent = 1'b0;
      if (open[t] != (mg_emitter.u_window.em_win_open[t%WINDOW] &&
                      mg_emitter.u_window.g_tag_high.em_win_tag_high[t%WINDOW] == t / WINDOW))
        tags_tied = 1'b0;
      if (open[t] && (open_handle[t] != HANDLE_W'(mg_emitter.u_window.em_win_node[t%WINDOW]) ||
                      open_gen[t] != mg_emitter.u_window.em_win_gen[t%WINDOW]))
        tags_tied = 1'b0;
    end
  end

  // Gone check of a POP as S5 would make it
  // The window compares at S4 and registers the matches, so the reference
  // takes the S4 order a cycle late and the last flight stage from a copy
  // of the third.
  logic [GEN_W+NODE_AW-1:0] order_s5;
  logic [NODE_AW-1:0] flight_node_4;
  logic [GEN_W-1:0] flight_gen_4;
  logic gone_hit_s5;

  always_ff @(posedge clk) begin
    order_s5 <= le_em_order_s4;
    flight_node_4 <= mg_emitter.u_window.em_flight_node[3];
    flight_gen_4 <= mg_emitter.u_window.em_flight_gen[3];
  end

  always_comb begin
    gone_hit_s5 = 1'b0;
    for (int i = 0; i < WINDOW; i++) begin
      if (mg_emitter.u_window.em_win_unlink[i] &&
          {mg_emitter.u_window.em_win_gen[i], mg_emitter.u_window.em_win_node[i]} == order_s5)
        gone_hit_s5 = 1'b1;
    end
    for (int f = 1; f <= 3; f++) begin
      if (mg_emitter.u_window.em_flight_valid[f] &&
          {mg_emitter.u_window.em_flight_gen[f], mg_emitter.u_window.em_flight_node[f]} == order_s5)
        gone_hit_s5 = 1'b1;
    end
    if (mg_emitter.u_window.em_flight_valid[4] && {flight_gen_4, flight_node_4} == order_s5)
      gone_hit_s5 = 1'b1;
  end

  wire checked = past_valid && rst_n;

  // Request stream
  a_exp_held :
  assert property (@(posedge clk) !checked || !$past(m_exp_tvalid && !m_exp_tready) ||
    !$past(rst_n) || (m_exp_tvalid && m_exp_tdata == $past(m_exp_tdata)));

  // Tags
  a_tag_in_order :
  assert property (@(posedge clk) !checked || !handshake || req_tag == sent);
  a_tag_free :
  assert property (@(posedge clk) !checked || !m_exp_tvalid || !open[req_tag]);
  a_order_free :
  assert property (@(posedge clk) !checked || !m_exp_tvalid || !open_dup);

  // Replies
  a_reply_accept :
  assert property (@(posedge clk) !checked ||
    mg_emitter.em_win_accept == (rsp_match && rsp_accept));
  a_reply_stale :
  assert property (@(posedge clk) !checked ||
    mg_emitter.em_win_stale == ((rsp_match && !rsp_accept && rsp_settled) || release_now));
  a_reply_protocol :
  assert property (@(posedge clk) !checked || !(mg_emitter.em_win_protocol && rsp_match));
  a_in_flight_tied :
  assert property (@(posedge clk) !checked || em_win_level == open_count);
  a_window_bound :
  assert property (@(posedge clk) !checked || open_count <= WINDOW);
  a_gone_hit :
  assert property (@(posedge clk) !checked || mg_emitter.em_win_gone_hit == gone_hit_s5);

  // Hidden state held by both the window and the tracker
  a_send_count_tied :
  assert property (@(posedge clk) !checked || mg_emitter.em_send_count == sent);
  a_reply_tied :
  assert property (@(posedge clk) !checked || (mg_emitter.em_rsp_valid == rsp_valid &&
    (!rsp_valid || mg_emitter.em_rsp_data == rsp_data)));
  a_tags_tied :
  assert property (@(posedge clk) !checked || tags_tied);
  a_tags_recent :
  assert property (@(posedge clk) !checked || tags_recent);
  a_held_count :
  assert property (@(posedge clk) !checked ||
    (mg_emitter.u_window.em_win_held_count == held_count && held_tags == held_count));
  a_held_tied :
  assert property (@(posedge clk) !checked || held_tied);
  a_held_pointers :
  assert property (@(posedge clk) !checked || mg_emitter.u_window.em_held_wr ==
    WIN_BITS'(mg_emitter.u_window.em_held_rd + held_count));
  a_events_tied :
  assert property (@(posedge clk) !checked || (mg_emitter.em_evt_arrived == evt_arrived &&
    mg_emitter.u_window.em_evt_count == evt_count &&
    mg_emitter.u_window.em_settle_count == settle_count));
  a_release_tied :
  assert property (@(posedge clk) !checked || (mg_emitter.u_window.em_release == release_now &&
    mg_emitter.u_window.em_release_entry ==
    (release_now ? (WINDOW'(1) << release_tag[WIN_BITS-1:0]) : '0)));
  a_balance_tied :
  assert property (@(posedge clk) !checked ||
    mg_emitter.u_window.em_evt_balanced == (evt_target == settle_count));
  a_valid_slot_free :
  assert property (@(posedge clk) !checked || !m_exp_tvalid ||
    !mg_emitter.u_window.em_win_open[req_tag%WINDOW]);
  a_valid_full :
  assert property (@(posedge clk) !checked || !m_exp_tvalid || mg_emitter.em_out_full);

endmodule

bind mg_emitter mg_window_formal #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_window_formal (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_exp_tvalid  (m_exp_tvalid),
    .m_exp_tready  (m_exp_tready),
    .m_exp_tdata   (m_exp_tdata),
    .s_rsp_tvalid  (s_rsp_tvalid),
    .s_rsp_tready  (s_rsp_tready),
    .s_rsp_tdata   (s_rsp_tdata),
    .s_evt_tvalid  (s_evt_tvalid),
    .s_evt_tready  (s_evt_tready),
    .s_evt_tlast   (s_evt_tlast),
    .fe_evt_settled(fe_evt_settled),
    .fe_snap_begin (fe_snap_begin),
    .em_win_level  (em_win_level),
    .le_em_order_s4(le_em_order_s4)
);
