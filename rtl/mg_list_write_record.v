// Write record, S6 and the retired record behind it.
// The S5 decision is registered as the S6 write to the RAMs and registers,
// and kept one cycle longer as the retired record, which S2 and S4 apply
// because a read at the edge of a write returns the old word.
module mg_list_write_record (
    clk,
    rst_n,
    le_next_we_s5,
    le_next_addr_s5,
    le_next_data_s5,
    le_prev_we_s5,
    le_prev_addr_s5,
    le_prev_data_s5,
    le_info_we_s5,
    le_info_addr_s5,
    le_info_data_s5,
    le_st_en_s5,
    le_st_list_s5,
    le_st_entry_s5,
    le_st_kind_s5,
    le_st_reg_s5,
    le_co_we_s5,
    le_co_reg_s5,
    le_co_list_s5,
    le_co_entry_s5,
    le_next_we_s6,
    le_next_addr_s6,
    le_next_data_s6,
    le_prev_we_s6,
    le_prev_addr_s6,
    le_prev_data_s6,
    le_info_we_s6,
    le_info_addr_s6,
    le_info_data_s6,
    le_st_en_s6,
    le_st_list_s6,
    le_st_entry_s6,
    le_st_kind_s6,
    le_st_reg_s6,
    le_co_we_s6,
    le_co_reg_s6,
    le_co_list_s6,
    le_co_entry_s6,
    le_next_we_s7,
    le_next_addr_s7,
    le_next_data_s7,
    le_prev_we_s7,
    le_prev_addr_s7,
    le_prev_data_s7,
    le_info_we_s7,
    le_info_addr_s7,
    le_info_data_s7,
    le_st_en_s7,
    le_st_list_s7,
    le_st_entry_s7,
    le_co_we_s7,
    le_co_list_s7,
    le_co_entry_s7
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

  // S5 decision
  input le_next_we_s5;
  input [NODE_AW-1:0] le_next_addr_s5;
  input [NODE_AW-1:0] le_next_data_s5;
  input le_prev_we_s5;
  input [NODE_AW-1:0] le_prev_addr_s5;
  input [NODE_AW-1:0] le_prev_data_s5;
  input le_info_we_s5;
  input [NODE_AW-1:0] le_info_addr_s5;
  input [INFO_W-1:0] le_info_data_s5;
  input le_st_en_s5;
  input [LIST_W-1:0] le_st_list_s5;
  input [ENTRY_W-1:0] le_st_entry_s5;
  input [1:0] le_st_kind_s5;
  input le_st_reg_s5;
  input le_co_we_s5;
  input le_co_reg_s5;
  input [LIST_W-1:0] le_co_list_s5;
  input [ENTRY_W-1:0] le_co_entry_s5;

  // S6 write
  output reg le_next_we_s6;
  output reg [NODE_AW-1:0] le_next_addr_s6;
  output reg [NODE_AW-1:0] le_next_data_s6;
  output reg le_prev_we_s6;
  output reg [NODE_AW-1:0] le_prev_addr_s6;
  output reg [NODE_AW-1:0] le_prev_data_s6;
  output reg le_info_we_s6;
  output reg [NODE_AW-1:0] le_info_addr_s6;
  output reg [INFO_W-1:0] le_info_data_s6;
  output reg le_st_en_s6;
  output reg [LIST_W-1:0] le_st_list_s6;
  output reg [ENTRY_W-1:0] le_st_entry_s6;
  output reg [1:0] le_st_kind_s6;
  output reg le_st_reg_s6;
  output reg le_co_we_s6;
  output reg le_co_reg_s6;
  output reg [LIST_W-1:0] le_co_list_s6;
  output reg [ENTRY_W-1:0] le_co_entry_s6;

  // retired record
  output reg le_next_we_s7;
  output reg [NODE_AW-1:0] le_next_addr_s7;
  output reg [NODE_AW-1:0] le_next_data_s7;
  output reg le_prev_we_s7;
  output reg [NODE_AW-1:0] le_prev_addr_s7;
  output reg [NODE_AW-1:0] le_prev_data_s7;
  output reg le_info_we_s7;
  output reg [NODE_AW-1:0] le_info_addr_s7;
  output reg [INFO_W-1:0] le_info_data_s7;
  output reg le_st_en_s7;
  output reg [LIST_W-1:0] le_st_list_s7;
  output reg [ENTRY_W-1:0] le_st_entry_s7;
  output reg le_co_we_s7;
  output reg [LIST_W-1:0] le_co_list_s7;
  output reg [ENTRY_W-1:0] le_co_entry_s7;

  // Data registers are reset as well, so that every field is known out of
  // reset even where an enable already qualifies it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      le_next_we_s6 <= 1'b0;
      le_next_addr_s6 <= {NODE_AW{1'b0}};
      le_next_data_s6 <= {NODE_AW{1'b0}};
      le_prev_we_s6 <= 1'b0;
      le_prev_addr_s6 <= {NODE_AW{1'b0}};
      le_prev_data_s6 <= {NODE_AW{1'b0}};
      le_info_we_s6 <= 1'b0;
      le_info_addr_s6 <= {NODE_AW{1'b0}};
      le_info_data_s6 <= {INFO_W{1'b0}};
      le_st_en_s6 <= 1'b0;
      le_st_list_s6 <= {LIST_W{1'b0}};
      le_st_entry_s6 <= {ENTRY_W{1'b0}};
      le_st_kind_s6 <= ST_WR_NORMAL;
      le_st_reg_s6 <= 1'b0;
      le_co_we_s6 <= 1'b0;
      le_co_reg_s6 <= 1'b0;
      le_co_list_s6 <= {LIST_W{1'b0}};
      le_co_entry_s6 <= {ENTRY_W{1'b0}};
      le_next_we_s7 <= 1'b0;
      le_next_addr_s7 <= {NODE_AW{1'b0}};
      le_next_data_s7 <= {NODE_AW{1'b0}};
      le_prev_we_s7 <= 1'b0;
      le_prev_addr_s7 <= {NODE_AW{1'b0}};
      le_prev_data_s7 <= {NODE_AW{1'b0}};
      le_info_we_s7 <= 1'b0;
      le_info_addr_s7 <= {NODE_AW{1'b0}};
      le_info_data_s7 <= {INFO_W{1'b0}};
      le_st_en_s7 <= 1'b0;
      le_st_list_s7 <= {LIST_W{1'b0}};
      le_st_entry_s7 <= {ENTRY_W{1'b0}};
      le_co_we_s7 <= 1'b0;
      le_co_list_s7 <= {LIST_W{1'b0}};
      le_co_entry_s7 <= {ENTRY_W{1'b0}};
    end else begin
      le_next_we_s6 <= le_next_we_s5;
      le_next_addr_s6 <= le_next_addr_s5;
      le_next_data_s6 <= le_next_data_s5;
      le_prev_we_s6 <= le_prev_we_s5;
      le_prev_addr_s6 <= le_prev_addr_s5;
      le_prev_data_s6 <= le_prev_data_s5;
      le_info_we_s6 <= le_info_we_s5;
      le_info_addr_s6 <= le_info_addr_s5;
      le_info_data_s6 <= le_info_data_s5;
      le_st_en_s6 <= le_st_en_s5;
      le_st_list_s6 <= le_st_list_s5;
      le_st_entry_s6 <= le_st_entry_s5;
      le_st_kind_s6 <= le_st_kind_s5;
      le_st_reg_s6 <= le_st_reg_s5;
      le_co_we_s6 <= le_co_we_s5;
      le_co_reg_s6 <= le_co_reg_s5;
      le_co_list_s6 <= le_co_list_s5;
      le_co_entry_s6 <= le_co_entry_s5;
      le_next_we_s7 <= le_next_we_s6;
      le_next_addr_s7 <= le_next_addr_s6;
      le_next_data_s7 <= le_next_data_s6;
      le_prev_we_s7 <= le_prev_we_s6;
      le_prev_addr_s7 <= le_prev_addr_s6;
      le_prev_data_s7 <= le_prev_data_s6;
      le_info_we_s7 <= le_info_we_s6;
      le_info_addr_s7 <= le_info_addr_s6;
      le_info_data_s7 <= le_info_data_s6;
      le_st_en_s7 <= le_st_en_s6;
      le_st_list_s7 <= le_st_list_s6;
      le_st_entry_s7 <= le_st_entry_s6;
      le_co_we_s7 <= le_co_we_s6;
      le_co_list_s7 <= le_co_list_s6;
      le_co_entry_s7 <= le_co_entry_s6;
    end
  end

endmodule
