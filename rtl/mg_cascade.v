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

  reg [CS_W-1:0] state;
  reg [1:0] level;
  reg [LIST_W-1:0] src;
  reg [L0_BITS-1:0] slot;
  reg [AGE_W-1:0] age;
  reg pending;
  reg checkout_wait;
  reg [FLIGHT_W-1:0] moves_out;
  reg [COUNT_W-1:0] uncovered;
  reg resync;
  reg chain_ok;
  reg [NODE_AW-1:0] next_head;
  reg [NODE_AW-1:0] last_head;
  reg [COUNT_W-1:0] last_count;
  reg [WAIT_W-1:0] checkin_wait;
  reg held_occupied;

  // Results of our own operations
  wire in_move = (state == CS_MOVE);
  wire checkout_result = te_res_valid & in_move & checkout_wait & (le_res_code == LOP_CHECKOUT);
  wire move_result = te_res_valid & in_move & (moves_out != 0) & (le_res_code == LOP_MOVE);
  wire move_ok = (le_res_status == RES_OK);
  wire move_grant = te_casc_granted & in_move;

  // Nodes left after a MOVE result, less the MOVEs still in flight behind it
  wire [FLIGHT_W-1:0] flight_after = moves_out - FLIGHT_ONE + {{(FLIGHT_W - 1) {1'b0}}, move_grant};
  wire [COUNT_W:0] left_after = {1'b0, le_res_count} -
    {{(COUNT_W + 1 - FLIGHT_W) {1'b0}}, flight_after};
  wire [COUNT_W-1:0] uncovered_after = left_after[COUNT_W] ? {COUNT_W{1'b0}} :
    left_after[COUNT_W-1:0];
  wire chain_now = chain_ok | move_grant;

  // Whether a node is left uncovered after this cycle, without the subtract
  wire result_left = (|le_res_count[COUNT_W-1:FLIGHT_W]) |
    (le_res_count[FLIGHT_W-1:0] > flight_after);
  wire taken_left = (uncovered != 0) & ~(move_grant & (uncovered == COUNT_ONE));
  wire left_now = (move_result & move_ok & ~resync) ? result_left : taken_left;

  // Source occupancy from the find-next-set
  wire occupied = st_fns_found & (st_fns_index == slot);
  wire check_result = (state == CS_CHECK) & te_casc_fns_valid;

  // Operation loads
  wire can_load = ~(pending & ~te_casc_granted) & ~te_tick_busy & ~te_abandon;
  wire move_phase_ready = in_move & ~checkout_wait & ~resync & ~move_result & ~move_grant;
  wire load_move = in_move & ~checkout_wait & ~resync & can_load & left_now &
    ~(move_result & ~move_ok);
  wire load_checkin_from_move = move_phase_ready & can_load & (uncovered == 0) & (moves_out == 0);
  wire load_checkin_again = (state == CS_CHECKIN) & can_load & ~te_casc_granted;
  // A source check that cannot go on at once is held until the frontier
  // behind it is needed and the port is free, for as long as it is fresh.
  wire held = (state == CS_HELD);
  wire held_stale = held & (age >= AGE_FRESH);
  wire start_ok = can_load & te_casc_go;
  wire load_advance = start_ok & ((check_result & ~occupied) | (held & ~held_stale & ~held_occupied));
  wire load_checkout = start_ok & ((check_result & occupied) | (held & ~held_stale & held_occupied));
  wire load_checkin = load_checkin_from_move | load_checkin_again;

  // Withdrawals: a stale ADVANCE, or a CHECKIN that a late LINK or a
  // waiting TICK keeps from its grant
  wire advance_stale = (state == CS_ADVANCE) & pending & ~te_casc_granted & (age >= AGE_FRESH);
  wire checkin_blocked = (state == CS_CHECKIN) & pending & ~te_casc_granted &
    (checkin_wait == CHECKIN_SETTLE);
  wire checkin_resume = checkin_blocked & (te_co_count != 0);
  wire checkin_yield = checkin_blocked & ~checkin_resume & te_tick_want;

  reg [LOP_W-1:0] load_code;
  always @(*) begin
    if (load_advance) begin
      load_code = LOP_ADVANCE;
    end else if (load_checkout) begin
      load_code = LOP_CHECKOUT;
    end else if (load_checkin) begin
      load_code = LOP_CHECKIN;
    end else begin
      load_code = LOP_MOVE;
    end
  end

  // Sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= CS_IDLE;
      level <= 2'd0;
      src <= {LIST_W{1'b0}};
      slot <= {L0_BITS{1'b0}};
      age <= {AGE_W{1'b0}};
      pending <= 1'b0;
      checkout_wait <= 1'b0;
      moves_out <= {FLIGHT_W{1'b0}};
      uncovered <= {COUNT_W{1'b0}};
      resync <= 1'b0;
      chain_ok <= 1'b0;
      next_head <= {NODE_AW{1'b0}};
      last_head <= {NODE_AW{1'b0}};
      last_count <= {COUNT_W{1'b0}};
      checkin_wait <= {WAIT_W{1'b0}};
      held_occupied <= 1'b0;
    end else if (te_abandon) begin
      state <= CS_IDLE;
      pending <= 1'b0;
      checkout_wait <= 1'b0;
      moves_out <= {FLIGHT_W{1'b0}};
      uncovered <= {COUNT_W{1'b0}};
      resync <= 1'b0;
      chain_ok <= 1'b0;
      checkin_wait <= {WAIT_W{1'b0}};
    end else begin
      if (age != {AGE_W{1'b1}}) begin
        age <= age + 1'b1;
      end

      case (state)
        CS_IDLE: begin
          if (te_casc_start) begin
            state <= CS_CHECK;
            level <= te_casc_start_level;
            src   <= te_casc_start_src;
            slot  <= te_casc_start_slot;
            age   <= {AGE_W{1'b0}};
          end
        end

        CS_CHECK: begin
          if (load_advance) begin
            state   <= CS_ADVANCE;
            pending <= 1'b1;
          end else if (load_checkout) begin
            state   <= CS_CHECKOUT;
            pending <= 1'b1;
          end else if (check_result) begin
            state <= CS_HELD;
            held_occupied <= occupied;
          end
        end

        CS_HELD: begin
          if (load_advance) begin
            state   <= CS_ADVANCE;
            pending <= 1'b1;
          end else if (load_checkout) begin
            state   <= CS_CHECKOUT;
            pending <= 1'b1;
          end else if (held_stale) begin
            state <= CS_IDLE;
          end
        end

        CS_ADVANCE: begin
          if (te_casc_granted | advance_stale) begin
            state   <= CS_IDLE;
            pending <= 1'b0;
          end
        end

        CS_CHECKOUT: begin
          if (te_casc_granted) begin
            state <= CS_MOVE;
            pending <= 1'b0;
            checkout_wait <= 1'b1;
            moves_out <= {FLIGHT_W{1'b0}};
            resync <= 1'b0;
            chain_ok <= 1'b0;
          end
        end

        CS_MOVE: begin
          if (checkout_result) begin
            checkout_wait <= 1'b0;
            next_head <= le_res_head;
            uncovered <= le_res_count;
          end

          if (move_result) begin
            last_head  <= le_res_head;
            last_count <= le_res_count;
          end

          // Count bookkeeping
          if (move_result & ~move_ok) begin
            resync <= 1'b1;
          end else if (move_result & ~resync) begin
            uncovered <= uncovered_after;
          end else if (move_grant & (uncovered != 0)) begin
            uncovered <= uncovered - COUNT_ONE;
          end

          if (move_grant & ~move_result) begin
            moves_out <= moves_out + FLIGHT_ONE;
          end else if (move_result & ~move_grant) begin
            moves_out <= moves_out - FLIGHT_ONE;
          end

          // Restart without chain once every MOVE behind a mismatch is back
          if (resync & ~move_result & ~pending & (moves_out == 0)) begin
            resync <= 1'b0;
            chain_ok <= 1'b0;
            next_head <= last_head;
            uncovered <= last_count;
          end

          if (load_move) begin
            pending  <= 1'b1;
            chain_ok <= chain_now;
          end else if (move_grant) begin
            pending  <= 1'b0;
            chain_ok <= 1'b1;
          end else if (load_checkin_from_move) begin
            state <= CS_CHECKIN;
            pending <= 1'b1;
            checkin_wait <= {WAIT_W{1'b0}};
          end
        end

        CS_CHECKIN: begin
          if (pending & (checkin_wait != CHECKIN_SETTLE)) begin
            checkin_wait <= checkin_wait + 1'b1;
          end

          if (te_casc_granted) begin
            state   <= CS_IDLE;
            pending <= 1'b0;
          end else if (checkin_resume) begin
            state <= CS_MOVE;
            pending <= 1'b0;
            chain_ok <= 1'b0;
            next_head <= te_co_head;
            uncovered <= te_co_count;
          end else if (checkin_yield) begin
            pending <= 1'b0;
          end else if (load_checkin_again) begin
            pending <= 1'b1;
            checkin_wait <= {WAIT_W{1'b0}};
          end
        end

        default: begin
          state <= CS_IDLE;
        end
      endcase
    end
  end

  assign te_casc_idle = (state == CS_IDLE);
  assign te_casc_reserve = (state == CS_CHECK);
  assign te_casc_load = load_advance | load_checkout | load_checkin | load_move;
  assign te_casc_code = load_code;
  assign te_casc_node = chain_now ? {NODE_AW{1'b0}} : next_head;
  assign te_casc_chain = chain_now;
  assign te_casc_chk = load_advance | load_checkin;
  assign te_casc_src = src;
  assign te_casc_withdraw = advance_stale | checkin_resume | checkin_yield;
  assign te_casc_level = level;

endmodule
