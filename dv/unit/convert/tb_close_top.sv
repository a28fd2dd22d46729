// CLOSE placement behind the tick conversion, for the close unit test
module tb_close_top (
    clk,
    rst_n,
    in_valid,
    in_close_ns,
    in_now,
    in_bucket,
    in_class,
    cur,
    bucket_open,
    recovering,
    snapshot,
    out_valid,
    out_bucket,
    out_code,
    out_list,
    out_key,
    out_class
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

  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PAYLOAD_W = SESS_W + CLASS_W;

  input clk;
  input rst_n;
  input in_valid;
  input [TIME_W-1:0] in_close_ns;
  input [TICK_W-1:0] in_now;
  input [SESS_W-1:0] in_bucket;
  input [CLASS_W-1:0] in_class;
  input [TICK_W-1:0] cur;
  input [SESSIONS-1:0] bucket_open;
  input recovering;
  input snapshot;
  output out_valid;
  output [SESS_W-1:0] out_bucket;
  output [ERR_W-1:0] out_code;
  output [LIST_W-1:0] out_list;
  output [KEY_W-1:0] out_key;
  output [CLASS_W-1:0] out_class;

  wire [TICK_W-1:0] tick;
  wire far_pos;
  wire far_neg;
  wire [PAYLOAD_W-1:0] payload;

  mg_tick_convert #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS),
      .PAYLOAD_W(PAYLOAD_W)
  ) u_tick_convert (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_conv_valid_s0  (in_valid),
      .fe_conv_expiry_s0 (in_close_ns),
      .fe_conv_now_s0    (in_now),
      .fe_conv_edge_s0   (in_now * NS_PER_TICK),
      .fe_conv_payload_s0({in_class, in_bucket}),
      .fe_conv_valid     (out_valid),
      .fe_conv_tick      (tick),
      .fe_conv_far_pos   (far_pos),
      .fe_conv_far_neg   (far_neg),
      .fe_conv_payload   (payload)
  );

  // The marker decision is not part of this test.
  /* verilator lint_off UNUSEDSIGNAL */
  wire marker_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  mg_fe_place #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_place (
      .fe_framing        (1'b0),
      .fe_opcode_bad     (1'b0),
      .fe_handle_bad     (1'b0),
      .fe_class_bad      (1'b0),
      .fe_opcode         (OPC_CLOSE),
      .fe_class          (payload[SESS_W+:CLASS_W]),
      .fe_session        (payload[0+:SESS_W]),
      .fe_date           ({DATE_W{1'b0}}),
      .fe_tick           (tick),
      .fe_far_pos        (far_pos),
      .fe_far_neg        (far_neg),
      .fe_enabled        (1'b1),
      .au_recovering     (recovering),
      .au_rebuild_ready  (1'b0),
      .au_snapshot       (snapshot),
      .te_cur            (cur),
      .te_f0             (cur[TICK_W-1:PAGE_SHIFT]),
      .te_f1             (cur[TICK_W-1:SUPER_SHIFT]),
      .te_f2             (cur[TICK_W-1:HYPER_SHIFT]),
      .ss_open           (bucket_open),
      .ss_bucket_list    ({SESSIONS * LIST_W{1'b1}}),
      .ss_ring_list      ({DATES * LIST_W{1'b1}}),
      .ss_date           ({DATE_W{1'b0}}),
      .ss_pool_free      ({(POOL_BITS + 1) {1'b0}}),
      .ss_bucket_drained ({SESSIONS{1'b0}}),
      .ss_overdue_valid  (1'b0),
      .ss_overdue_list   ({LIST_W{1'b1}}),
      .ss_reopen_valid   ({SESSIONS{1'b0}}),
      .ss_reopen_age     ({SESSIONS * DATE_W{1'b0}}),
      .ss_prev_valid     ({SESSIONS{1'b0}}),
      .ss_prev_list      ({SESSIONS * LIST_W{1'b0}}),
      .ss_prev_dated     ({SESSIONS{1'b0}}),
      .ss_prev_age       ({SESSIONS * DATE_W{1'b0}}),
      .em_l0_queued      ({L0_SLOTS{1'b1}}),
      .fe_place_code     (out_code),
      .fe_place_list     (out_list),
      .fe_place_key      (out_key),
      .fe_place_class    (out_class),
      .fe_place_marker_ok(marker_ok)
  );

  assign out_bucket = payload[0+:SESS_W];

endmodule
