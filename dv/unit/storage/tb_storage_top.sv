// Unit testbench top: storage units at full and small size, plus RAM geometries

// The harness ports are wider than most sizes use.
/* verilator lint_off UNUSEDSIGNAL */
module tb_storage_top (
    input logic clk,
    input logic rst_n,

    input logic ns_rd_en[2],
    input logic [15:0] ns_rd_node[2],
    output logic [31:0] ns_next_code[2],
    output logic [31:0] ns_prev_code[2],
    output logic [63:0] ns_info_code[2],
    output logic [15:0] ns_decoded_next[2],
    output logic [15:0] ns_decoded_prev[2],
    output logic [63:0] ns_decoded_info[2],
    output logic [2:0] ns_decoded_sbe[2],
    output logic [2:0] ns_decoded_dbe[2],
    input logic ns_next_we[2],
    input logic [15:0] ns_next_addr[2],
    input logic [15:0] ns_next_data[2],
    input logic ns_prev_we[2],
    input logic [15:0] ns_prev_addr[2],
    input logic [15:0] ns_prev_data[2],
    input logic ns_info_we[2],
    input logic [15:0] ns_info_addr[2],
    input logic [63:0] ns_info_data[2],

    input logic st_rd_en[2],
    input logic [15:0] st_rd_list[2],
    output logic [63:0] st_entry[2],
    output logic st_sbe[2],
    output logic st_dbe[2],
    input logic st_wr_en[2],
    input logic [15:0] st_wr_list[2],
    input logic [63:0] st_wr_entry[2],
    input logic [1:0] st_wr_kind[2],
    input logic st_wr_reg[2],
    output logic [1:0] st_co_valid[2],
    output logic [31:0] st_co_list[2],
    output logic [63:0] st_co_entry0[2],
    output logic [63:0] st_co_entry1[2],
    input logic st_co_we[2],
    input logic st_co_reg[2],
    input logic [63:0] st_co_wentry[2],
    input logic st_fns_req[2],
    input logic [1:0] st_fns_level[2],
    input logic [7:0] st_fns_start[2],
    output logic st_fns_valid[2],
    output logic st_fns_found[2],
    output logic [7:0] st_fns_index[2],

    input logic fn_req[2],
    input logic [1:0] fn_level[2],
    input logic [7:0] fn_start[2],
    input logic [255:0] fn_map0[2],
    input logic [63:0] fn_map1[2],
    input logic [63:0] fn_map2[2],
    input logic [63:0] fn_map3[2],
    output logic fn_valid[2],
    output logic fn_found[2],
    output logic [7:0] fn_index[2],

    input logic [63:0] sd_data[8],
    output logic [63:0] sd_code[8],
    input logic [63:0] sd_code_in[8],
    output logic [63:0] sd_dec[8],
    output logic [2:0] sd_sbe[2],
    output logic [2:0] sd_dbe[2],
    output logic [1:0] sdl_sbe,
    output logic [1:0] sdl_dbe,

    // RAM geometries share one request stream
    input logic ram_rd_en,
    input logic [15:0] ram_rd_addr,
    input logic ram_wr_en,
    input logic [15:0] ram_wr_addr,
    input logic [159:0] ram_wr_data,
    output logic [159:0] ram_rd_data[6]
);
  `include "mg_func.vh"

  for (genvar z = 0; z < 2; z++) begin : g_size
    localparam NODE_AW = (z == 0) ? 16 : 4;
    localparam LEVEL_BITS = (z == 0) ? 6 : 2;
    localparam L0_BITS = (z == 0) ? 8 : 2;
    localparam POOL_BITS = (z == 0) ? 6 : 3;

    tb_storage_size #(
        .NODE_AW  (NODE_AW),
        .L0_BITS  (L0_BITS),
        .L1_BITS  (LEVEL_BITS),
        .L2_BITS  (LEVEL_BITS),
        .L3_BITS  (LEVEL_BITS),
        .POOL_BITS(POOL_BITS)
    ) u_size (
        .clk(clk),
        .rst_n(rst_n),
        .ns_rd_en(ns_rd_en[z]),
        .ns_rd_node(ns_rd_node[z]),
        .ns_next_code(ns_next_code[z]),
        .ns_prev_code(ns_prev_code[z]),
        .ns_info_code(ns_info_code[z]),
        .ns_decoded_next(ns_decoded_next[z]),
        .ns_decoded_prev(ns_decoded_prev[z]),
        .ns_decoded_info(ns_decoded_info[z]),
        .ns_decoded_sbe(ns_decoded_sbe[z]),
        .ns_decoded_dbe(ns_decoded_dbe[z]),
        .ns_next_we(ns_next_we[z]),
        .ns_next_addr(ns_next_addr[z]),
        .ns_next_data(ns_next_data[z]),
        .ns_prev_we(ns_prev_we[z]),
        .ns_prev_addr(ns_prev_addr[z]),
        .ns_prev_data(ns_prev_data[z]),
        .ns_info_we(ns_info_we[z]),
        .ns_info_addr(ns_info_addr[z]),
        .ns_info_data(ns_info_data[z]),
        .st_rd_en(st_rd_en[z]),
        .st_rd_list(st_rd_list[z]),
        .st_entry(st_entry[z]),
        .st_sbe(st_sbe[z]),
        .st_dbe(st_dbe[z]),
        .st_wr_en(st_wr_en[z]),
        .st_wr_list(st_wr_list[z]),
        .st_wr_entry(st_wr_entry[z]),
        .st_wr_kind(st_wr_kind[z]),
        .st_wr_reg(st_wr_reg[z]),
        .st_co_valid(st_co_valid[z]),
        .st_co_list(st_co_list[z]),
        .st_co_entry0(st_co_entry0[z]),
        .st_co_entry1(st_co_entry1[z]),
        .st_co_we(st_co_we[z]),
        .st_co_reg(st_co_reg[z]),
        .st_co_wentry(st_co_wentry[z]),
        .st_fns_req(st_fns_req[z]),
        .st_fns_level(st_fns_level[z]),
        .st_fns_start(st_fns_start[z]),
        .st_fns_valid(st_fns_valid[z]),
        .st_fns_found(st_fns_found[z]),
        .st_fns_index(st_fns_index[z]),
        .fn_req(fn_req[z]),
        .fn_level(fn_level[z]),
        .fn_start(fn_start[z]),
        .fn_map0(fn_map0[z]),
        .fn_map1(fn_map1[z]),
        .fn_map2(fn_map2[z]),
        .fn_map3(fn_map3[z]),
        .fn_valid(fn_valid[z]),
        .fn_found(fn_found[z]),
        .fn_index(fn_index[z]),
        .sd_data(sd_data[3*z+:3]),
        .sd_code(sd_code[3*z+:3]),
        .sd_code_in(sd_code_in[3*z+:3]),
        .sd_dec(sd_dec[3*z+:3]),
        .sd_sbe(sd_sbe[z]),
        .sd_dbe(sd_dbe[z])
    );
  end

  // codecs for the pointer and entry widths of the layout size (NODE_AW=10)
  localparam int LAYOUT_W[2] = '{10, 32};

  for (genvar k = 0; k < 2; k++) begin : g_layout_codec
    localparam DW = LAYOUT_W[k];
    localparam CW = DW + mg_secded_checks(DW);

    mg_secded_enc #(
        .DATA_W(DW)
    ) u_enc (
        .data(sd_data[6+k][DW-1:0]),
        .code(sd_code[6+k][CW-1:0])
    );

    mg_secded_dec #(
        .DATA_W(DW)
    ) u_dec (
        .code(sd_code_in[6+k][CW-1:0]),
        .data(sd_dec[6+k][DW-1:0]),
        .single_err(sdl_sbe[k]),
        .double_err(sdl_dbe[k])
    );

    assign sd_code[6+k][63:CW] = '0;
    assign sd_dec[6+k][63:DW]  = '0;
  end

  // address and data widths of the RAM geometries
  localparam int RAM_AW[6] = '{16, 9, 10, 6, 5, 4};
  localparam int RAM_DW[6] = '{22, 56, 15, 80, 150, 8};

  for (genvar g = 0; g < 6; g++) begin : g_ram
    localparam AW = RAM_AW[g];
    localparam DW = RAM_DW[g];

    mg_ram_1r1w #(
        .ADDR_W(AW),
        .DATA_W(DW)
    ) u_ram (
        .clk(clk),
        .rd_en(ram_rd_en),
        .rd_addr(ram_rd_addr[AW-1:0]),
        .rd_data(ram_rd_data[g][DW-1:0]),
        .wr_en(ram_wr_en),
        .wr_addr(ram_wr_addr[AW-1:0]),
        .wr_data(ram_wr_data[DW-1:0])
    );

    assign ram_rd_data[g][159:DW] = '0;
  end
endmodule
