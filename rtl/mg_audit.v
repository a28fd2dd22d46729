// Audit unit.
// After reset we hold the list engine and issue one CLEAR per grant, each
// writing a free node word and an empty list entry, until every node and every
// list has been written. When the pipeline has drained and now_tick has
// converged we report INIT_DONE and release the hold. A FAULT result from any operation holds the lists until
// software asks for a rebuild, which runs the same clear pass, waits for the
// snapshot and keeps ticks and drains deferred until SNAP_END.
module mg_audit (
    clk,
    rst_n,
    au_op_valid,
    au_op_code,
    au_op_node,
    au_op_list,
    le_au_grant,
    le_res_valid,
    le_res_src,
    le_res_status,
    le_idle,
    te_time_locked,
    rg_rebuild_req,
    rg_scrub_en,
    rg_scrub_interval,
    fe_snap_begin,
    fe_snap_end,
    au_init_done,
    au_hold,
    au_defer,
    au_fault,
    au_clearing,
    au_rebuild_ready,
    au_snapshot,
    au_recovering,
    au_fault_info,
    au_cnt_scrub_list,
    au_cnt_scrub_mismatch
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

  // Every unit includes the whole shared set and uses a part of it.
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // list engine
  output au_op_valid;
  output [LOP_W-1:0] au_op_code;
  output [NODE_AW-1:0] au_op_node;
  output [LIST_W-1:0] au_op_list;
  input le_au_grant;
  input le_res_valid;
  input [SRC_W-1:0] le_res_src;
  input [RES_W-1:0] le_res_status;
  input le_idle;
  input te_time_locked;

  // control
  // The scrubber is not built yet, so its controls are accepted and not read.
  input rg_rebuild_req;
  /* verilator lint_off UNUSEDSIGNAL */
  input rg_scrub_en;
  input [15:0] rg_scrub_interval;
  /* verilator lint_on UNUSEDSIGNAL */
  input fe_snap_begin;
  input fe_snap_end;

  // state
  output au_init_done;
  output au_hold;
  output au_defer;
  output au_fault;
  output au_clearing;
  output au_rebuild_ready;
  output au_snapshot;
  output au_recovering;
  output [31:0] au_fault_info;
  output au_cnt_scrub_list;
  output au_cnt_scrub_mismatch;

  // Sequencer states
  localparam AU_STATE_W = 4;
  localparam [AU_STATE_W-1:0] AU_INIT = 4'd0;
  localparam [AU_STATE_W-1:0] AU_DRAIN = 4'd1;
  localparam [AU_STATE_W-1:0] AU_RUN = 4'd2;
  localparam [AU_STATE_W-1:0] AU_FAULT = 4'd3;
  localparam [AU_STATE_W-1:0] AU_FLUSH = 4'd4;
  localparam [AU_STATE_W-1:0] AU_CLEAR = 4'd5;
  localparam [AU_STATE_W-1:0] AU_SETTLE = 4'd6;
  localparam [AU_STATE_W-1:0] AU_READY = 4'd7;
  localparam [AU_STATE_W-1:0] AU_SNAP = 4'd8;

  // FAULT_INFO fields
  // Bits 7:0 hold the cause and bits 9:8 the requestor (SRC_FE to SRC_AU) of
  // the operation that failed. Every other bit reads 0.
  localparam FAULT_CAUSE_LSB = 0;
  localparam FAULT_CAUSE_W = 8;
  localparam FAULT_SRC_LSB = 8;
  localparam [FAULT_CAUSE_W-1:0] FAULT_CAUSE_UNCORRECTABLE = 8'd1;

  // Clear pass bounds
  // The pass runs for the larger of the node and list counts. The shorter
  // counter wraps and writes its words again, which is harmless.
  localparam NODES_LEAD = NODE_COUNT >= LIST_COUNT;
  localparam [NODE_AW-1:0] NODE_LAST = NODE_COUNT - 1;
  localparam [LIST_W-1:0] LIST_LAST = LIST_COUNT - 1;

  reg [AU_STATE_W-1:0] au_state;
  reg au_op_valid;
  reg [LOP_W-1:0] au_op_code;
  reg [NODE_AW-1:0] au_op_node;
  reg [LIST_W-1:0] au_op_list;
  reg au_init_done;
  reg au_hold;
  reg au_defer;
  reg au_fault;
  reg au_clear_pass;
  reg au_rebuild_ready;
  reg au_snapshot;
  reg au_recovering;
  reg [31:0] au_fault_info;

  // Clear pass progress
  wire au_issue = au_op_valid & le_au_grant;
  wire au_node_last = au_op_node == NODE_LAST;
  wire au_list_last = au_op_list == LIST_LAST;
  wire au_pass_last = NODES_LEAD ? au_node_last : au_list_last;

  // Fault detection
  // Operations issued before a rebuild have left the pipeline by the time the
  // clear pass starts, so a fault result in CLEAR, READY or SNAP is a new one.
  wire au_fault_hit = le_res_valid & (le_res_status == RES_FAULT);
  wire au_watching = au_state == AU_RUN || au_state == AU_CLEAR || au_state == AU_SETTLE ||
    au_state == AU_READY || au_state == AU_SNAP;

  // CLEARING shows in the cycle of the request, so a STATUS read right
  // behind the CTRL write, whose data is taken in its setup phase, sees it.
  wire au_rebuild_start = (au_state == AU_FAULT) & rg_rebuild_req;

  assign au_clearing = au_clear_pass | au_rebuild_start;

  // Sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      au_state <= AU_INIT;
      au_op_valid <= 1'b1;
      au_op_code <= LOP_CLEAR;
      au_op_node <= {NODE_AW{1'b0}};
      au_op_list <= {LIST_W{1'b0}};
      au_init_done <= 1'b0;
      au_hold <= 1'b1;
      au_defer <= 1'b0;
      au_fault <= 1'b0;
      au_clear_pass <= 1'b0;
      au_rebuild_ready <= 1'b0;
      au_snapshot <= 1'b0;
      au_recovering <= 1'b0;
      au_fault_info <= 32'd0;
    end else if (au_watching && au_fault_hit) begin
      au_op_valid <= 1'b0;
      au_op_code <= LOP_NOP;
      au_fault <= 1'b1;
      au_hold <= 1'b1;
      au_defer <= 1'b1;
      au_recovering <= 1'b1;
      au_clear_pass <= 1'b0;
      au_rebuild_ready <= 1'b0;
      au_snapshot <= 1'b0;
      au_fault_info[FAULT_CAUSE_LSB+:FAULT_CAUSE_W] <= FAULT_CAUSE_UNCORRECTABLE;
      au_fault_info[FAULT_SRC_LSB+:SRC_W] <= le_res_src;
      au_state <= AU_FAULT;
    end else begin
      case (au_state)
        AU_INIT, AU_CLEAR: begin
          if (au_issue) begin
            au_op_node <= au_op_node + 1'b1;
            au_op_list <= au_list_last ? {LIST_W{1'b0}} : au_op_list + 1'b1;
            if (au_pass_last) begin
              au_op_valid <= 1'b0;
              au_op_code <= LOP_NOP;
              au_state <= (au_state == AU_INIT) ? AU_DRAIN : AU_SETTLE;
            end
          end
        end

        AU_DRAIN: begin
          if (le_idle && te_time_locked) begin
            au_init_done <= 1'b1;
            au_hold <= 1'b0;
            au_state <= AU_RUN;
          end
        end

        AU_FAULT: begin
          if (au_rebuild_start) begin
            au_clear_pass <= 1'b1;
            au_state <= AU_FLUSH;
          end
        end

        AU_FLUSH: begin
          if (le_idle) begin
            au_op_valid <= 1'b1;
            au_op_code <= LOP_CLEAR;
            au_op_node <= {NODE_AW{1'b0}};
            au_op_list <= {LIST_W{1'b0}};
            au_state <= AU_CLEAR;
          end
        end

        AU_SETTLE: begin
          if (le_idle) begin
            au_clear_pass <= 1'b0;
            au_rebuild_ready <= 1'b1;
            au_state <= AU_READY;
          end
        end

        AU_READY: begin
          if (fe_snap_begin) begin
            au_rebuild_ready <= 1'b0;
            au_snapshot <= 1'b1;
            au_hold <= 1'b0;
            au_state <= AU_SNAP;
          end
        end

        AU_SNAP: begin
          if (fe_snap_end) begin
            au_snapshot <= 1'b0;
            au_fault <= 1'b0;
            au_recovering <= 1'b0;
            au_defer <= 1'b0;
            au_state <= AU_RUN;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // Scrubber outputs
  assign au_cnt_scrub_list = 1'b0;
  assign au_cnt_scrub_mismatch = 1'b0;

endmodule
