// Request window against a tag tracker, the simulation side of dv/formal

// Assertions are disabled through rst_n, which the design uses as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module mg_window_order_checker #(
    parameter NODE_AW  = 16,
    parameter WIN_BITS = 5
) (
    input logic clk,
    input logic rst_n,
    input logic m_exp_tvalid,
    input logic m_exp_tready,
    input logic [63:0] m_exp_tdata,
    input logic s_rsp_tvalid,
    input logic s_rsp_tready,
    input logic [31:0] s_rsp_tdata,
    input logic s_evt_tvalid,
    input logic s_evt_tready,
    input logic s_evt_tlast,
    input logic fe_evt_settled,
    input logic fe_snap_begin,
    input logic [WIN_BITS:0] em_win_level,
    input logic [WIN_BITS:0] em_win_held_count,
    input logic em_win_accept,
    input logic em_win_stale,
    input logic em_win_protocol,
    input logic [4:0] em_send_count,
    input logic em_rsp_valid,
    input logic [31:0] em_rsp_data,
    input logic em_out_full,
    input logic [(1<<WIN_BITS)-1:0] win_open,
    input logic [(1<<WIN_BITS)-1:0] win_held,
    input logic [NODE_AW-1:0] win_node[1<<WIN_BITS],
    input logic [7:0] win_gen[1<<WIN_BITS],
    input logic [(1<<WIN_BITS)-1:0] win_unlink,
    input logic [4:1] flight_valid,
    input logic [NODE_AW-1:0] flight_node[1:3],
    input logic [7:0] flight_gen[1:3],
    input logic [8+NODE_AW-1:0] le_em_order_s4,
    input logic em_win_gone_hit
);
  localparam TAG_W = 5;
  localparam TAGS = 1 << TAG_W;
  localparam WINDOW = 1 << WIN_BITS;
  localparam EVT_W = 8;

  logic past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  wire handshake = m_exp_tvalid && m_exp_tready;
  wire [TAG_W-1:0] req_tag = m_exp_tdata[4:0];
  wire [15:0] req_handle = m_exp_tdata[23:8];
  wire [7:0] req_gen = m_exp_tdata[31:24];

  logic [TAG_W-1:0] sent;
  logic [TAGS-1:0] open;
  logic [TAGS-1:0] held;
  logic [15:0] open_handle[TAGS];
  logic [7:0] open_gen[TAGS];
  logic rsp_valid;
  logic [31:0] rsp_data;

  // Events whose last beat came up to the reply handshake, and settles
  logic evt_arrived;
  logic [EVT_W-1:0] evt_count;
  logic [EVT_W-1:0] settle_count;
  wire [EVT_W-1:0] evt_target = evt_count + EVT_W'(evt_arrived);

  // Held stale-rejects in reply order
  logic [TAG_W-1:0] held_tag[WINDOW];
  logic [EVT_W-1:0] held_target[WINDOW];
  logic [WIN_BITS:0] held_count;

  // The results the properties read over the tag and held records are
  // public, so that the simulator samples them and not a copy of every array
  // behind them.
  wire [EVT_W-1:0] release_past = settle_count - held_target[0];
  // The window decides a release a cycle ahead, so a reply held in the last
  // cycle cannot be released in this one.
  logic rsp_hold_q;
  wire [WIN_BITS:0] held_ready = held_count - (WIN_BITS + 1)'(rsp_hold_q);
  wire release_now /* verilator public_flat_rd */ = held_ready != 0 && !release_past[EVT_W-1];
  wire [TAG_W-1:0] release_tag = held_tag[0];

  wire [TAG_W-1:0] rsp_tag = rsp_data[4:0];
  wire rsp_accept = rsp_data[5];
  wire rsp_match /* verilator public_flat_rd */ = rsp_valid && open[rsp_tag] && !held[rsp_tag] &&
    open_handle[rsp_tag] == rsp_data[23:8] && open_gen[rsp_tag] == rsp_data[31:24];
  wire rsp_settled = held_count == 0 && evt_target == settle_count;
  wire rsp_close = rsp_match && (rsp_accept || rsp_settled);
  wire rsp_hold = rsp_match && !rsp_accept && !rsp_settled && !fe_snap_begin;
  wire [WIN_BITS:0] held_kept = held_count - (WIN_BITS + 1)'(release_now);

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
      held_count <= held_kept + (WIN_BITS + 1)'(rsp_hold);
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
      if (rsp_hold && i == int'(held_kept)) begin
        held_tag[i] <= rsp_tag;
        held_target[i] <= evt_target;
      end else if (release_now && i < WINDOW - 1) begin
        held_tag[i] <= held_tag[i+1];
        held_target[i] <= held_target[i+1];
      end
    end
  end

  logic [TAG_W:0] open_count;
  logic open_dup /* verilator public_flat_rd */;
  logic tags_tied /* verilator public_flat_rd */;
  logic tags_recent;
  logic [WINDOW-1:0] slot_taken;

  always_comb begin
    open_count = '0;
    open_dup = 1'b0;
    tags_tied = 1'b1;
    tags_recent = 1'b1;
    slot_taken = '0;
    for (int t = 0; t < TAGS; t++) begin
      open_count = open_count + (TAG_W + 1)'(open[t]);
      if (open[t] && open_handle[t] == req_handle && open_gen[t] == req_gen) open_dup = 1'b1;
      if (open[t] && int'(TAG_W'(sent - TAG_W'(t) - 1'b1)) >= WINDOW) tags_recent = 1'b0;
      if (open[t]) begin
        if (!win_open[t%WINDOW] || held[t] != win_held[t%WINDOW] ||
            open_handle[t] != 16'(win_node[t%WINDOW]) ||
            open_gen[t] != win_gen[t%WINDOW] || slot_taken[t%WINDOW])
          tags_tied = 1'b0;
        slot_taken[t%WINDOW] = 1'b1;
      end
    end
    if (slot_taken != win_open) tags_tied = 1'b0;
  end

  // Gone check of a POP as S5 would make it
  logic [8+NODE_AW-1:0] order_s5;
  logic [NODE_AW-1:0] flight_node_4;
  logic [7:0] flight_gen_4;
  logic gone_hit_s5 /* verilator public_flat_rd */;

  always_ff @(posedge clk) begin
    order_s5 <= le_em_order_s4;
    flight_node_4 <= flight_node[3];
    flight_gen_4 <= flight_gen[3];
  end

  always_comb begin
    gone_hit_s5 = 1'b0;
    for (int i = 0; i < WINDOW; i++) begin
      if (win_unlink[i] && {win_gen[i], win_node[i]} == order_s5) gone_hit_s5 = 1'b1;
    end
    for (int f = 1; f <= 3; f++) begin
      if (flight_valid[f] && {flight_gen[f], flight_node[f]} == order_s5) gone_hit_s5 = 1'b1;
    end
    if (flight_valid[4] && {flight_gen_4, flight_node_4} == order_s5) gone_hit_s5 = 1'b1;
  end

  win_exp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid && $past(m_exp_tvalid && !m_exp_tready) |-> m_exp_tvalid && $stable(m_exp_tdata));
  win_tag_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) handshake |-> req_tag == sent);
  win_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) m_exp_tvalid |-> !open[req_tag]);
  win_order_free :
  assert property (@(posedge clk) disable iff (!rst_n) m_exp_tvalid |-> !open_dup);
  win_reply_accept :
  assert property (@(posedge clk) disable iff (!rst_n) em_win_accept == (rsp_match && rsp_accept));
  win_reply_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
    em_win_stale == ((rsp_match && !rsp_accept && rsp_settled) || release_now));
  win_held_tied :
  assert property (@(posedge clk) disable iff (!rst_n) em_win_held_count == held_count);
  win_reply_protocol :
  assert property (@(posedge clk) disable iff (!rst_n) em_win_protocol |-> !rsp_match);
  win_in_flight_tied :
  assert property (@(posedge clk) disable iff (!rst_n) (TAG_W + 1)'(em_win_level) == open_count);
  win_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(open_count) <= WINDOW);
  win_send_count_tied :
  assert property (@(posedge clk) disable iff (!rst_n) em_send_count == sent);
  win_reply_tied :
  assert property (@(posedge clk) disable iff (!rst_n)
    em_rsp_valid == rsp_valid && (!rsp_valid || em_rsp_data == rsp_data));
  win_tags_tied :
  assert property (@(posedge clk) disable iff (!rst_n) tags_tied);
  win_tags_recent :
  assert property (@(posedge clk) disable iff (!rst_n) tags_recent);
  win_valid_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) m_exp_tvalid |-> !win_open[req_tag%WINDOW]);
  win_valid_full :
  assert property (@(posedge clk) disable iff (!rst_n) m_exp_tvalid |-> em_out_full);
  win_gone_hit :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> em_win_gone_hit == gone_hit_s5);

endmodule

bind mg_emitter mg_window_order_checker #(
    .NODE_AW (NODE_AW),
    .WIN_BITS(WIN_BITS)
) u_window_order_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_exp_tvalid     (m_exp_tvalid),
    .m_exp_tready     (m_exp_tready),
    .m_exp_tdata      (m_exp_tdata),
    .s_rsp_tvalid     (s_rsp_tvalid),
    .s_rsp_tready     (s_rsp_tready),
    .s_rsp_tdata      (s_rsp_tdata),
    .s_evt_tvalid     (s_evt_tvalid),
    .s_evt_tready     (s_evt_tready),
    .s_evt_tlast      (s_evt_tlast),
    .fe_evt_settled   (fe_evt_settled),
    .fe_snap_begin    (fe_snap_begin),
    .em_win_level     (em_win_level),
    .em_win_held_count(em_win_held_count),
    .em_win_accept    (em_win_accept),
    .em_win_stale     (em_win_stale),
    .em_win_protocol  (em_win_protocol),
    .em_send_count    (em_send_count),
    .em_rsp_valid     (em_rsp_valid),
    .em_rsp_data      (em_rsp_data),
    .em_out_full      (em_out_full),
    .win_open         (u_window.em_win_open),
    .win_held         (u_window.em_win_held),
    .win_node         (u_window.em_win_node),
    .win_gen          (u_window.em_win_gen),
    .win_unlink       (u_window.em_win_unlink),
    .flight_valid     (u_window.em_flight_valid),
    .flight_node      (u_window.em_flight_node),
    .flight_gen       (u_window.em_flight_gen),
    .le_em_order_s4   (le_em_order_s4),
    .em_win_gone_hit  (em_win_gone_hit)
);
