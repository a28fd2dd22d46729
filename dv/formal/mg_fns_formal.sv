// Formal checker for the find-next-set, bound into mg_fns
module mg_fns_formal #(
    parameter NODE_AW   = 16,
    parameter L0_BITS   = 8,
    parameter L1_BITS   = 6,
    parameter L2_BITS   = 6,
    parameter L3_BITS   = 6,
    parameter POOL_BITS = 6,
    parameter SESS_BITS = 3,
    parameter DATE_BITS = 5,
    parameter WIN_BITS  = 5
) (
    clk,
    rst_n,
    fns_req,
    fns_level,
    fns_start,
    fns_map0,
    fns_map1,
    fns_map2,
    fns_map3,
    fns_valid,
    fns_found,
    fns_index
);
  `include "mg_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic fns_req;
  input logic [1:0] fns_level;
  input logic [L0_BITS-1:0] fns_start;
  input logic [L0_SLOTS-1:0] fns_map0;
  input logic [L1_SLOTS-1:0] fns_map1;
  input logic [L2_SLOTS-1:0] fns_map2;
  input logic [L3_SLOTS-1:0] fns_map3;
  input logic fns_valid;
  input logic fns_found;
  input logic [L0_BITS-1:0] fns_index;

  logic past_valid = 1'b0;

  always_ff @(posedge clk) past_valid <= 1'b1;

  always_comb if (!past_valid) assume (!rst_n);

  // Reference: the first set bit at or after the start, the start taken
  // modulo the level's slot count
  logic [L0_SLOTS-1:0] map;
  logic [L0_BITS-1:0] first;
  logic want_found;
  logic [L0_BITS-1:0] want_index;

  always_comb begin
    case (fns_level)
      FNS_LEVEL1: begin
        map   = L0_SLOTS'(fns_map1);
        first = L0_BITS'(fns_start % L1_SLOTS);
      end
      FNS_LEVEL2: begin
        map   = L0_SLOTS'(fns_map2);
        first = L0_BITS'(fns_start % L2_SLOTS);
      end
      FNS_LEVEL3: begin
        map   = L0_SLOTS'(fns_map3);
        first = L0_BITS'(fns_start % L3_SLOTS);
      end
      default: begin
        map   = fns_map0;
        first = fns_start;
      end
    endcase
    want_found = 1'b0;
    want_index = '0;
    for (int i = L0_SLOTS - 1; i >= 0; i--) begin
      if (map[i] && i >= first) begin
        want_found = 1'b1;
        want_index = L0_BITS'(i);
      end
    end
  end

  // Expected results in flight
  logic [FNS_LAT-1:0] expect_valid;
  logic [FNS_LAT-1:0] expect_found;
  logic [L0_BITS-1:0] expect_index[0:FNS_LAT-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid <= '0;
    end else begin
      expect_valid <= {expect_valid[FNS_LAT-2:0], fns_req};
    end
  end

  always_ff @(posedge clk) begin
    expect_found <= {expect_found[FNS_LAT-2:0], want_found};
    expect_index[0] <= want_index;
    for (int s = 1; s < FNS_LAT; s++) expect_index[s] <= expect_index[s-1];
  end

  wire checked = past_valid && rst_n;
  wire [L0_BITS-1:0] expect_last = expect_index[FNS_LAT-1];

  a_valid :
  assert property (@(posedge clk) !checked || fns_valid == expect_valid[FNS_LAT-1]);
  a_found :
  assert property (@(posedge clk) !checked || !fns_valid || fns_found == expect_found[FNS_LAT-1]);
  a_index :
  assert property (@(posedge clk) !checked || !fns_valid || !fns_found || fns_index == expect_last);

endmodule

bind mg_fns mg_fns_formal #(
    .NODE_AW  (NODE_AW),
    .L0_BITS  (L0_BITS),
    .L1_BITS  (L1_BITS),
    .L2_BITS  (L2_BITS),
    .L3_BITS  (L3_BITS),
    .POOL_BITS(POOL_BITS),
    .SESS_BITS(SESS_BITS),
    .DATE_BITS(DATE_BITS),
    .WIN_BITS (WIN_BITS)
) u_fns_formal (
    .clk      (clk),
    .rst_n    (rst_n),
    .fns_req  (te_st_fns_req),
    .fns_level(te_st_fns_level),
    .fns_start(te_st_fns_start),
    .fns_map0 (st_fns_map0),
    .fns_map1 (st_fns_map1),
    .fns_map2 (st_fns_map2),
    .fns_map3 (st_fns_map3),
    .fns_valid(st_fns_valid),
    .fns_found(st_fns_found),
    .fns_index(st_fns_index)
);
