// Cascade sequencer.
// We move one upper wheel slot down a level per run. An empty source only
// needs an ADVANCE, while a full one is checked out, drained with MOVEs that
// chain on the previous MOVE's next pointer, and checked back in. MOVE results
// keep a running count of the nodes not yet covered, so inserts into the
// checked-out source and cancels out of it are followed without a stall.
// Grants and results arrive one cycle late, so the next MOVE is decided from
// the counts as they stand after the grant being taken in.
module mg_cascade (
    clk,
    rst_n,
    te_abandon,
    te_casc_start,
    te_casc_start_level,
    te_casc_start_src,
    te_casc_start_slot,
    te_casc_fns_valid,
    te_casc_go,
    st_fns_found,
    st_fns_index,
    te_tick_busy,
    te_tick_want,
    te_casc_granted,
    te_res_valid,
    le_res_code,
    le_res_status,
    le_res_head,
    le_res_count,
    te_co_head,
    te_co_count,
    te_casc_idle,
    te_casc_reserve,
    te_casc_load,
    te_casc_code,
    te_casc_node,
    te_casc_chain,
    te_casc_chk,
    te_casc_src,
    te_casc_withdraw,
    te_casc_level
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

  // Sequencer states
  localparam CS_W = 3;
  localparam [CS_W-1:0] CS_IDLE = 3'd0;
  localparam [CS_W-1:0] CS_CHECK = 3'd1;
  localparam [CS_W-1:0] CS_ADVANCE = 3'd2;
  localparam [CS_W-1:0] CS_CHECKOUT = 3'd3;
  localparam [CS_W-1:0] CS_MOVE = 3'd4;
  localparam [CS_W-1:0] CS_CHECKIN = 3'd5;
  localparam [CS_W-1:0] CS_HELD = 3'd6;

  // The slot bitmaps lag a LINK by 7 issue cycles and the scoreboard covers
  // 16, so an ADVANCE decided from a find-next-set result must issue within
  // 8 cycles of the request.
  localparam FNS_FRESH = 8;
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] AGE_FRESH = FNS_FRESH;

  // The checked-out register takes a MOVE's write one cycle after its
  // result, so a CHECKIN only trusts the register count from its second
  // waiting cycle on.
  localparam WAIT_W = 2;
  localparam [WAIT_W-1:0] CHECKIN_SETTLE = 2'd2;

  localparam FLIGHT_W = 3;
  localparam [FLIGHT_W-1:0] FLIGHT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  input clk;
  input rst_n;
  input te_abandon;
  input te_casc_start;
  input [1:0] te_casc_start_level;
  input [LIST_W-1:0] te_casc_start_src;
  input [L0_BITS-1:0] te_casc_start_slot;
  input te_casc_fns_valid;
  input te_casc_go;
  input st_fns_found;
  input [L0_BITS-1:0] st_fns_index;
  input te_tick_busy;
  input te_tick_want;
  input te_casc_granted;
  input te_res_valid;
  input [LOP_W-1:0] le_res_code;
  input [RES_W-1:0] le_res_status;
  input [NODE_AW-1:0] le_res_head;
  input [COUNT_W-1:0] le_res_count;
  input [NODE_AW-1:0] te_co_head;
  input [COUNT_W-1:0] te_co_count;
  output te_casc_idle;
  output te_casc_reserve;
  output te_casc_load;
  output [LOP_W-1:0] te_casc_code;
  output [NODE_AW-1:0] te_casc_node;
  output te_casc_chain;
  output te_casc_chk;
  output [LIST_W-1:0] te_casc_src;
  output te_casc_withdraw;
  output [1:0] te_casc_level;

  reg [CS_W-1:0] te_state;
  reg [1:0] te_level;
  reg [LIST_W-1:0] te_src;
  reg [L0_BITS-1:0] te_slot;
  reg [AGE_W-1:0] te_age;
  reg te_pending;
  reg te_checkout_wait;
  reg [FLIGHT_W-1:0] te_moves_out;
  reg [COUNT_W-1:0] te_uncovered;
  reg te_resync;
  reg te_chain_ok;
  reg [NODE_AW-1:0] te_next_head;
  reg [NODE_AW-1:0] te_last_head;
  reg [COUNT_W-1:0] te_last_count;
  reg [WAIT_W-1:0] te_checkin_wait;
  reg te_held_occupied;

  // Results of our own operations
  wire te_in_move = (te_state == CS_MOVE);
  wire te_checkout_result = te_res_valid & te_in_move & te_checkout_wait & (le_res_code == LOP_CHECKOUT);
  wire te_move_result = te_res_valid & te_in_move & (te_moves_out != 0) & (le_res_code == LOP_MOVE);
  wire te_move_ok = (le_res_status == RES_OK);
  wire te_move_grant = te_casc_granted & te_in_move;

  // Nodes left after a MOVE result, less the MOVEs still in flight behind it
  wire [FLIGHT_W-1:0] te_flight_after = te_moves_out - FLIGHT_ONE + {{(FLIGHT_W - 1) {1'b0}}, te_move_grant};
  wire [COUNT_W:0] te_left_after = {1'b0, le_res_count} -
    {{(COUNT_W + 1 - FLIGHT_W) {1'b0}}, te_flight_after};
  wire [COUNT_W-1:0] te_uncovered_after = te_left_after[COUNT_W] ? {COUNT_W{1'b0}} :
    te_left_after[COUNT_W-1:0];
  wire te_chain_now = te_chain_ok | te_move_grant;

  // Whether a node is left uncovered after this cycle, without the subtract
  wire te_result_left = (|le_res_count[COUNT_W-1:FLIGHT_W]) |
    (le_res_count[FLIGHT_W-1:0] > te_flight_after);
  wire te_taken_left = (te_uncovered != 0) & ~(te_move_grant & (te_uncovered == COUNT_ONE));
  wire te_left_now = (te_move_result & te_move_ok & ~te_resync) ? te_result_left : te_taken_left;

  // Source occupancy from the find-next-set
  wire te_occupied = st_fns_found & (st_fns_index == te_slot);
  wire te_check_result = (te_state == CS_CHECK) & te_casc_fns_valid;

  // Operation loads
  wire te_can_load = ~(te_pending & ~te_casc_granted) & ~te_tick_busy & ~te_abandon;
  wire te_move_phase_ready = te_in_move & ~te_checkout_wait & ~te_resync & ~te_move_result & ~te_move_grant;
  wire te_load_move = te_in_move & ~te_checkout_wait & ~te_resync & te_can_load & te_left_now &
    ~(te_move_result & ~te_move_ok);
  wire te_load_checkin_from_move = te_move_phase_ready & te_can_load & (te_uncovered == 0) & (te_moves_out == 0);
  wire te_load_checkin_again = (te_state == CS_CHECKIN) & te_can_load & ~te_casc_granted;
  // A source check that cannot go on at once is held until the frontier
  // behind it is needed and the port is free, for as long as it is fresh.
  wire te_held = (te_state == CS_HELD);
  wire te_held_stale = te_held & (te_age >= AGE_FRESH);
  wire te_start_ok = te_can_load & te_casc_go;
  wire te_load_advance = te_start_ok & ((te_check_result & ~te_occupied) | (te_held & ~te_held_stale & ~te_held_occupied));
  wire te_load_checkout = te_start_ok & ((te_check_result & te_occupied) | (te_held & ~te_held_stale & te_held_occupied));
  wire te_load_checkin = te_load_checkin_from_move | te_load_checkin_again;

  // Withdrawals: a stale ADVANCE, or a CHECKIN that a late LINK or a
  // waiting TICK keeps from its grant
  wire te_advance_stale = (te_state == CS_ADVANCE) & te_pending & ~te_casc_granted & (te_age >= AGE_FRESH);
  wire te_checkin_blocked = (te_state == CS_CHECKIN) & te_pending & ~te_casc_granted &
    (te_checkin_wait == CHECKIN_SETTLE);
  wire te_checkin_resume = te_checkin_blocked & (te_co_count != 0);
  wire te_checkin_yield = te_checkin_blocked & ~te_checkin_resume & te_tick_want;

  reg [LOP_W-1:0] te_load_code;
  always @(*) begin
    if (te_load_advance) begin
      te_load_code = LOP_ADVANCE;
    end else if (te_load_checkout) begin
      te_load_code = LOP_CHECKOUT;
    end else if (te_load_checkin) begin
      te_load_code = LOP_CHECKIN;
    end else begin
      te_load_code = LOP_MOVE;
    end
  end

  // Sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_state <= CS_IDLE;
      te_level <= 2'd0;
      te_src <= {LIST_W{1'b0}};
      te_slot <= {L0_BITS{1'b0}};
      te_age <= {AGE_W{1'b0}};
      te_pending <= 1'b0;
      te_checkout_wait <= 1'b0;
      te_moves_out <= {FLIGHT_W{1'b0}};
      te_uncovered <= {COUNT_W{1'b0}};
      te_resync <= 1'b0;
      te_chain_ok <= 1'b0;
      te_next_head <= {NODE_AW{1'b0}};
      te_last_head <= {NODE_AW{1'b0}};
      te_last_count <= {COUNT_W{1'b0}};
      te_checkin_wait <= {WAIT_W{1'b0}};
      te_held_occupied <= 1'b0;
    end else if (te_abandon) begin
      te_state <= CS_IDLE;
      te_pending <= 1'b0;
      te_checkout_wait <= 1'b0;
      te_moves_out <= {FLIGHT_W{1'b0}};
      te_uncovered <= {COUNT_W{1'b0}};
      te_resync <= 1'b0;
      te_chain_ok <= 1'b0;
      te_checkin_wait <= {WAIT_W{1'b0}};
    end else begin
      if (te_age != {AGE_W{1'b1}}) begin
        te_age <= te_age + 1'b1;
      end

      case (te_state)
        CS_IDLE: begin
          if (te_casc_start) begin
            te_state <= CS_CHECK;
            te_level <= te_casc_start_level;
            te_src   <= te_casc_start_src;
            te_slot  <= te_casc_start_slot;
            te_age   <= {AGE_W{1'b0}};
          end
        end

        CS_CHECK: begin
          if (te_load_advance) begin
            te_state   <= CS_ADVANCE;
            te_pending <= 1'b1;
          end else if (te_load_checkout) begin
            te_state   <= CS_CHECKOUT;
            te_pending <= 1'b1;
          end else if (te_check_result) begin
            te_state <= CS_HELD;
            te_held_occupied <= te_occupied;
          end
        end

        CS_HELD: begin
          if (te_load_advance) begin
            te_state   <= CS_ADVANCE;
            te_pending <= 1'b1;
          end else if (te_load_checkout) begin
            te_state   <= CS_CHECKOUT;
            te_pending <= 1'b1;
          end else if (te_held_stale) begin
            te_state <= CS_IDLE;
          end
        end

        CS_ADVANCE: begin
          if (te_casc_granted | te_advance_stale) begin
            te_state   <= CS_IDLE;
            te_pending <= 1'b0;
          end
        end

        CS_CHECKOUT: begin
          if (te_casc_granted) begin
            te_state <= CS_MOVE;
            te_pending <= 1'b0;
            te_checkout_wait <= 1'b1;
            te_moves_out <= {FLIGHT_W{1'b0}};
            te_resync <= 1'b0;
            te_chain_ok <= 1'b0;
          end
        end

        CS_MOVE: begin
          if (te_checkout_result) begin
            te_checkout_wait <= 1'b0;
            te_next_head <= le_res_head;
            te_uncovered <= le_res_count;
          end

          if (te_move_result) begin
            te_last_head  <= le_res_head;
            te_last_count <= le_res_count;
          end

          // Count bookkeeping
          if (te_move_result & ~te_move_ok) begin
            te_resync <= 1'b1;
          end else if (te_move_result & ~te_resync) begin
            te_uncovered <= te_uncovered_after;
          end else if (te_move_grant & (te_uncovered != 0)) begin
            te_uncovered <= te_uncovered - COUNT_ONE;
          end

          if (te_move_grant & ~te_move_result) begin
            te_moves_out <= te_moves_out + FLIGHT_ONE;
          end else if (te_move_result & ~te_move_grant) begin
            te_moves_out <= te_moves_out - FLIGHT_ONE;
          end

          // Restart without chain once every MOVE behind a mismatch is back
          if (te_resync & ~te_move_result & ~te_pending & (te_moves_out == 0)) begin
            te_resync <= 1'b0;
            te_chain_ok <= 1'b0;
            te_next_head <= te_last_head;
            te_uncovered <= te_last_count;
          end

          if (te_load_move) begin
            te_pending  <= 1'b1;
            te_chain_ok <= te_chain_now;
          end else if (te_move_grant) begin
            te_pending  <= 1'b0;
            te_chain_ok <= 1'b1;
          end else if (te_load_checkin_from_move) begin
            te_state <= CS_CHECKIN;
            te_pending <= 1'b1;
            te_checkin_wait <= {WAIT_W{1'b0}};
          end
        end

        CS_CHECKIN: begin
          if (te_pending & (te_checkin_wait != CHECKIN_SETTLE)) begin
            te_checkin_wait <= te_checkin_wait + 1'b1;
          end

          if (te_casc_granted) begin
            te_state   <= CS_IDLE;
            te_pending <= 1'b0;
          end else if (te_checkin_resume) begin
            te_state <= CS_MOVE;
            te_pending <= 1'b0;
            te_chain_ok <= 1'b0;
            te_next_head <= te_co_head;
            te_uncovered <= te_co_count;
          end else if (te_checkin_yield) begin
            te_pending <= 1'b0;
          end else if (te_load_checkin_again) begin
            te_pending <= 1'b1;
            te_checkin_wait <= {WAIT_W{1'b0}};
          end
        end

        default: begin
          te_state <= CS_IDLE;
        end
      endcase
    end
  end

  assign te_casc_idle = (te_state == CS_IDLE);
  assign te_casc_reserve = (te_state == CS_CHECK);
  assign te_casc_load = te_load_advance | te_load_checkout | te_load_checkin | te_load_move;
  assign te_casc_code = te_load_code;
  assign te_casc_node = te_chain_now ? {NODE_AW{1'b0}} : te_next_head;
  assign te_casc_chain = te_chain_now;
  assign te_casc_chk = te_load_advance | te_load_checkin;
  assign te_casc_src = te_src;
  assign te_casc_withdraw = te_advance_stale | te_checkin_resume | te_checkin_yield;
  assign te_casc_level = te_level;

endmodule
