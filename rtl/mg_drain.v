// Drained-list sequencer and list operation register of the expiry emitter.
// We check out the list at the head of the due queue, POP its orders one
// every two cycles while prefetch credits last, and check it in once a
// restart finds it empty. The next operation is chosen from registers while
// the current one waits for its grant, so a grant or result reaches a
// register here through a select only, and the result of a CHECKOUT loads
// the first POP directly.
module mg_drain (
    clk,
    rst_n,
    le_em_grant,
    le_res_valid,
    le_res_src,
    le_res_code,
    le_res_status,
    le_res_head,
    le_res_count,
    au_hold,
    le_due_push,
    em_due_head,
    em_due_head_index,
    em_due_stored_head,
    em_due_level,
    ss_overdue_valid,
    ss_overdue_list,
    em_pf_used,
    em_out_full,
    em_unlink_valid,
    em_unlink_slot,
    em_unlink_node,
    em_unlink_gen,
    em_op_valid,
    em_op_code,
    em_op_node,
    em_op_gen,
    em_op_list,
    em_op_chain,
    em_op_first,
    em_op_slot,
    em_grant_unlink,
    em_due_pop,
    em_pf_overdue,
    em_res_pop,
    em_res_pop_ok,
    em_seq_active,
    em_seq_index,
    em_ret_valid,
    em_ret_index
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

  localparam PF_AW = mg_clog2(PREFETCH_DEPTH);
  localparam FLIGHT_W = 3;
  localparam CREDIT_W = PF_AW + 2;

  // The request register counts as one more prefetch credit. The queue cannot
  // overflow because its head always moves while that register is empty.
  localparam PF_CREDITS = PREFETCH_DEPTH + 1;

  // Drained-list sequencer states
  localparam SEQ_W = 2;
  localparam [SEQ_W-1:0] SEQ_IDLE = 2'd0;
  localparam [SEQ_W-1:0] SEQ_OPEN = 2'd1;
  localparam [SEQ_W-1:0] SEQ_DRAIN = 2'd2;
  localparam [SEQ_W-1:0] SEQ_CLOSE = 2'd3;

  input clk;
  input rst_n;

  // grant and results
  input le_em_grant;
  input le_res_valid;
  input [SRC_W-1:0] le_res_src;
  input [LOP_W-1:0] le_res_code;
  input [RES_W-1:0] le_res_status;
  input [NODE_AW-1:0] le_res_head;
  input [COUNT_W-1:0] le_res_count;
  input au_hold;

  // due queue head
  input le_due_push;
  input [LIST_W-1:0] em_due_head;
  input [DUE_AW-1:0] em_due_head_index;
  input [LIST_W-1:0] em_due_stored_head;
  input [DUE_AW:0] em_due_level;
  input ss_overdue_valid;
  input [LIST_W-1:0] ss_overdue_list;

  // prefetch credits
  input [PF_AW:0] em_pf_used;
  input em_out_full;

  // UNLINK after an accept of an amended request
  input em_unlink_valid;
  input [WIN_BITS-1:0] em_unlink_slot;
  input [NODE_AW-1:0] em_unlink_node;
  input [GEN_W-1:0] em_unlink_gen;

  // list operation
  output reg em_op_valid;
  output reg [LOP_W-1:0] em_op_code;
  output reg [NODE_AW-1:0] em_op_node;
  output reg [GEN_W-1:0] em_op_gen;
  output reg [LIST_W-1:0] em_op_list;
  output reg em_op_chain;
  output reg em_op_first;
  output reg [WIN_BITS-1:0] em_op_slot;
  output em_grant_unlink;

  // due queue pop and prefetch writes
  output em_due_pop;
  output reg em_pf_overdue;
  output em_res_pop;
  output em_res_pop_ok;

  // lists held here, for retirement
  output em_seq_active;
  output reg [DUE_AW-1:0] em_seq_index;
  output reg em_ret_valid;
  output reg [DUE_AW-1:0] em_ret_index;

  // Results for this unit
  // The status comes last in the list engine, so it only sets flags.
  wire em_res = le_res_valid && (le_res_src == SRC_EM);
  wire em_res_ok = (le_res_status == RES_OK);
  assign em_res_pop = em_res && (le_res_code == LOP_POP);
  assign em_res_pop_ok = em_res_pop && em_res_ok;
  wire em_res_pop_miss = em_res_pop && !em_res_ok;
  wire em_res_checkout = em_res && (le_res_code == LOP_CHECKOUT);
  wire em_res_checkin = em_res && (le_res_code == LOP_CHECKIN);
  wire em_res_fault = em_res && (le_res_status == RES_FAULT);

  // Operation register and grants
  wire em_op_free = !em_op_valid || le_em_grant;
  wire em_op_pop = em_op_valid && (em_op_code == LOP_POP);
  wire em_op_checkin = em_op_valid && (em_op_code == LOP_CHECKIN);
  wire em_op_unlink = em_op_valid && (em_op_code == LOP_UNLINK);
  wire em_grant_pop = le_em_grant && em_op_pop;
  wire em_grant_checkin = le_em_grant && em_op_checkin;
  assign em_grant_unlink = le_em_grant && em_op_unlink;

  // POPs granted and not yet answered
  reg [FLIGHT_W-1:0] em_pop_flight;
  wire [FLIGHT_W-1:0] em_flight_up = em_pop_flight + 1'b1;
  wire [FLIGHT_W-1:0] em_flight_down = em_pop_flight - 1'b1;
  wire em_flight_empty = (em_pop_flight == {FLIGHT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_pop_flight <= {FLIGHT_W{1'b0}};
    end else if (em_grant_pop && !em_res_pop) begin
      em_pop_flight <= em_flight_up;
    end else if (em_res_pop && !em_grant_pop) begin
      em_pop_flight <= em_flight_down;
    end
  end

  // Prefetch credits
  wire [CREDIT_W-1:0] em_reserved = {1'b0, em_pf_used} + {{(CREDIT_W - 1) {1'b0}}, em_out_full} +
    {{(CREDIT_W - FLIGHT_W) {1'b0}}, em_pop_flight} + {{(CREDIT_W - 1) {1'b0}}, em_op_pop};
  wire em_credit = (em_reserved < PF_CREDITS);

  // Drained-list sequencer
  // em_seq_left counts the POPs still to issue from the count of the last
  // restart. While em_seq_counted is set it still includes the restart POP,
  // which keeps the raw count off the subtractor.
  reg [SEQ_W-1:0] em_seq_state;
  reg [LIST_W-1:0] em_seq_list;
  reg [NODE_AW-1:0] em_seq_head;
  reg [COUNT_W-1:0] em_seq_count;
  reg [COUNT_W-1:0] em_seq_left;
  reg em_seq_counted;
  reg em_seq_wait;
  reg em_seq_first;
  reg em_stall;

  wire em_seq_idle = (em_seq_state == SEQ_IDLE);
  assign em_seq_active = !em_seq_idle;
  wire em_seq_open = (em_seq_state == SEQ_OPEN);
  wire em_seq_drain = (em_seq_state == SEQ_DRAIN);
  wire em_seq_close = (em_seq_state == SEQ_CLOSE);
  wire em_count_zero = (em_seq_count == {COUNT_W{1'b0}});
  wire em_left_zero = (em_seq_left == {COUNT_W{1'b0}});
  wire [COUNT_W-1:0] em_left_less = em_seq_left - 1'b1;

  // First POP, straight from the CHECKOUT result. Nothing else is loaded
  // while the CHECKOUT is open, so the operation register is free then. The
  // POP goes out before the count is looked at. On an empty list it only
  // returns a mismatch, and the restart that follows checks the list in.
  // A fault result is followed by the hold in the next cycle, which drops
  // whatever was loaded with it.
  wire em_checkout_done = em_seq_open && em_res_checkout;
  wire em_may_issue = !au_hold && !em_stall;
  wire em_first_pop = em_checkout_done && em_credit && !em_op_valid && em_may_issue;

  // Next operation, as if the current one were granted in this cycle
  // A restart waits until every POP is back, after the CHECKOUT, a mismatch
  // or when the expected count has been popped. A list is treated as closed
  // while its CHECKIN waits for the grant, so the next CHECKOUT can follow it.
  wire em_restart = em_seq_drain && !em_seq_counted && (em_seq_wait || em_left_zero) &&
    em_flight_empty && !em_op_pop;
  wire em_want_checkin = em_restart && em_count_zero;
  wire em_want_restart_pop = em_restart && !em_count_zero && em_credit;
  wire em_want_chain_pop = em_seq_drain && !em_seq_counted && !em_seq_wait && !em_left_zero &&
    !em_op_pop && em_credit;

  // The prefetch queue never holds orders of the overdue list and of an
  // ordinary list at once, so one flag gives the overdue bit of every entry.
  // A checkout that would change the flag waits until the queue is empty. The
  // overdue list only ever enters at the front, so a list pushed straight to
  // the head is never the overdue one.
  wire em_due_stored = (em_due_level != {(DUE_AW + 1) {1'b0}});
  wire em_pf_busy = (em_pf_used != {(PF_AW + 1) {1'b0}});
  wire em_head_overdue = ss_overdue_valid && em_due_stored &&
    (em_due_stored_head == ss_overdue_list);
  wire em_pf_mixed = em_pf_busy && (em_head_overdue != em_pf_overdue);
  wire em_can_checkout = (em_seq_idle || em_seq_close) && em_flight_empty;
  wire em_want_stored = em_can_checkout && em_due_stored && !em_pf_mixed;
  wire em_want_pushed = em_can_checkout && !em_due_stored && !(em_pf_busy && em_pf_overdue);
  wire em_want_unlink = em_unlink_valid && !em_op_unlink && !em_seq_open;

  wire em_next_checkin = em_want_checkin;
  wire em_next_restart_pop = !em_want_checkin && em_want_restart_pop;
  wire em_next_chain_pop = !em_want_checkin && !em_want_restart_pop && em_want_chain_pop;
  wire em_next_seq = em_want_checkin || em_want_restart_pop || em_want_chain_pop;
  wire em_next_stored = !em_next_seq && em_want_stored;
  wire em_next_pushed = !em_next_seq && em_want_pushed && le_due_push;
  wire em_next_checkout = em_next_stored || em_next_pushed;
  wire em_next_unlink = !em_next_seq && !em_next_checkout && em_want_unlink;

  // Loads, when the register is free
  wire em_load = em_op_free && em_may_issue;
  wire em_load_checkin = em_load && em_next_checkin;
  wire em_load_restart_pop = em_load && em_next_restart_pop;
  wire em_load_chain_pop = em_load && em_next_chain_pop;
  wire em_load_checkout = em_load && em_next_checkout;
  wire em_load_unlink = em_load && em_next_unlink;

  assign em_due_pop = em_load_checkout;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_pf_overdue <= 1'b0;
    end else if (em_load_checkout) begin
      em_pf_overdue <= em_head_overdue;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_op_valid <= 1'b0;
      em_op_code  <= LOP_NOP;
      em_op_node  <= {NODE_AW{1'b0}};
      em_op_gen   <= {GEN_W{1'b0}};
      em_op_list  <= {LIST_W{1'b0}};
      em_op_chain <= 1'b0;
      em_op_first <= 1'b0;
    end else if (au_hold) begin
      em_op_valid <= 1'b0;
    end else if (em_checkout_done) begin
      em_op_valid <= em_first_pop;
      em_op_code  <= LOP_POP;
      em_op_node  <= le_res_head;
      em_op_gen   <= {GEN_W{1'b0}};
      em_op_list  <= em_seq_list;
      em_op_chain <= 1'b0;
      em_op_first <= 1'b1;
    end else if (em_op_free) begin
      em_op_valid <= em_load_checkin || em_load_restart_pop || em_load_chain_pop ||
        em_load_checkout || em_load_unlink;
      em_op_node <= {NODE_AW{1'b0}};
      em_op_gen <= {GEN_W{1'b0}};
      em_op_list <= em_seq_list;
      em_op_chain <= 1'b0;
      em_op_first <= 1'b0;
      if (em_next_checkin) begin
        em_op_code <= LOP_CHECKIN;
      end else if (em_next_restart_pop) begin
        em_op_code  <= LOP_POP;
        em_op_node  <= em_seq_head;
        em_op_first <= em_seq_first;
      end else if (em_next_chain_pop) begin
        em_op_code  <= LOP_POP;
        em_op_chain <= 1'b1;
      end else if (em_next_checkout) begin
        em_op_code  <= LOP_CHECKOUT;
        em_op_list  <= em_due_head;
        em_op_first <= 1'b1;
      end else begin
        em_op_code <= LOP_UNLINK;
        em_op_node <= em_unlink_node;
        em_op_gen  <= em_unlink_gen;
        em_op_list <= {LIST_W{1'b0}};
      end
    end
  end

  // The slot matters only to a granted UNLINK, which loaded it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_op_slot <= {WIN_BITS{1'b0}};
    end else if (em_op_free) begin
      em_op_slot <= em_unlink_slot;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_seq_state <= SEQ_IDLE;
      em_seq_list <= {LIST_W{1'b0}};
      em_seq_index <= {DUE_AW{1'b0}};
      em_seq_head <= {NODE_AW{1'b0}};
      em_seq_count <= {COUNT_W{1'b0}};
      em_seq_left <= {COUNT_W{1'b0}};
      em_seq_counted <= 1'b0;
      em_seq_wait <= 1'b0;
      em_seq_first <= 1'b0;
      em_stall <= 1'b0;
    end else if (au_hold) begin
      em_seq_state <= SEQ_IDLE;
      em_seq_counted <= 1'b0;
      em_seq_wait <= 1'b0;
      em_seq_first <= 1'b0;
      em_stall <= 1'b0;
    end else begin
      // A fault result stops issuing until the hold takes over
      if (em_res_fault) begin
        em_stall <= 1'b1;
      end

      if (em_res_pop || em_checkout_done) begin
        em_seq_head  <= le_res_head;
        em_seq_count <= le_res_count;
      end
      if (em_res_pop_miss) begin
        em_seq_wait <= 1'b1;
      end

      if (em_seq_counted) begin
        em_seq_left <= em_left_zero ? em_seq_left : em_left_less;
        em_seq_counted <= 1'b0;
      end
      if (em_load_chain_pop) begin
        em_seq_left <= em_left_less;
      end
      if (em_load_restart_pop) begin
        em_seq_left <= em_seq_count;
        em_seq_counted <= 1'b1;
        em_seq_wait <= 1'b0;
        em_seq_first <= 1'b0;
      end
      if (em_checkout_done) begin
        em_seq_state <= SEQ_DRAIN;
        em_seq_left <= le_res_count;
        em_seq_counted <= em_first_pop;
        em_seq_wait <= !em_first_pop;
        em_seq_first <= !em_first_pop;
      end

      if (em_load_checkin) begin
        em_seq_state <= SEQ_CLOSE;
      end
      if (em_grant_checkin) begin
        em_seq_state <= SEQ_IDLE;
      end
      if (em_load_checkout) begin
        em_seq_state <= SEQ_OPEN;
        em_seq_list  <= em_due_head;
        em_seq_index <= em_due_head_index;
      end
    end
  end

  // CHECKIN in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_ret_valid <= 1'b0;
      em_ret_index <= {DUE_AW{1'b0}};
    end else begin
      if (em_res_checkin) begin
        em_ret_valid <= 1'b0;
      end
      if (em_grant_checkin) begin
        em_ret_valid <= 1'b1;
        em_ret_index <= em_seq_index;
      end
    end
  end

endmodule
