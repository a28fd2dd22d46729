// Due-list FIFO of the expiry emitter
// A list checked out from the head stays in the storage until the emitter
// retires it, so a rewind can put every unretired list back at the front.
module mg_due_queue (
    clk,
    rst_n,
    le_due_push,
    le_due_list,
    em_due_front,
    em_due_front_list,
    em_due_pop,
    em_due_stored_head,
    em_due_head,
    em_due_head_index,
    em_due_retire,
    em_due_rewind,
    em_due_taken,
    em_due_oldest,
    em_due_oldest_list,
    em_due_count,
    em_due_held,
    em_due_l0_count,
    em_due_l0_queued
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

  // back push at S5, front push of the overdue list
  input le_due_push;
  input [LIST_W-1:0] le_due_list;
  input em_due_front;
  input [LIST_W-1:0] em_due_front_list;

  // head
  input em_due_pop;
  output [LIST_W-1:0] em_due_stored_head;
  output [LIST_W-1:0] em_due_head;
  output [DUE_AW-1:0] em_due_head_index;

  // retirement and rewind
  input em_due_retire;
  input em_due_rewind;
  output em_due_taken;
  output [DUE_AW-1:0] em_due_oldest;
  output [LIST_W-1:0] em_due_oldest_list;

  // occupancy
  output reg [DUE_AW:0] em_due_count;
  output reg [DUE_AW:0] em_due_held;
  output reg [DUE_AW:0] em_due_l0_count;
  output reg [L0_SLOTS-1:0] em_due_l0_queued;

  reg [LIST_W-1:0] em_due_mem[0:DUE_DEPTH-1];
  reg [DUE_AW-1:0] em_due_ret;
  reg [DUE_AW-1:0] em_due_rd;
  reg [DUE_AW-1:0] em_due_wr;

  wire em_due_empty = (em_due_count == {(DUE_AW + 1) {1'b0}});
  wire [DUE_AW-1:0] em_due_before = em_due_ret - 1'b1;

  // An empty queue passes a push straight to the head, so a list pushed at S5
  // can be checked out in the same cycle.
  assign em_due_stored_head = em_due_mem[em_due_rd];
  assign em_due_head = em_due_empty ? le_due_list : em_due_stored_head;
  assign em_due_head_index = em_due_rd;

  // Checked-out lists lie between the retire and the read pointer
  assign em_due_taken = (em_due_held != em_due_count);
  assign em_due_oldest = em_due_ret;
  assign em_due_oldest_list = em_due_mem[em_due_ret];

  // Level 0 lists, from the push until the retirement
  wire em_push_l0 = le_due_push && (le_due_list < LIST_L1_BASE);
  wire em_retire_l0 = em_due_retire && (em_due_oldest_list < LIST_L1_BASE);
  wire [L0_BITS-1:0] em_push_slot = le_due_list[L0_BITS-1:0];
  wire [L0_BITS-1:0] em_retire_slot = em_due_oldest_list[L0_BITS-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_due_l0_queued <= {L0_SLOTS{1'b0}};
    end else begin
      if (em_retire_l0) begin
        em_due_l0_queued[em_retire_slot] <= 1'b0;
      end
      if (em_push_l0) begin
        em_due_l0_queued[em_push_slot] <= 1'b1;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (le_due_push) begin
      em_due_mem[em_due_wr] <= le_due_list;
    end
    if (em_due_front) begin
      em_due_mem[em_due_before] <= em_due_front_list;
    end
  end

  // Pointers and counts
  // The push comes late from the list engine and the pop from the grant, so
  // both only select between values made from registers. The overdue list
  // goes ahead of every unretired list. It comes only while the emitter is
  // rewound, so the read pointer moves with it.
  wire [DUE_AW-1:0] em_due_ret_next = em_due_front ? em_due_before :
    em_due_retire ? em_due_ret + 1'b1 : em_due_ret;
  wire [DUE_AW-1:0] em_due_wr_up = em_due_wr + 1'b1;
  wire [DUE_AW-1:0] em_due_rd_up = em_due_rd + 1'b1;

  // Unretired lists: a push and the front push add, a retirement takes off
  wire em_due_grow = em_due_front && !em_due_retire;
  wire em_due_shrink = em_due_retire && !em_due_front;
  wire [DUE_AW:0] em_due_held_up = em_due_held + 1'b1;
  wire [DUE_AW:0] em_due_held_up2 = em_due_held + {{(DUE_AW - 1) {1'b0}}, 2'd2};
  wire [DUE_AW:0] em_due_held_down = em_due_held - 1'b1;
  reg [DUE_AW:0] em_due_held_next;

  always @(*) begin
    case ({
      le_due_push, em_due_grow, em_due_shrink
    })
      3'b110: em_due_held_next = em_due_held_up2;
      3'b100, 3'b010: em_due_held_next = em_due_held_up;
      3'b001: em_due_held_next = em_due_held_down;
      default: em_due_held_next = em_due_held;
    endcase
  end

  wire [DUE_AW:0] em_due_count_up = em_due_count + 1'b1;
  wire [DUE_AW:0] em_due_count_down = em_due_count - 1'b1;
  wire [DUE_AW:0] em_due_l0_up = em_due_l0_count + 1'b1;
  wire [DUE_AW:0] em_due_l0_down = em_due_l0_count - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_due_ret <= {DUE_AW{1'b0}};
      em_due_rd <= {DUE_AW{1'b0}};
      em_due_wr <= {DUE_AW{1'b0}};
      em_due_count <= {(DUE_AW + 1) {1'b0}};
      em_due_held <= {(DUE_AW + 1) {1'b0}};
      em_due_l0_count <= {(DUE_AW + 1) {1'b0}};
    end else begin
      em_due_ret  <= em_due_ret_next;
      em_due_held <= em_due_held_next;
      if (le_due_push) begin
        em_due_wr <= em_due_wr_up;
      end
      if (em_due_rewind || em_due_front) begin
        em_due_rd <= em_due_ret_next;
        em_due_count <= em_due_held_next;
      end else begin
        if (em_due_pop) begin
          em_due_rd <= em_due_rd_up;
        end
        if (le_due_push && !em_due_pop) begin
          em_due_count <= em_due_count_up;
        end else if (em_due_pop && !le_due_push) begin
          em_due_count <= em_due_count_down;
        end
      end
      if (em_push_l0 && !em_retire_l0) begin
        em_due_l0_count <= em_due_l0_up;
      end else if (em_retire_l0 && !em_push_l0) begin
        em_due_l0_count <= em_due_l0_down;
      end
    end
  end

endmodule
