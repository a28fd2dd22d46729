// Event ingress. Beats are taken into flops, framed into events and
// numbered, and each event or framing error is captured with the static
// checks of its first beat and the time state for its conversion.
module mg_fe_ingress (
    clk,
    rst_n,
    s_evt_tvalid,
    s_evt_tready,
    s_evt_tdata,
    s_evt_tlast,
    au_init_done,
    te_now_tick,
    te_edge_ns,
    fe_entry_new,
    fe_arrived,
    fe_valid_s0,
    fe_checks_s0,
    fe_beat0_s0,
    fe_index_s0,
    fe_own_last_s0,
    fe_arrived_s0,
    fe_expiry_s0,
    fe_now_s0,
    fe_edge_s0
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
  parameter SETTLE_W = 8;

  // Each unit uses only part of the shared constants.
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BEAT0_W = OPC_W + CLASS_W + HANDLE_W + GEN_W + SESS_W + DATE_W;
  localparam [31:0] HANDLE_LIMIT = 1 << NODE_AW;

  // Framing states
  localparam [1:0] FRAME_BEAT0 = 2'd0;
  localparam [1:0] FRAME_BEAT1 = 2'd1;
  localparam [1:0] FRAME_DISCARD = 2'd2;

  input clk;
  input rst_n;

  // book event stream
  input s_evt_tvalid;
  output s_evt_tready;
  input [EVT_W-1:0] s_evt_tdata;
  input s_evt_tlast;

  input au_init_done;
  input [TICK_W-1:0] te_now_tick;
  input [TIME_W-1:0] te_edge_ns;

  // framed entries and the count of TLAST beats
  output fe_entry_new;
  output [SETTLE_W-1:0] fe_arrived;

  // s0 capture
  // The checks are {class, handle, opcode, framing}, framing lowest, and
  // beat 0 keeps its fields in entry order, opcode lowest.
  output fe_valid_s0;
  output [3:0] fe_checks_s0;
  output [BEAT0_W-1:0] fe_beat0_s0;
  output [31:0] fe_index_s0;
  output fe_own_last_s0;
  output [SETTLE_W-1:0] fe_arrived_s0;
  output [TIME_W-1:0] fe_expiry_s0;
  output [TICK_W-1:0] fe_now_s0;
  output [TIME_W-1:0] fe_edge_s0;

  // Input register
  // Every beat goes into flops before framing looks at it, because the
  // stream ports carry a large external delay.
  reg fe_ready_q;
  reg fe_in_valid_q;
  reg fe_in_last_q;
  reg [EVT_W-1:0] fe_in_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ready_q <= 1'b0;
      fe_in_valid_q <= 1'b0;
    end else begin
      fe_ready_q <= fe_ready_q | au_init_done;
      fe_in_valid_q <= s_evt_tvalid & fe_ready_q;
    end
  end

  always @(posedge clk) begin
    if (s_evt_tvalid) begin
      fe_in_last_q <= s_evt_tlast;
      fe_in_data_q <= s_evt_tdata;
    end
  end

  // Framing
  reg [1:0] fe_frame_state;
  reg [BEAT0_W-1:0] fe_beat0_q;
  reg [31:0] fe_index_q;
  reg [SETTLE_W-1:0] fe_arrived_q;

  wire fe_beat = fe_in_valid_q;
  wire fe_at_beat0 = fe_frame_state == FRAME_BEAT0;
  wire fe_at_beat1 = fe_frame_state == FRAME_BEAT1;
  wire fe_entry_new = fe_beat & (fe_at_beat0 & fe_in_last_q | fe_at_beat1);
  wire fe_arrival = fe_beat & fe_in_last_q;
  // Valid only with fe_entry_new, where it marks a lone beat 0 or a beat 1
  // without TLAST.
  wire fe_framing = fe_at_beat0 | ~fe_in_last_q;
  wire [BEAT0_W-1:0] fe_beat0_fields = {
    fe_in_data_q[B0_DATE_LSB+:DATE_W],
    fe_in_data_q[B0_SESS_LSB+:SESS_W],
    fe_in_data_q[B0_GEN_LSB+:GEN_W],
    fe_in_data_q[B0_HANDLE_LSB+:HANDLE_W],
    fe_in_data_q[B0_CLASS_LSB+:CLASS_W],
    fe_in_data_q[B0_OPC_LSB+:OPC_W]
  };
  wire [BEAT0_W-1:0] fe_beat0 = fe_at_beat0 ? fe_beat0_fields : fe_beat0_q;
  wire [OPC_W-1:0] fe_beat0_opcode = fe_beat0[0+:OPC_W];
  wire [CLASS_W-1:0] fe_beat0_class = fe_beat0[OPC_W+:CLASS_W];
  wire [HANDLE_W-1:0] fe_beat0_handle = fe_beat0[OPC_W+CLASS_W+:HANDLE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_frame_state <= FRAME_BEAT0;
      fe_index_q <= 32'd0;
      fe_arrived_q <= {SETTLE_W{1'b0}};
    end else begin
      if (fe_arrival) begin
        fe_arrived_q <= fe_arrived_q + 1'b1;
      end
      if (fe_entry_new) begin
        fe_index_q <= fe_index_q + 32'd1;
      end
      if (fe_beat) begin
        case (fe_frame_state)
          FRAME_BEAT0: fe_frame_state <= fe_in_last_q ? FRAME_BEAT0 : FRAME_BEAT1;
          FRAME_BEAT1: fe_frame_state <= fe_in_last_q ? FRAME_BEAT0 : FRAME_DISCARD;
          default: fe_frame_state <= fe_in_last_q ? FRAME_BEAT0 : FRAME_DISCARD;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (fe_beat & fe_at_beat0) begin
      fe_beat0_q <= fe_beat0_fields;
    end
  end

  // s0: event capture and static checks
  reg fe_valid_s0;
  reg [3:0] fe_checks_s0;
  reg [BEAT0_W-1:0] fe_beat0_s0;
  reg [31:0] fe_index_s0;
  reg fe_own_last_s0;
  reg [SETTLE_W-1:0] fe_arrived_s0;
  reg [TIME_W-1:0] fe_expiry_s0;
  reg [TICK_W-1:0] fe_now_s0;
  reg [TIME_W-1:0] fe_edge_s0;

  wire fe_opcode_bad = fe_beat0_opcode == 4'd0 || fe_beat0_opcode > OPC_SNAP_END;
  wire fe_handle_bad = {16'd0, fe_beat0_handle} >= HANDLE_LIMIT;
  wire fe_class_bad = fe_beat0_class == 2'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s0 <= 1'b0;
    end else begin
      fe_valid_s0 <= fe_entry_new;
    end
  end

  always @(posedge clk) begin
    if (fe_entry_new) begin
      fe_checks_s0 <= {fe_class_bad, fe_handle_bad, fe_opcode_bad, fe_framing};
      fe_beat0_s0 <= fe_beat0;
      fe_index_s0 <= fe_index_q;
      fe_own_last_s0 <= fe_in_last_q;
      fe_arrived_s0 <= fe_arrived_q;
      fe_expiry_s0 <= fe_in_data_q;
      fe_now_s0 <= te_now_tick;
      fe_edge_s0 <= te_edge_ns;
    end
  end

  assign s_evt_tready = fe_ready_q;
  assign fe_arrived   = fe_arrived_q;

endmodule
