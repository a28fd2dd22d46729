// Write record, P6 and the retired record behind it.
// The P5 decision is registered as the P6 write to the RAMs and registers,
// and kept one cycle longer as the retired record, which P2 and P4 apply
// because a read at the edge of a write returns the old word.
module mg_list_write_record (
    clk,
    rst_n,
    next_we_p5,
    next_addr_p5,
    next_data_p5,
    prev_we_p5,
    prev_addr_p5,
    prev_data_p5,
    info_we_p5,
    info_addr_p5,
    info_data_p5,
    st_en_p5,
    st_list_p5,
    st_entry_p5,
    st_kind_p5,
    st_reg_p5,
    co_we_p5,
    co_reg_p5,
    co_list_p5,
    co_entry_p5,
    next_we_p6,
    next_addr_p6,
    next_data_p6,
    prev_we_p6,
    prev_addr_p6,
    prev_data_p6,
    info_we_p6,
    info_addr_p6,
    info_data_p6,
    st_en_p6,
    st_list_p6,
    st_entry_p6,
    st_kind_p6,
    st_reg_p6,
    co_we_p6,
    co_reg_p6,
    co_list_p6,
    co_entry_p6,
    next_we_p7,
    next_addr_p7,
    next_data_p7,
    prev_we_p7,
    prev_addr_p7,
    prev_data_p7,
    info_we_p7,
    info_addr_p7,
    info_data_p7,
    st_en_p7,
    st_list_p7,
    st_entry_p7,
    co_we_p7,
    co_list_p7,
    co_entry_p7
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

  // P5 decision
  input next_we_p5;
  input [NODE_AW-1:0] next_addr_p5;
  input [NODE_AW-1:0] next_data_p5;
  input prev_we_p5;
  input [NODE_AW-1:0] prev_addr_p5;
  input [NODE_AW-1:0] prev_data_p5;
  input info_we_p5;
  input [NODE_AW-1:0] info_addr_p5;
  input [INFO_W-1:0] info_data_p5;
  input st_en_p5;
  input [LIST_W-1:0] st_list_p5;
  input [ENTRY_W-1:0] st_entry_p5;
  input [1:0] st_kind_p5;
  input st_reg_p5;
  input co_we_p5;
  input co_reg_p5;
  input [LIST_W-1:0] co_list_p5;
  input [ENTRY_W-1:0] co_entry_p5;

  // P6 write
  output reg next_we_p6;
  output reg [NODE_AW-1:0] next_addr_p6;
  output reg [NODE_AW-1:0] next_data_p6;
  output reg prev_we_p6;
  output reg [NODE_AW-1:0] prev_addr_p6;
  output reg [NODE_AW-1:0] prev_data_p6;
  output reg info_we_p6;
  output reg [NODE_AW-1:0] info_addr_p6;
  output reg [INFO_W-1:0] info_data_p6;
  output reg st_en_p6;
  output reg [LIST_W-1:0] st_list_p6;
  output reg [ENTRY_W-1:0] st_entry_p6;
  output reg [1:0] st_kind_p6;
  output reg st_reg_p6;
  output reg co_we_p6;
  output reg co_reg_p6;
  output reg [LIST_W-1:0] co_list_p6;
  output reg [ENTRY_W-1:0] co_entry_p6;

  // retired record
  output reg next_we_p7;
  output reg [NODE_AW-1:0] next_addr_p7;
  output reg [NODE_AW-1:0] next_data_p7;
  output reg prev_we_p7;
  output reg [NODE_AW-1:0] prev_addr_p7;
  output reg [NODE_AW-1:0] prev_data_p7;
  output reg info_we_p7;
  output reg [NODE_AW-1:0] info_addr_p7;
  output reg [INFO_W-1:0] info_data_p7;
  output reg st_en_p7;
  output reg [LIST_W-1:0] st_list_p7;
  output reg [ENTRY_W-1:0] st_entry_p7;
  output reg co_we_p7;
  output reg [LIST_W-1:0] co_list_p7;
  output reg [ENTRY_W-1:0] co_entry_p7;

  // Data registers are reset as well, so that every field is known out of
  // reset even where an enable already qualifies it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_we_p6 <= 1'b0;
      next_addr_p6 <= {NODE_AW{1'b0}};
      next_data_p6 <= {NODE_AW{1'b0}};
      prev_we_p6 <= 1'b0;
      prev_addr_p6 <= {NODE_AW{1'b0}};
      prev_data_p6 <= {NODE_AW{1'b0}};
      info_we_p6 <= 1'b0;
      info_addr_p6 <= {NODE_AW{1'b0}};
      info_data_p6 <= {INFO_W{1'b0}};
      st_en_p6 <= 1'b0;
      st_list_p6 <= {LIST_W{1'b0}};
      st_entry_p6 <= {ENTRY_W{1'b0}};
      st_kind_p6 <= ST_WR_NORMAL;
      st_reg_p6 <= 1'b0;
      co_we_p6 <= 1'b0;
      co_reg_p6 <= 1'b0;
      co_list_p6 <= {LIST_W{1'b0}};
      co_entry_p6 <= {ENTRY_W{1'b0}};
      next_we_p7 <= 1'b0;
      next_addr_p7 <= {NODE_AW{1'b0}};
      next_data_p7 <= {NODE_AW{1'b0}};
      prev_we_p7 <= 1'b0;
      prev_addr_p7 <= {NODE_AW{1'b0}};
      prev_data_p7 <= {NODE_AW{1'b0}};
      info_we_p7 <= 1'b0;
      info_addr_p7 <= {NODE_AW{1'b0}};
      info_data_p7 <= {INFO_W{1'b0}};
      st_en_p7 <= 1'b0;
      st_list_p7 <= {LIST_W{1'b0}};
      st_entry_p7 <= {ENTRY_W{1'b0}};
      co_we_p7 <= 1'b0;
      co_list_p7 <= {LIST_W{1'b0}};
      co_entry_p7 <= {ENTRY_W{1'b0}};
    end else begin
      next_we_p6 <= next_we_p5;
      next_addr_p6 <= next_addr_p5;
      next_data_p6 <= next_data_p5;
      prev_we_p6 <= prev_we_p5;
      prev_addr_p6 <= prev_addr_p5;
      prev_data_p6 <= prev_data_p5;
      info_we_p6 <= info_we_p5;
      info_addr_p6 <= info_addr_p5;
      info_data_p6 <= info_data_p5;
      st_en_p6 <= st_en_p5;
      st_list_p6 <= st_list_p5;
      st_entry_p6 <= st_entry_p5;
      st_kind_p6 <= st_kind_p5;
      st_reg_p6 <= st_reg_p5;
      co_we_p6 <= co_we_p5;
      co_reg_p6 <= co_reg_p5;
      co_list_p6 <= co_list_p5;
      co_entry_p6 <= co_entry_p5;
      next_we_p7 <= next_we_p6;
      next_addr_p7 <= next_addr_p6;
      next_data_p7 <= next_data_p6;
      prev_we_p7 <= prev_we_p6;
      prev_addr_p7 <= prev_addr_p6;
      prev_data_p7 <= prev_data_p6;
      info_we_p7 <= info_we_p6;
      info_addr_p7 <= info_addr_p6;
      info_data_p7 <= info_data_p6;
      st_en_p7 <= st_en_p6;
      st_list_p7 <= st_list_p6;
      st_entry_p7 <= st_entry_p6;
      co_we_p7 <= co_we_p6;
      co_list_p7 <= co_list_p6;
      co_entry_p7 <= co_entry_p6;
    end
  end

endmodule
