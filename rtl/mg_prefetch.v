// Prefetch queue of popped orders ahead of the expiry request register
module mg_prefetch (
    clk,
    rst_n,
    em_pf_fill,
    em_pf_write,
    em_pf_write_node,
    em_pf_write_gen,
    em_pf_write_class,
    em_pf_write_key,
    em_pf_write_index,
    em_pf_write_gone,
    em_pf_take,
    em_pf_abandon,
    em_pf_ready,
    em_pf_head_valid,
    em_pf_head_drop,
    em_pf_head_node,
    em_pf_head_gen,
    em_pf_head_class,
    em_pf_head_key,
    em_pf_head_index,
    em_pf_head_gone,
    em_pf_oldest_index,
    em_pf_oldest,
    em_pf_used,
    em_pf_remove,
    le_q_node,
    le_q_gen,
    le_q_any_gen,
    em_pf_live,
    le_kill_valid,
    le_kill_node,
    le_kill_gen,
    em_pf_killed,
    em_pf_reuse,
    em_gone_valid,
    em_gone_node,
    em_gone_gen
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

  input clk;
  input rst_n;

  // popped order at S5, written on every POP result and kept on a good one
  input em_pf_fill;
  input em_pf_write;
  input [NODE_AW-1:0] em_pf_write_node;
  input [GEN_W-1:0] em_pf_write_gen;
  input [CLASS_W-1:0] em_pf_write_class;
  input [KEY_W-1:0] em_pf_write_key;
  input [DUE_AW-1:0] em_pf_write_index;
  input em_pf_write_gone;

  // head
  input em_pf_take;
  input em_pf_abandon;
  output em_pf_ready;
  output em_pf_head_valid;
  output em_pf_head_drop;
  output [NODE_AW-1:0] em_pf_head_node;
  output [GEN_W-1:0] em_pf_head_gen;
  output [CLASS_W-1:0] em_pf_head_class;
  output [KEY_W-1:0] em_pf_head_key;
  output [DUE_AW-1:0] em_pf_head_index;
  output em_pf_head_gone;
  output reg [PF_AW:0] em_pf_used;
  output em_pf_remove;

  // orders of the oldest unretired due list
  input [DUE_AW-1:0] em_pf_oldest_index;
  output em_pf_oldest;

  // liveness lookup and kill
  input [NODE_AW-1:0] le_q_node;
  input [GEN_W-1:0] le_q_gen;
  input le_q_any_gen;
  output em_pf_live;
  input le_kill_valid;
  input [NODE_AW-1:0] le_kill_node;
  input [GEN_W-1:0] le_kill_gen;
  output em_pf_killed;

  // LINK of a new order on the handle, which drops a gone copy
  input em_pf_reuse;

  // accepted refiled order
  input em_gone_valid;
  input [NODE_AW-1:0] em_gone_node;
  input [GEN_W-1:0] em_gone_gen;

  reg [PREFETCH_DEPTH-1:0] em_pf_valid;
  reg [PREFETCH_DEPTH-1:0] em_pf_gone;
  reg [PREFETCH_DEPTH-1:0] em_pf_gone_now;
  reg em_pf_late_gone;
  reg [PF_AW-1:0] em_pf_late_slot;
  reg [NODE_AW-1:0] em_pf_node[0:PREFETCH_DEPTH-1];
  reg [GEN_W-1:0] em_pf_gen[0:PREFETCH_DEPTH-1];
  reg [CLASS_W-1:0] em_pf_class[0:PREFETCH_DEPTH-1];
  reg [KEY_W-1:0] em_pf_key[0:PREFETCH_DEPTH-1];
  reg [DUE_AW-1:0] em_pf_index[0:PREFETCH_DEPTH-1];
  reg [PF_AW-1:0] em_pf_rd;
  reg [PF_AW-1:0] em_pf_wr;

  // Lookup and kill compares
  reg [PREFETCH_DEPTH-1:0] em_pf_q_hit;
  reg [PREFETCH_DEPTH-1:0] em_pf_kill_hit;
  reg [PREFETCH_DEPTH-1:0] em_pf_drop_hit;
  reg [PREFETCH_DEPTH-1:0] em_pf_oldest_hit;
  reg [PREFETCH_DEPTH-1:0] em_pf_gone_hit;
  integer i;
  integer k;

  // The gone mark of a POP result comes from the window late in the cycle of
  // the write, so it is registered and lands on its entry one cycle later.
  // Until then em_pf_gone_now takes it from the register.
  always @(*) begin
    for (i = 0; i < PREFETCH_DEPTH; i = i + 1) begin
      em_pf_gone_now[i] = em_pf_gone[i] || (em_pf_late_gone && (em_pf_late_slot == i[PF_AW-1:0]));
      em_pf_q_hit[i] = em_pf_valid[i] && !em_pf_gone_now[i] && (em_pf_node[i] == le_q_node) &&
        (le_q_any_gen || (em_pf_gen[i] == le_q_gen));
      em_pf_kill_hit[i] = le_kill_valid && em_pf_valid[i] && (em_pf_node[i] == le_kill_node) &&
        (em_pf_gen[i] == le_kill_gen);
      em_pf_drop_hit[i] = em_pf_kill_hit[i] ||
        (em_pf_reuse && em_pf_valid[i] && em_pf_gone_now[i] && (em_pf_node[i] == le_q_node));
      em_pf_oldest_hit[i] = em_pf_valid[i] && (em_pf_index[i] == em_pf_oldest_index);
      em_pf_gone_hit[i] = em_gone_valid && (em_pf_node[i] == em_gone_node) &&
        (em_pf_gen[i] == em_gone_gen);
    end
  end

  assign em_pf_live   = |em_pf_q_hit;
  assign em_pf_killed = |em_pf_kill_hit;
  assign em_pf_oldest = |em_pf_oldest_hit;

  // Head. A dropped head leaves in the same cycle so that the queue always
  // moves when the request register is empty, which the credit count needs.
  wire em_pf_any = (em_pf_used != {(PF_AW + 1) {1'b0}});
  assign em_pf_head_valid = em_pf_any && em_pf_valid[em_pf_rd];
  assign em_pf_head_drop = em_pf_drop_hit[em_pf_rd];
  assign em_pf_ready = em_pf_head_valid && !em_pf_head_drop;
  assign em_pf_remove = em_pf_any && (!em_pf_valid[em_pf_rd] || em_pf_drop_hit[em_pf_rd] ||
    em_pf_take);
  assign em_pf_head_node = em_pf_node[em_pf_rd];
  assign em_pf_head_gen = em_pf_gen[em_pf_rd];
  assign em_pf_head_class = em_pf_class[em_pf_rd];
  assign em_pf_head_key = em_pf_key[em_pf_rd];
  assign em_pf_head_index = em_pf_index[em_pf_rd];
  assign em_pf_head_gone = em_pf_gone_now[em_pf_rd] || em_pf_gone_hit[em_pf_rd];

  wire [PF_AW:0] em_pf_used_up = em_pf_used + 1'b1;
  wire [PF_AW:0] em_pf_used_down = em_pf_used - 1'b1;

  // Entry data
  always @(posedge clk) begin
    if (em_pf_fill) begin
      em_pf_node[em_pf_wr]  <= em_pf_write_node;
      em_pf_gen[em_pf_wr]   <= em_pf_write_gen;
      em_pf_class[em_pf_wr] <= em_pf_write_class;
      em_pf_key[em_pf_wr]   <= em_pf_write_key;
      em_pf_index[em_pf_wr] <= em_pf_write_index;
    end
  end

  // Entry flags and pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_pf_valid <= {PREFETCH_DEPTH{1'b0}};
      em_pf_gone <= {PREFETCH_DEPTH{1'b0}};
      em_pf_late_gone <= 1'b0;
      em_pf_late_slot <= {PF_AW{1'b0}};
      em_pf_rd <= {PF_AW{1'b0}};
      em_pf_wr <= {PF_AW{1'b0}};
      em_pf_used <= {(PF_AW + 1) {1'b0}};
    end else if (em_pf_abandon) begin
      em_pf_valid <= {PREFETCH_DEPTH{1'b0}};
      em_pf_gone <= {PREFETCH_DEPTH{1'b0}};
      em_pf_late_gone <= 1'b0;
      em_pf_rd <= {PF_AW{1'b0}};
      em_pf_wr <= {PF_AW{1'b0}};
      em_pf_used <= {(PF_AW + 1) {1'b0}};
    end else begin
      em_pf_gone <= em_pf_gone_now | em_pf_gone_hit;
      em_pf_late_gone <= em_pf_write && em_pf_write_gone;
      em_pf_late_slot <= em_pf_wr;
      for (k = 0; k < PREFETCH_DEPTH; k = k + 1) begin
        if (em_pf_drop_hit[k] || (em_pf_remove && (em_pf_rd == k[PF_AW-1:0]))) begin
          em_pf_valid[k] <= 1'b0;
        end
      end
      if (em_pf_write) begin
        em_pf_valid[em_pf_wr] <= 1'b1;
        em_pf_gone[em_pf_wr] <= 1'b0;
        em_pf_wr <= em_pf_wr + 1'b1;
      end
      if (em_pf_remove) begin
        em_pf_rd <= em_pf_rd + 1'b1;
      end
      if (em_pf_write && !em_pf_remove) begin
        em_pf_used <= em_pf_used_up;
      end else if (em_pf_remove && !em_pf_write) begin
        em_pf_used <= em_pf_used_down;
      end
    end
  end

endmodule
