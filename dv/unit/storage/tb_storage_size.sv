// Storage units of one size with fixed-width ports for the unit testbench

// The harness ports are wider than most sizes use.
/* verilator lint_off UNUSEDSIGNAL */
module tb_storage_size #(
    parameter NODE_AW   = 16,
    parameter L0_BITS   = 8,
    parameter L1_BITS   = 6,
    parameter L2_BITS   = 6,
    parameter L3_BITS   = 6,
    parameter POOL_BITS = 6
) (
    input logic clk,
    input logic rst_n,

    // node store
    input logic ns_rd_en,
    input logic [15:0] ns_rd_node,
    output logic [31:0] ns_next_code,
    output logic [31:0] ns_prev_code,
    output logic [63:0] ns_info_code,
    output logic [15:0] ns_decoded_next,
    output logic [15:0] ns_decoded_prev,
    output logic [63:0] ns_decoded_info,
    output logic [2:0] ns_decoded_sbe,
    output logic [2:0] ns_decoded_dbe,
    input logic ns_next_we,
    input logic [15:0] ns_next_addr,
    input logic [15:0] ns_next_data,
    input logic ns_prev_we,
    input logic [15:0] ns_prev_addr,
    input logic [15:0] ns_prev_data,
    input logic ns_info_we,
    input logic [15:0] ns_info_addr,
    input logic [63:0] ns_info_data,

    // slot table
    input logic st_rd_en,
    input logic [15:0] st_rd_list,
    output logic [63:0] st_entry,
    output logic st_sbe,
    output logic st_dbe,
    input logic st_wr_en,
    input logic [15:0] st_wr_list,
    input logic [63:0] st_wr_entry,
    input logic [1:0] st_wr_kind,
    input logic st_wr_reg,
    output logic [1:0] st_co_valid,
    output logic [31:0] st_co_list,
    output logic [63:0] st_co_entry0,
    output logic [63:0] st_co_entry1,
    input logic st_co_we,
    input logic st_co_reg,
    input logic [63:0] st_co_wentry,
    input logic st_fns_req,
    input logic [1:0] st_fns_level,
    input logic [7:0] st_fns_start,
    output logic st_fns_valid,
    output logic st_fns_found,
    output logic [7:0] st_fns_index,

    // standalone find-next-set
    input logic fn_req,
    input logic [1:0] fn_level,
    input logic [7:0] fn_start,
    input logic [255:0] fn_map0,
    input logic [63:0] fn_map1,
    input logic [63:0] fn_map2,
    input logic [63:0] fn_map3,
    output logic fn_valid,
    output logic fn_found,
    output logic [7:0] fn_index,

    // codecs for the pointer, info and entry widths
    input logic [63:0] sd_data[3],
    output logic [63:0] sd_code[3],
    input logic [63:0] sd_code_in[3],
    output logic [63:0] sd_dec[3],
    output logic [2:0] sd_sbe,
    output logic [2:0] sd_dbe
);
  localparam SESS_BITS = 3;
  localparam DATE_BITS = 5;
  localparam WIN_BITS = 5;

  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  mg_node_store #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS)
  ) u_node_store (
      .clk(clk),
      .rst_n(rst_n),
      .le_ns_rd_en(ns_rd_en),
      .le_ns_rd_node(ns_rd_node[NODE_AW-1:0]),
      .ns_next_code(ns_next_code[PTR_CODE_W-1:0]),
      .ns_prev_code(ns_prev_code[PTR_CODE_W-1:0]),
      .ns_info_code(ns_info_code[INFO_CODE_W-1:0]),
      .le_ns_next_we(ns_next_we),
      .le_ns_next_addr(ns_next_addr[NODE_AW-1:0]),
      .le_ns_next_data(ns_next_data[NODE_AW-1:0]),
      .le_ns_prev_we(ns_prev_we),
      .le_ns_prev_addr(ns_prev_addr[NODE_AW-1:0]),
      .le_ns_prev_data(ns_prev_data[NODE_AW-1:0]),
      .le_ns_info_we(ns_info_we),
      .le_ns_info_addr(ns_info_addr[NODE_AW-1:0]),
      .le_ns_info_data(ns_info_data[INFO_W-1:0])
  );

  assign ns_next_code[31:PTR_CODE_W]  = '0;
  assign ns_prev_code[31:PTR_CODE_W]  = '0;
  assign ns_info_code[63:INFO_CODE_W] = '0;

  // The node store gives code words, so the harness decodes them the way S2
  // of the list engine does.
  mg_secded_dec #(
      .DATA_W(NODE_AW)
  ) u_next_dec (
      .code(ns_next_code[PTR_CODE_W-1:0]),
      .data(ns_decoded_next[NODE_AW-1:0]),
      .single_err(ns_decoded_sbe[NS_NEXT]),
      .double_err(ns_decoded_dbe[NS_NEXT])
  );

  mg_secded_dec #(
      .DATA_W(NODE_AW)
  ) u_prev_dec (
      .code(ns_prev_code[PTR_CODE_W-1:0]),
      .data(ns_decoded_prev[NODE_AW-1:0]),
      .single_err(ns_decoded_sbe[NS_PREV]),
      .double_err(ns_decoded_dbe[NS_PREV])
  );

  mg_secded_dec #(
      .DATA_W(INFO_W)
  ) u_info_dec (
      .code(ns_info_code[INFO_CODE_W-1:0]),
      .data(ns_decoded_info[INFO_W-1:0]),
      .single_err(ns_decoded_sbe[NS_INFO]),
      .double_err(ns_decoded_dbe[NS_INFO])
  );

  if (NODE_AW < 16) begin : g_node_pad
    assign ns_decoded_next[15:NODE_AW] = '0;
    assign ns_decoded_prev[15:NODE_AW] = '0;
  end
  assign ns_decoded_info[63:INFO_W] = '0;

  wire [ CO_COUNT*LIST_W-1:0] co_list;
  wire [CO_COUNT*ENTRY_W-1:0] co_entry;

  mg_slot_table #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS)
  ) u_slot_table (
      .clk(clk),
      .rst_n(rst_n),
      .le_st_rd_en(st_rd_en),
      .le_st_rd_list(st_rd_list[LIST_W-1:0]),
      .st_entry(st_entry[ENTRY_W-1:0]),
      .st_sbe(st_sbe),
      .st_dbe(st_dbe),
      .le_st_wr_en(st_wr_en),
      .le_st_wr_list(st_wr_list[LIST_W-1:0]),
      .le_st_wr_entry(st_wr_entry[ENTRY_W-1:0]),
      .le_st_wr_kind(st_wr_kind),
      .le_st_wr_reg(st_wr_reg),
      .st_co_valid(st_co_valid),
      .st_co_list(co_list),
      .st_co_entry(co_entry),
      .le_st_co_we(st_co_we),
      .le_st_co_reg(st_co_reg),
      .le_st_co_entry(st_co_wentry[ENTRY_W-1:0]),
      .te_st_fns_req(st_fns_req),
      .te_st_fns_level(st_fns_level),
      .te_st_fns_start(st_fns_start[L0_BITS-1:0]),
      .st_fns_valid(st_fns_valid),
      .st_fns_found(st_fns_found),
      .st_fns_index(st_fns_index[L0_BITS-1:0])
  );

  assign st_entry[63:ENTRY_W] = '0;
  assign st_co_entry0 = 64'(co_entry[0+:ENTRY_W]);
  assign st_co_entry1 = 64'(co_entry[ENTRY_W+:ENTRY_W]);
  for (genvar r = 0; r < CO_COUNT; r++) begin : g_co
    assign st_co_list[r*16+:16] = 16'(co_list[r*LIST_W+:LIST_W]);
  end

  mg_fns #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS)
  ) u_fns (
      .clk(clk),
      .rst_n(rst_n),
      .te_st_fns_req(fn_req),
      .te_st_fns_level(fn_level),
      .te_st_fns_start(fn_start[L0_BITS-1:0]),
      .st_fns_map0(fn_map0[L0_SLOTS-1:0]),
      .st_fns_map1(fn_map1[L1_SLOTS-1:0]),
      .st_fns_map2(fn_map2[L2_SLOTS-1:0]),
      .st_fns_map3(fn_map3[L3_SLOTS-1:0]),
      .st_fns_valid(fn_valid),
      .st_fns_found(fn_found),
      .st_fns_index(fn_index[L0_BITS-1:0])
  );

  if (L0_BITS < 8) begin : g_index_pad
    assign st_fns_index[7:L0_BITS] = '0;
    assign fn_index[7:L0_BITS] = '0;
  end

  // codecs
  localparam int SD_W[3] = '{NODE_AW, INFO_W, ENTRY_W};

  for (genvar k = 0; k < 3; k++) begin : g_codec
    localparam DW = SD_W[k];
    localparam CW = DW + mg_secded_checks(DW);

    mg_secded_enc #(
        .DATA_W(DW)
    ) u_enc (
        .data(sd_data[k][DW-1:0]),
        .code(sd_code[k][CW-1:0])
    );

    mg_secded_dec #(
        .DATA_W(DW)
    ) u_dec (
        .code(sd_code_in[k][CW-1:0]),
        .data(sd_dec[k][DW-1:0]),
        .single_err(sd_sbe[k]),
        .double_err(sd_dbe[k])
    );

    assign sd_code[k][63:CW] = '0;
    assign sd_dec[k][63:DW]  = '0;
  end
endmodule
