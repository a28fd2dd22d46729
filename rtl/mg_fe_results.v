// Results of the front end's issued operations, in issue order, with the
// event and stale counts and the buffer of error log entries. Rejects found
// at the op register and rejects returned as results meet in the buffer in
// event order.
module mg_fe_results (
    clk,
    rst_n,
    fe_granted,
    fe_op_pair,
    fe_op_reuse,
    fe_op_second,
    fe_head_fields,
    fe_head_arrived,
    fe_reject_take,
    fe_reject_code,
    fe_marker_done,
    le_res_valid,
    le_res_src,
    le_res_status,
    fe_pend_busy,
    fe_pend_arrived,
    fe_log_room,
    fe_log_valid,
    fe_log_entry,
    fe_cnt_event,
    fe_cnt_stale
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
  parameter FIELDS_W = 1;
  parameter SETTLE_W = 8;
  parameter INFLIGHT_DEPTH = 8;
  parameter LOG_DEPTH = 8;

  // Each unit uses only part of the shared constants.
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam INFLIGHT_AW = mg_clog2(INFLIGHT_DEPTH);
  localparam LOG_AW = mg_clog2(LOG_DEPTH);
  localparam [LOG_AW:0] LOG_ROOM_LIMIT = LOG_DEPTH - 2;
  localparam LOG_W = ERR_W + FIELDS_W;

  // Issued op kinds, for counting results. The LINK half of an amend and
  // of a reusing INSERT counts only when the first half has not.
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_PLAIN = 2'd0;
  localparam [KIND_W-1:0] KIND_AMEND_FIRST = 2'd1;
  localparam [KIND_W-1:0] KIND_SECOND = 2'd2;
  localparam [KIND_W-1:0] KIND_REUSE_FIRST = 2'd3;
  localparam PEND_W = KIND_W + SETTLE_W + FIELDS_W;

  input clk;
  input rst_n;

  // op register
  input fe_granted;
  input fe_op_pair;
  input fe_op_reuse;
  input fe_op_second;
  input [FIELDS_W-1:0] fe_head_fields;
  input [SETTLE_W-1:0] fe_head_arrived;
  input fe_reject_take;
  input [ERR_W-1:0] fe_reject_code;
  input fe_marker_done;

  // list engine results
  input le_res_valid;
  input [SRC_W-1:0] le_res_src;
  input [RES_W-1:0] le_res_status;

  // oldest pending op and log room
  output fe_pend_busy;
  output [SETTLE_W-1:0] fe_pend_arrived;
  output fe_log_room;

  // error log and counters
  output fe_log_valid;
  output [LOG_W-1:0] fe_log_entry;
  output fe_cnt_event;
  output fe_cnt_stale;

  reg [LOG_AW:0] fe_log_count;

  // Issued ops waiting for their results
  reg [PEND_W-1:0] fe_pend_mem[0:INFLIGHT_DEPTH-1];
  reg [INFLIGHT_AW-1:0] fe_pend_wr_ptr;
  reg [INFLIGHT_AW-1:0] fe_pend_rd_ptr;
  reg [INFLIGHT_AW:0] fe_pend_count;
  reg fe_first_ok_q;

  wire [KIND_W-1:0] fe_issue_kind = fe_op_reuse ? KIND_REUSE_FIRST : fe_op_pair ? KIND_AMEND_FIRST :
    fe_op_second ? KIND_SECOND : KIND_PLAIN;
  wire fe_res_mine = le_res_valid & le_res_src == SRC_FE;
  wire [PEND_W-1:0] fe_pend_head = fe_pend_mem[fe_pend_rd_ptr];
  wire [KIND_W-1:0] fe_res_kind = fe_pend_head[FIELDS_W+SETTLE_W+:KIND_W];
  // The UNLINK half of a reusing INSERT is not an event, and its result
  // counts only when it is a fault.
  wire fe_res_counts = fe_res_mine & (fe_res_kind == KIND_PLAIN ||
    fe_res_kind == KIND_AMEND_FIRST && le_res_status != RES_OK ||
    fe_res_kind == KIND_REUSE_FIRST && le_res_status == RES_FAULT ||
    fe_res_kind == KIND_SECOND && fe_first_ok_q);
  wire fe_res_event = fe_res_counts & le_res_status == RES_OK;
  wire fe_res_stale = fe_res_counts & le_res_status == RES_STALE;
  wire fe_res_reject = fe_res_counts & le_res_status != RES_OK & le_res_status != RES_STALE &
    le_res_status != RES_SKIP;
  wire [ERR_W-1:0] fe_res_code = le_res_status == RES_LIVE ? ERR_HANDLE_LIVE : ERR_RECOVERING;

  always @(posedge clk) begin
    if (fe_granted) begin
      fe_pend_mem[fe_pend_wr_ptr] <= {fe_issue_kind, fe_head_arrived, fe_head_fields};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_pend_wr_ptr <= {INFLIGHT_AW{1'b0}};
      fe_pend_rd_ptr <= {INFLIGHT_AW{1'b0}};
      fe_pend_count  <= {(INFLIGHT_AW + 1) {1'b0}};
      fe_first_ok_q  <= 1'b0;
    end else begin
      if (fe_granted) begin
        fe_pend_wr_ptr <= fe_pend_wr_ptr + 1'b1;
      end
      if (fe_res_mine) begin
        fe_pend_rd_ptr <= fe_pend_rd_ptr + 1'b1;
      end
      fe_pend_count <= fe_pend_count + {{INFLIGHT_AW{1'b0}}, fe_granted} -
        {{INFLIGHT_AW{1'b0}}, fe_res_mine};
      if (fe_res_mine & fe_res_kind == KIND_AMEND_FIRST) begin
        fe_first_ok_q <= le_res_status == RES_OK;
      end
      if (fe_res_mine & fe_res_kind == KIND_REUSE_FIRST) begin
        fe_first_ok_q <= le_res_status != RES_FAULT;
      end
    end
  end

  // Event and stale counts. A snapshot marker has no result, so its count
  // waits for a cycle without one.
  reg [1:0] fe_marker_count;
  reg fe_cnt_event_q;
  reg fe_cnt_stale_q;

  wire fe_marker_emit = fe_marker_count != 2'd0 & ~fe_res_event;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_marker_count <= 2'd0;
      fe_cnt_event_q  <= 1'b0;
      fe_cnt_stale_q  <= 1'b0;
    end else begin
      fe_marker_count <= fe_marker_count + {1'b0, fe_marker_done} - {1'b0, fe_marker_emit};
      fe_cnt_event_q  <= fe_res_event | fe_marker_emit;
      fe_cnt_stale_q  <= fe_res_stale;
    end
  end

  // Log buffer. A result reject belongs to an older event than a head
  // reject in the same cycle, so it is written first.
  // The rejects come late in the cycle from S5, so we register them and
  // write the buffer a cycle later. fe_log_count counts written entries for
  // the read side, and fe_log_booked also counts the registered ones for
  // the room check.
  reg [LOG_W-1:0] fe_log_mem[0:LOG_DEPTH-1];
  reg [LOG_AW-1:0] fe_log_wr_ptr;
  reg [LOG_AW-1:0] fe_log_rd_ptr;
  reg [LOG_AW:0] fe_log_booked;
  reg fe_log_valid_q;
  reg [LOG_W-1:0] fe_log_q;
  reg fe_log_res_q;
  reg fe_log_head_q;
  reg [LOG_W-1:0] fe_log_res_entry;
  reg [LOG_W-1:0] fe_log_head_entry;

  wire [LOG_W-1:0] fe_res_log = {fe_res_code, fe_pend_head[FIELDS_W-1:0]};
  wire [LOG_W-1:0] fe_head_log = {fe_reject_code, fe_head_fields};
  wire [LOG_AW-1:0] fe_log_wr_next = fe_log_wr_ptr + 1'b1;
  wire fe_log_pop = fe_log_count != {(LOG_AW + 1) {1'b0}};

  always @(posedge clk) begin
    fe_log_res_entry  <= fe_res_log;
    fe_log_head_entry <= fe_head_log;
    if (fe_log_res_q) begin
      fe_log_mem[fe_log_wr_ptr] <= fe_log_res_entry;
    end
    if (fe_log_head_q) begin
      fe_log_mem[fe_log_res_q?fe_log_wr_next : fe_log_wr_ptr] <= fe_log_head_entry;
    end
    if (fe_log_pop) begin
      fe_log_q <= fe_log_mem[fe_log_rd_ptr];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_log_res_q   <= 1'b0;
      fe_log_head_q  <= 1'b0;
      fe_log_wr_ptr  <= {LOG_AW{1'b0}};
      fe_log_rd_ptr  <= {LOG_AW{1'b0}};
      fe_log_count   <= {(LOG_AW + 1) {1'b0}};
      fe_log_booked  <= {(LOG_AW + 1) {1'b0}};
      fe_log_valid_q <= 1'b0;
    end else begin
      fe_log_res_q <= fe_res_reject;
      fe_log_head_q <= fe_reject_take;
      fe_log_wr_ptr <= fe_log_wr_ptr + {{(LOG_AW - 1) {1'b0}}, fe_log_res_q} +
        {{(LOG_AW - 1) {1'b0}}, fe_log_head_q};
      if (fe_log_pop) begin
        fe_log_rd_ptr <= fe_log_rd_ptr + 1'b1;
      end
      fe_log_count <= fe_log_count + {{LOG_AW{1'b0}}, fe_log_res_q} +
        {{LOG_AW{1'b0}}, fe_log_head_q} - {{LOG_AW{1'b0}}, fe_log_pop};
      fe_log_booked <= fe_log_booked + {{LOG_AW{1'b0}}, fe_res_reject} +
        {{LOG_AW{1'b0}}, fe_reject_take} - {{LOG_AW{1'b0}}, fe_log_pop};
      fe_log_valid_q <= fe_log_pop;
    end
  end

  assign fe_pend_busy = fe_pend_count != {(INFLIGHT_AW + 1) {1'b0}};
  assign fe_pend_arrived = fe_pend_head[FIELDS_W+:SETTLE_W];
  assign fe_log_room = fe_log_booked <= LOG_ROOM_LIMIT;
  assign fe_log_valid = fe_log_valid_q;
  assign fe_log_entry = fe_log_q;
  assign fe_cnt_event = fe_cnt_event_q;
  assign fe_cnt_stale = fe_cnt_stale_q;

endmodule
