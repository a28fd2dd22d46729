// Pipelined find-next-set over one wheel level's occupancy bitmap.
// Stage 1 masks the chosen bitmap below the start index and finds the lowest
// set bit of every 16-bit group (one group at small sizes). Stage 2 picks the
// lowest group that has one.
// The result comes FNS_LAT cycles after the request, for the bitmap as it was
// in the request cycle, and a new request can start every cycle.
module mg_fns (
    clk,
    rst_n,
    te_st_fns_req,
    te_st_fns_level,
    te_st_fns_start,
    st_fns_map0,
    st_fns_map1,
    st_fns_map2,
    st_fns_map3,
    st_fns_valid,
    st_fns_found,
    st_fns_index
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

  // shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GROUP_BITS = (L0_BITS < 4) ? L0_BITS : 4;
  localparam GROUP_W = 1 << GROUP_BITS;
  localparam GROUP_SEL_BITS = L0_BITS - GROUP_BITS;
  localparam GROUPS = 1 << GROUP_SEL_BITS;

  input clk;
  input rst_n;

  // request
  input te_st_fns_req;
  input [1:0] te_st_fns_level;
  input [L0_BITS-1:0] te_st_fns_start;
  input [L0_SLOTS-1:0] st_fns_map0;
  input [L1_SLOTS-1:0] st_fns_map1;
  input [L2_SLOTS-1:0] st_fns_map2;
  input [L3_SLOTS-1:0] st_fns_map3;

  // result
  output st_fns_valid;
  output st_fns_found;
  output [L0_BITS-1:0] st_fns_index;

  localparam [GROUP_BITS-1:0] GROUP_ONE = 1;

  // lowest set bit of a group as {any, index}, by a tree of pairwise picks
  function [GROUP_BITS:0] group_first;
    input [GROUP_W-1:0] bits;
    reg [GROUP_W-1:0] any;
    reg [GROUP_W*GROUP_BITS-1:0] index;
    integer level;
    integer node;
    begin
      any   = bits;
      index = {GROUP_W * GROUP_BITS{1'b0}};
      for (level = 0; level < GROUP_BITS; level = level + 1) begin
        for (node = 0; node < (GROUP_W >> (level + 1)); node = node + 1) begin
          if (any[2*node])
            index[node*GROUP_BITS+:GROUP_BITS] = index[2*node*GROUP_BITS+:GROUP_BITS];
          else
            index[node*GROUP_BITS+:GROUP_BITS] = index[(2*node+1)*GROUP_BITS+:GROUP_BITS] |
                                                 (GROUP_ONE << level);
          any[node] = any[2*node] | any[2*node+1];
        end
      end
      group_first = {any[0], index[GROUP_BITS-1:0]};
    end
  endfunction

  // lowest group with a set bit as {any, full index}
  function [L0_BITS:0] group_pick;
    input [GROUPS-1:0] any_in;
    input [GROUPS*L0_BITS-1:0] index_in;
    reg [GROUPS-1:0] any;
    reg [GROUPS*L0_BITS-1:0] index;
    integer level;
    integer node;
    begin
      any   = any_in;
      index = index_in;
      for (level = 0; level < GROUP_SEL_BITS; level = level + 1) begin
        for (node = 0; node < (GROUPS >> (level + 1)); node = node + 1) begin
          if (!any[2*node]) index[node*L0_BITS+:L0_BITS] = index[(2*node+1)*L0_BITS+:L0_BITS];
          else index[node*L0_BITS+:L0_BITS] = index[2*node*L0_BITS+:L0_BITS];
          any[node] = any[2*node] | any[2*node+1];
        end
      end
      group_pick = {any[0], index[L0_BITS-1:0]};
    end
  endfunction

  // level select, upper levels zero-extended
  wire [L1_SLOTS+L2_SLOTS+L3_SLOTS-1:0] st_upper_maps = {st_fns_map3, st_fns_map2, st_fns_map1};
  wire [3*L0_SLOTS-1:0] st_wide_maps;
  wire [3*L0_BITS-1:0] st_wide_starts;

  genvar u;
  generate
    for (u = 1; u < 4; u = u + 1) begin : g_upper
      localparam BITS = (u == 1) ? L1_BITS : (u == 2) ? L2_BITS : L3_BITS;
      localparam SLOTS = 1 << BITS;
      localparam OFFSET = (u == 1) ? 0 : (u == 2) ? L1_SLOTS : L1_SLOTS + L2_SLOTS;

      if (BITS < L0_BITS) begin : g_widen
        assign st_wide_maps[(u-1)*L0_SLOTS+:L0_SLOTS] = {
          {(L0_SLOTS - SLOTS) {1'b0}}, st_upper_maps[OFFSET+:SLOTS]
        };
        assign st_wide_starts[(u-1)*L0_BITS+:L0_BITS] = {
          {(L0_BITS - BITS) {1'b0}}, te_st_fns_start[BITS-1:0]
        };
      end else begin : g_same
        assign st_wide_maps[(u-1)*L0_SLOTS+:L0_SLOTS] = st_upper_maps[OFFSET+:SLOTS];
        assign st_wide_starts[(u-1)*L0_BITS+:L0_BITS] = te_st_fns_start;
      end
    end
  endgenerate

  reg [L0_SLOTS-1:0] st_map_s0;
  reg [ L0_BITS-1:0] st_start_s0;

  always @(*) begin
    case (te_st_fns_level)
      FNS_LEVEL1: begin
        st_map_s0   = st_wide_maps[0+:L0_SLOTS];
        st_start_s0 = st_wide_starts[0+:L0_BITS];
      end
      FNS_LEVEL2: begin
        st_map_s0   = st_wide_maps[L0_SLOTS+:L0_SLOTS];
        st_start_s0 = st_wide_starts[L0_BITS+:L0_BITS];
      end
      FNS_LEVEL3: begin
        st_map_s0   = st_wide_maps[2*L0_SLOTS+:L0_SLOTS];
        st_start_s0 = st_wide_starts[2*L0_BITS+:L0_BITS];
      end
      default: begin
        st_map_s0   = st_fns_map0;
        st_start_s0 = te_st_fns_start;
      end
    endcase
  end

  // stage 1, mask and search each group
  wire [GROUPS-1:0] st_any_s0;
  wire [GROUPS*GROUP_BITS-1:0] st_first_s0;
  wire [GROUP_BITS-1:0] st_start_bit_s0 = st_start_s0[GROUP_BITS-1:0];

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [GROUP_W-1:0] st_group_mask;

      if (GROUP_SEL_BITS > 0 && g > 0) begin : g_mask
        localparam [GROUP_SEL_BITS-1:0] GROUP_ID = g;
        wire [GROUP_SEL_BITS-1:0] st_start_group = st_start_s0[L0_BITS-1:GROUP_BITS];
        assign st_group_mask = (st_start_group < GROUP_ID) ? {GROUP_W{1'b1}} :
                            (st_start_group == GROUP_ID) ? ({GROUP_W{1'b1}} << st_start_bit_s0) :
                            {GROUP_W{1'b0}};
      end else if (GROUP_SEL_BITS > 0) begin : g_mask_first
        wire [GROUP_SEL_BITS-1:0] st_start_group = st_start_s0[L0_BITS-1:GROUP_BITS];
        assign st_group_mask = (st_start_group == {GROUP_SEL_BITS{1'b0}}) ?
                            ({GROUP_W{1'b1}} << st_start_bit_s0) : {GROUP_W{1'b0}};
      end else begin : g_single
        assign st_group_mask = {GROUP_W{1'b1}} << st_start_bit_s0;
      end

      assign {st_any_s0[g], st_first_s0[g*GROUP_BITS+:GROUP_BITS]} = group_first(
          st_map_s0[g*GROUP_W+:GROUP_W] & st_group_mask
      );
    end
  endgenerate

  reg st_valid_s1;
  reg [GROUPS-1:0] st_any_s1;
  reg [GROUPS*GROUP_BITS-1:0] st_first_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid_s1 <= 1'b0;
      st_any_s1   <= {GROUPS{1'b0}};
      st_first_s1 <= {GROUPS * GROUP_BITS{1'b0}};
    end else begin
      st_valid_s1 <= te_st_fns_req;
      if (te_st_fns_req) begin
        st_any_s1   <= st_any_s0;
        st_first_s1 <= st_first_s0;
      end
    end
  end

  // stage 2, pick the group
  wire [GROUPS*L0_BITS-1:0] st_leaf_s1;
  wire st_found_s1;
  wire [L0_BITS-1:0] st_index_s1;

  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_leaf
      if (GROUP_SEL_BITS > 0) begin : g_tagged
        localparam [GROUP_SEL_BITS-1:0] GROUP_ID = g;
        assign st_leaf_s1[g*L0_BITS+:L0_BITS] = {GROUP_ID, st_first_s1[g*GROUP_BITS+:GROUP_BITS]};
      end else begin : g_untagged
        assign st_leaf_s1[g*L0_BITS+:L0_BITS] = st_first_s1[g*GROUP_BITS+:GROUP_BITS];
      end
    end
  endgenerate

  assign {st_found_s1, st_index_s1} = group_pick(st_any_s1, st_leaf_s1);

  reg st_valid_s2;
  reg st_found_s2;
  reg [L0_BITS-1:0] st_index_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid_s2 <= 1'b0;
      st_found_s2 <= 1'b0;
      st_index_s2 <= {L0_BITS{1'b0}};
    end else begin
      st_valid_s2 <= st_valid_s1;
      if (st_valid_s1) begin
        st_found_s2 <= st_found_s1;
        st_index_s2 <= st_found_s1 ? st_index_s1 : {L0_BITS{1'b0}};
      end
    end
  end

  assign st_fns_valid = st_valid_s2;
  assign st_fns_found = st_found_s2;
  assign st_fns_index = st_index_s2;

endmodule
