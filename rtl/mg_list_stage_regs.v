// Data registers of list pipeline stages S1 to S5
module mg_list_stage_regs (
    clk,
    rst_n,
    le_src_s0,
    le_code_s0,
    le_node_s0,
    le_gen_s0,
    le_list_s0,
    le_class_s0,
    le_key_s0,
    le_pair_s0,
    le_amend_s0,
    le_next_fwd_s2,
    le_prev_fwd_s2,
    le_info_fwd_s2,
    le_sbe_fwd_s2,
    le_dbe_fwd_s2,
    le_entry_list_s2,
    le_next_fwd_s3,
    le_prev_fwd_s3,
    le_info_fwd_s3,
    le_sbe_fwd_s3,
    le_dbe_fwd_s3,
    le_entry_list_fwd_s3,
    le_hit_fwd_s3,
    le_next_fwd_s4,
    le_prev_fwd_s4,
    le_info_fwd_s4,
    le_sbe_fwd_s4,
    le_dbe_fwd_s4,
    le_entry_list_fwd_s4,
    le_hit_fwd_s4,
    le_entry_fwd_s4,
    le_entry_sbe_fwd_s4,
    le_entry_dbe_fwd_s4,
    le_source_fwd_s4,
    le_code_s1,
    le_node_s1,
    le_src_s2,
    le_code_s2,
    le_node_s2,
    le_list_s2,
    le_code_s3,
    le_node_s3,
    le_next_s3,
    le_prev_s3,
    le_info_s3,
    le_word_sbe_s3,
    le_word_dbe_s3,
    le_entry_list_s3,
    le_src_s4,
    le_code_s4,
    le_node_s4,
    le_list_s4,
    le_next_s4,
    le_prev_s4,
    le_info_s4,
    le_word_sbe_s4,
    le_word_dbe_s4,
    le_entry_list_s4,
    le_src_s5,
    le_code_s5,
    le_node_s5,
    le_gen_s5,
    le_list_s5,
    le_class_s5,
    le_key_s5,
    le_pair_s5,
    le_amend_s5,
    le_next_s5,
    le_prev_s5,
    le_info_s5,
    le_word_sbe_s5,
    le_word_dbe_s5,
    le_entry_list_s5,
    le_late_info_s5,
    le_entry_s5,
    le_entry_sbe_s5,
    le_entry_dbe_s5,
    le_source_entry_s5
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

  // issued and forwarded values
  input [SRC_W-1:0] le_src_s0;
  input [LOP_W-1:0] le_code_s0;
  input [NODE_AW-1:0] le_node_s0;
  input [GEN_W-1:0] le_gen_s0;
  input [LIST_W-1:0] le_list_s0;
  input [CLASS_W-1:0] le_class_s0;
  input [KEY_W-1:0] le_key_s0;
  input le_pair_s0;
  input le_amend_s0;

  input [NODE_AW-1:0] le_next_fwd_s2;
  input [NODE_AW-1:0] le_prev_fwd_s2;
  input [INFO_W-1:0] le_info_fwd_s2;
  input [2:0] le_sbe_fwd_s2;
  input [2:0] le_dbe_fwd_s2;
  input [LIST_W-1:0] le_entry_list_s2;

  input [NODE_AW-1:0] le_next_fwd_s3;
  input [NODE_AW-1:0] le_prev_fwd_s3;
  input [INFO_W-1:0] le_info_fwd_s3;
  input [2:0] le_sbe_fwd_s3;
  input [2:0] le_dbe_fwd_s3;
  input [LIST_W-1:0] le_entry_list_fwd_s3;
  input [2:0] le_hit_fwd_s3;

  input [NODE_AW-1:0] le_next_fwd_s4;
  input [NODE_AW-1:0] le_prev_fwd_s4;
  input [INFO_W-1:0] le_info_fwd_s4;
  input [2:0] le_sbe_fwd_s4;
  input [2:0] le_dbe_fwd_s4;
  input [LIST_W-1:0] le_entry_list_fwd_s4;
  input [2:0] le_hit_fwd_s4;
  input [ENTRY_W-1:0] le_entry_fwd_s4;
  input le_entry_sbe_fwd_s4;
  input le_entry_dbe_fwd_s4;
  input [ENTRY_W-1:0] le_source_fwd_s4;

  // stage registers
  output reg [LOP_W-1:0] le_code_s1;
  output reg [NODE_AW-1:0] le_node_s1;

  output reg [SRC_W-1:0] le_src_s2;
  output reg [LOP_W-1:0] le_code_s2;
  output reg [NODE_AW-1:0] le_node_s2;
  output reg [LIST_W-1:0] le_list_s2;

  output reg [LOP_W-1:0] le_code_s3;
  output reg [NODE_AW-1:0] le_node_s3;
  output reg [NODE_AW-1:0] le_next_s3;
  output reg [NODE_AW-1:0] le_prev_s3;
  output reg [INFO_W-1:0] le_info_s3;
  output reg [2:0] le_word_sbe_s3;
  output reg [2:0] le_word_dbe_s3;
  output reg [LIST_W-1:0] le_entry_list_s3;

  output reg [SRC_W-1:0] le_src_s4;
  output reg [LOP_W-1:0] le_code_s4;
  output reg [NODE_AW-1:0] le_node_s4;
  output reg [LIST_W-1:0] le_list_s4;
  output reg [NODE_AW-1:0] le_next_s4;
  output reg [NODE_AW-1:0] le_prev_s4;
  output reg [INFO_W-1:0] le_info_s4;
  output reg [2:0] le_word_sbe_s4;
  output reg [2:0] le_word_dbe_s4;
  output reg [LIST_W-1:0] le_entry_list_s4;

  output reg [SRC_W-1:0] le_src_s5;
  output reg [LOP_W-1:0] le_code_s5;
  output reg [NODE_AW-1:0] le_node_s5;
  output reg [GEN_W-1:0] le_gen_s5;
  output reg [LIST_W-1:0] le_list_s5;
  output reg [CLASS_W-1:0] le_class_s5;
  output reg [KEY_W-1:0] le_key_s5;
  output reg le_pair_s5;
  output reg le_amend_s5;
  output reg [NODE_AW-1:0] le_next_s5;
  output reg [NODE_AW-1:0] le_prev_s5;
  output reg [INFO_W-1:0] le_info_s5;
  output reg [2:0] le_word_sbe_s5;
  output reg [2:0] le_word_dbe_s5;
  output reg [LIST_W-1:0] le_entry_list_s5;
  output reg le_late_info_s5;
  output reg [ENTRY_W-1:0] le_entry_s5;
  output reg le_entry_sbe_s5;
  output reg le_entry_dbe_s5;
  output reg [ENTRY_W-1:0] le_source_entry_s5;

  // stage registers that only feed later stages
  reg [SRC_W-1:0] le_src_s1;
  reg [GEN_W-1:0] le_gen_s1;
  reg [LIST_W-1:0] le_list_s1;
  reg [CLASS_W-1:0] le_class_s1;
  reg [KEY_W-1:0] le_key_s1;
  reg le_pair_s1;
  reg le_amend_s1;

  reg [GEN_W-1:0] le_gen_s2;
  reg [CLASS_W-1:0] le_class_s2;
  reg [KEY_W-1:0] le_key_s2;
  reg le_pair_s2;
  reg le_amend_s2;

  reg [SRC_W-1:0] le_src_s3;
  reg [GEN_W-1:0] le_gen_s3;
  reg [LIST_W-1:0] le_list_s3;
  reg [CLASS_W-1:0] le_class_s3;
  reg [KEY_W-1:0] le_key_s3;
  reg le_pair_s3;
  reg le_amend_s3;

  reg [GEN_W-1:0] le_gen_s4;
  reg [CLASS_W-1:0] le_class_s4;
  reg [KEY_W-1:0] le_key_s4;
  reg le_pair_s4;
  reg le_amend_s4;
  reg le_late_info_s4;

  // Data registers are reset as well, so that every field is known out of
  // reset even where a valid bit already qualifies it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      le_src_s1 <= SRC_FE;
      le_code_s1 <= LOP_NOP;
      le_node_s1 <= {NODE_AW{1'b0}};
      le_gen_s1 <= {GEN_W{1'b0}};
      le_list_s1 <= {LIST_W{1'b0}};
      le_class_s1 <= {CLASS_W{1'b0}};
      le_key_s1 <= {KEY_W{1'b0}};
      le_pair_s1 <= 1'b0;
      le_amend_s1 <= 1'b0;

      le_src_s2 <= SRC_FE;
      le_code_s2 <= LOP_NOP;
      le_node_s2 <= {NODE_AW{1'b0}};
      le_gen_s2 <= {GEN_W{1'b0}};
      le_list_s2 <= {LIST_W{1'b0}};
      le_class_s2 <= {CLASS_W{1'b0}};
      le_key_s2 <= {KEY_W{1'b0}};
      le_pair_s2 <= 1'b0;
      le_amend_s2 <= 1'b0;

      le_src_s3 <= SRC_FE;
      le_code_s3 <= LOP_NOP;
      le_node_s3 <= {NODE_AW{1'b0}};
      le_gen_s3 <= {GEN_W{1'b0}};
      le_list_s3 <= {LIST_W{1'b0}};
      le_class_s3 <= {CLASS_W{1'b0}};
      le_key_s3 <= {KEY_W{1'b0}};
      le_pair_s3 <= 1'b0;
      le_amend_s3 <= 1'b0;
      le_next_s3 <= {NODE_AW{1'b0}};
      le_prev_s3 <= {NODE_AW{1'b0}};
      le_info_s3 <= {INFO_W{1'b0}};
      le_word_sbe_s3 <= 3'b000;
      le_word_dbe_s3 <= 3'b000;
      le_entry_list_s3 <= {LIST_W{1'b0}};

      le_src_s4 <= SRC_FE;
      le_code_s4 <= LOP_NOP;
      le_node_s4 <= {NODE_AW{1'b0}};
      le_gen_s4 <= {GEN_W{1'b0}};
      le_list_s4 <= {LIST_W{1'b0}};
      le_class_s4 <= {CLASS_W{1'b0}};
      le_key_s4 <= {KEY_W{1'b0}};
      le_pair_s4 <= 1'b0;
      le_amend_s4 <= 1'b0;
      le_next_s4 <= {NODE_AW{1'b0}};
      le_prev_s4 <= {NODE_AW{1'b0}};
      le_info_s4 <= {INFO_W{1'b0}};
      le_word_sbe_s4 <= 3'b000;
      le_word_dbe_s4 <= 3'b000;
      le_entry_list_s4 <= {LIST_W{1'b0}};
      le_late_info_s4 <= 1'b0;

      le_src_s5 <= SRC_FE;
      le_code_s5 <= LOP_NOP;
      le_node_s5 <= {NODE_AW{1'b0}};
      le_gen_s5 <= {GEN_W{1'b0}};
      le_list_s5 <= {LIST_W{1'b0}};
      le_class_s5 <= {CLASS_W{1'b0}};
      le_key_s5 <= {KEY_W{1'b0}};
      le_pair_s5 <= 1'b0;
      le_amend_s5 <= 1'b0;
      le_next_s5 <= {NODE_AW{1'b0}};
      le_prev_s5 <= {NODE_AW{1'b0}};
      le_info_s5 <= {INFO_W{1'b0}};
      le_word_sbe_s5 <= 3'b000;
      le_word_dbe_s5 <= 3'b000;
      le_entry_list_s5 <= {LIST_W{1'b0}};
      le_late_info_s5 <= 1'b0;
      le_entry_s5 <= {ENTRY_W{1'b0}};
      le_entry_sbe_s5 <= 1'b0;
      le_entry_dbe_s5 <= 1'b0;
      le_source_entry_s5 <= {ENTRY_W{1'b0}};


    end else begin
      // S0 to S1
      le_src_s1 <= le_src_s0;
      le_code_s1 <= le_code_s0;
      le_node_s1 <= le_node_s0;
      le_gen_s1 <= le_gen_s0;
      le_list_s1 <= le_list_s0;
      le_class_s1 <= le_class_s0;
      le_key_s1 <= le_key_s0;
      le_pair_s1 <= le_pair_s0;
      le_amend_s1 <= le_amend_s0;

      // S1 to S2
      le_src_s2 <= le_src_s1;
      le_code_s2 <= le_code_s1;
      le_node_s2 <= le_node_s1;
      le_gen_s2 <= le_gen_s1;
      le_list_s2 <= le_list_s1;
      le_class_s2 <= le_class_s1;
      le_key_s2 <= le_key_s1;
      le_pair_s2 <= le_pair_s1;
      le_amend_s2 <= le_amend_s1;

      // S2 to S3
      le_src_s3 <= le_src_s2;
      le_code_s3 <= le_code_s2;
      le_node_s3 <= le_node_s2;
      le_gen_s3 <= le_gen_s2;
      le_list_s3 <= le_list_s2;
      le_class_s3 <= le_class_s2;
      le_key_s3 <= le_key_s2;
      le_pair_s3 <= le_pair_s2;
      le_amend_s3 <= le_amend_s2;
      le_next_s3 <= le_next_fwd_s2;
      le_prev_s3 <= le_prev_fwd_s2;
      le_info_s3 <= le_info_fwd_s2;
      le_word_sbe_s3 <= le_sbe_fwd_s2;
      le_word_dbe_s3 <= le_dbe_fwd_s2;
      le_entry_list_s3 <= le_entry_list_s2;

      // S3 to S4
      le_src_s4 <= le_src_s3;
      le_code_s4 <= le_code_s3;
      le_node_s4 <= le_node_s3;
      le_gen_s4 <= le_gen_s3;
      le_list_s4 <= le_list_s3;
      le_class_s4 <= le_class_s3;
      le_key_s4 <= le_key_s3;
      le_pair_s4 <= le_pair_s3;
      le_amend_s4 <= le_amend_s3;
      le_next_s4 <= le_next_fwd_s3;
      le_prev_s4 <= le_prev_fwd_s3;
      le_info_s4 <= le_info_fwd_s3;
      le_word_sbe_s4 <= le_sbe_fwd_s3;
      le_word_dbe_s4 <= le_dbe_fwd_s3;
      le_entry_list_s4 <= le_entry_list_fwd_s3;
      le_late_info_s4 <= le_hit_fwd_s3[NS_INFO];

      // S4 to S5
      le_src_s5 <= le_src_s4;
      le_code_s5 <= le_code_s4;
      le_node_s5 <= le_node_s4;
      le_gen_s5 <= le_gen_s4;
      le_list_s5 <= le_list_s4;
      le_class_s5 <= le_class_s4;
      le_key_s5 <= le_key_s4;
      le_pair_s5 <= le_pair_s4;
      le_amend_s5 <= le_amend_s4;
      le_next_s5 <= le_next_fwd_s4;
      le_prev_s5 <= le_prev_fwd_s4;
      le_info_s5 <= le_info_fwd_s4;
      le_word_sbe_s5 <= le_sbe_fwd_s4;
      le_word_dbe_s5 <= le_dbe_fwd_s4;
      le_entry_list_s5 <= le_entry_list_fwd_s4;
      le_late_info_s5 <= le_late_info_s4 | le_hit_fwd_s4[NS_INFO];
      le_entry_s5 <= le_entry_fwd_s4;
      le_entry_sbe_s5 <= le_entry_sbe_fwd_s4;
      le_entry_dbe_s5 <= le_entry_dbe_fwd_s4;
      le_source_entry_s5 <= le_source_fwd_s4;
    end
  end

endmodule
