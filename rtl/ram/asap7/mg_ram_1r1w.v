// 1R1W RAM for ASAP7 synthesis.
// Arrays of more than MAX_FLOP_BITS are tiled from the platform's 1R1W
// register files, and smaller ones stay in flops. A write waits one cycle in a
// buffer before it reaches the macros, and a read of the buffered address takes
// the buffer's word, so we never use a macro bit in the cycle it is written. A
// hold register keeps rd_data steady between reads, because the macro outputs
// are undefined after an edge without a read.
module mg_ram_1r1w (
    clk,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data
);
  parameter ADDR_W = 8;
  parameter DATA_W = 8;

  `include "mg_func.vh"

  localparam DEPTH = 1 << ADDR_W;
  localparam MAX_FLOP_BITS = 4096;

  // storage kinds
  localparam KIND_FLOPS = 0;
  localparam KIND_128X64 = 1;
  localparam KIND_64X64 = 2;
  localparam KIND_32X46 = 3;

  localparam KIND = (DEPTH * DATA_W <= MAX_FLOP_BITS) ? KIND_FLOPS :
                    (ADDR_W >= 7) ? KIND_128X64 :
                    (ADDR_W == 6) ? KIND_64X64 : KIND_32X46;
  localparam MACRO_AW = (KIND == KIND_32X46) ? 5 : (KIND == KIND_64X64) ? 6 : 7;
  localparam MACRO_W = (KIND == KIND_32X46) ? 46 : 64;

  // Narrow words share a 128-deep macro row, as long as every row stays in
  // use. Packed words are written with the macro's bit mask.
  function integer pack_bits;
    input integer kind;
    integer bits;
    begin
      bits = 0;
      while (kind == KIND_128X64 && (DATA_W << (bits + 1)) <= 64 && ADDR_W - bits - 1 >= 7) begin
        bits = bits + 1;
      end
      pack_bits = bits;
    end
  endfunction

  localparam PACK_BITS = pack_bits(KIND);
  localparam PACK = 1 << PACK_BITS;
  localparam ROW_W = DATA_W * PACK;
  localparam COLS = (ROW_W + MACRO_W - 1) / MACRO_W;
  localparam TILE_W = COLS * MACRO_W;
  localparam BANK_BITS = (ADDR_W - PACK_BITS > MACRO_AW) ? ADDR_W - PACK_BITS - MACRO_AW : 0;
  localparam BANKS = 1 << BANK_BITS;
  localparam BANK_IW = (BANK_BITS > 0) ? BANK_BITS : 1;
  localparam WORD_IW = (PACK_BITS > 0) ? PACK_BITS : 1;
  localparam SPLIT_W = ADDR_W + MACRO_AW;

  input clk;
  input rd_en;
  input [ADDR_W-1:0] rd_addr;
  output [DATA_W-1:0] rd_data;
  input wr_en;
  input [ADDR_W-1:0] wr_addr;
  input [DATA_W-1:0] wr_data;

  genvar b;
  genvar c;
  genvar k;
  genvar p;

  generate
    if (KIND == KIND_FLOPS) begin : g_flops
      reg [DATA_W-1:0] mem[0:DEPTH-1];
      reg [DATA_W-1:0] rd_word;

      always @(posedge clk) begin
        if (wr_en) mem[wr_addr] <= wr_data;
      end

      always @(posedge clk) begin
        if (rd_en) rd_word <= mem[rd_addr];
      end

      assign rd_data = rd_word;

    end else begin : g_macros
      reg wbuf_valid;
      reg [ADDR_W-1:0] wbuf_addr;
      reg [DATA_W-1:0] wbuf_data;
      reg use_hold;
      reg [DATA_W-1:0] hold_data;
      // unused with a single bank
      /* verilator lint_off UNUSEDSIGNAL */
      reg [BANK_IW-1:0] rd_bank_q;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [WORD_IW-1:0] rd_word_q;

      // address fields, the split keeps zero padding above a short row field
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SPLIT_W-1:0] rd_split = {{MACRO_AW{1'b0}}, rd_addr} >> PACK_BITS;
      wire [SPLIT_W-1:0] wr_split = {{MACRO_AW{1'b0}}, wbuf_addr} >> PACK_BITS;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MACRO_AW-1:0] rd_row = rd_split[MACRO_AW-1:0];
      wire [MACRO_AW-1:0] wr_row = wr_split[MACRO_AW-1:0];
      wire [BANK_IW-1:0] rd_bank = rd_split[MACRO_AW+:BANK_IW];
      wire [BANK_IW-1:0] wr_bank = wr_split[MACRO_AW+:BANK_IW];
      wire [WORD_IW-1:0] rd_word;
      wire [WORD_IW-1:0] wr_word;

      if (PACK_BITS > 0) begin : g_word
        assign rd_word = rd_addr[WORD_IW-1:0];
        assign wr_word = wbuf_addr[WORD_IW-1:0];
      end else begin : g_no_word
        assign rd_word = 1'b0;
        assign wr_word = 1'b0;
      end

      // Write buffer, hold register and read select. They have no reset,
      // because wr_en and rd_en are low in reset and set them at the first edge.
      wire rd_hit = wbuf_valid && (rd_addr == wbuf_addr);

      always @(posedge clk) begin
        wbuf_valid <= wr_en;
        if (wr_en) begin
          wbuf_addr <= wr_addr;
          wbuf_data <= wr_data;
        end
        use_hold  <= !rd_en || rd_hit;
        hold_data <= rd_en ? wbuf_data : rd_data;
        if (rd_en) begin
          rd_bank_q <= rd_bank;
          rd_word_q <= rd_word;
        end
      end

      // row image and bit mask of the buffered word
      wire [TILE_W-1:0] wr_image;
      wire [TILE_W-1:0] wr_mask;

      for (p = 0; p < PACK; p = p + 1) begin : g_pack
        assign wr_image[p*DATA_W+:DATA_W] = wbuf_data;
        assign wr_mask[p*DATA_W+:DATA_W]  = {DATA_W{wr_word == p}};
      end

      if (TILE_W > ROW_W) begin : g_pad
        assign wr_image[TILE_W-1:ROW_W] = {(TILE_W - ROW_W) {1'b0}};
        assign wr_mask[TILE_W-1:ROW_W]  = {(TILE_W - ROW_W) {1'b0}};
      end

      // Bank outputs are the leaves of a binary mux tree kept as a heap, with
      // node n at slice n-1. Node n at depth d steers on bank bit
      // BANK_BITS-1-d, so bank i is leaf BANKS+i.
      wire [(2*BANKS-1)*TILE_W-1:0] tree;

      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        wire bank_ren = rd_en && (rd_bank == b);
        wire bank_wen = wbuf_valid && (wr_bank == b);

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          localparam LEAF = (BANKS + b - 1) * TILE_W + c * MACRO_W;

          if (KIND == KIND_128X64) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rdata_out(tree[LEAF+:MACRO_W]),
                .raddr_in(rd_row),
                .ren_in(bank_ren),
                .rclk(clk),
                .wdata_in(wr_image[c*MACRO_W+:MACRO_W]),
                .waddr_in(wr_row),
                .wen_in(bank_wen),
                .wmask_in(wr_mask[c*MACRO_W+:MACRO_W]),
                .wclk(clk)
            );
          end else if (KIND == KIND_64X64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rdata_out(tree[LEAF+:MACRO_W]),
                .raddr_in(rd_row),
                .ren_in(bank_ren),
                .rclk(clk),
                .wdata_in(wr_image[c*MACRO_W+:MACRO_W]),
                .waddr_in(wr_row),
                .wen_in(bank_wen),
                .wmask_in(wr_mask[c*MACRO_W+:MACRO_W]),
                .wclk(clk)
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rdata_out(tree[LEAF+:MACRO_W]),
                .raddr_in(rd_row),
                .ren_in(bank_ren),
                .rclk(clk),
                .wdata_in(wr_image[c*MACRO_W+:MACRO_W]),
                .waddr_in(wr_row),
                .wen_in(bank_wen),
                .wmask_in(wr_mask[c*MACRO_W+:MACRO_W]),
                .wclk(clk)
            );
          end
        end
      end

      for (k = 1; k < BANKS; k = k + 1) begin : g_tree
        localparam STEER = BANK_BITS - mg_clog2(k + 1);
        assign tree[(k-1)*TILE_W+:TILE_W] = rd_bank_q[STEER] ? tree[(2*k)*TILE_W+:TILE_W] :
                                                               tree[(2*k-1)*TILE_W+:TILE_W];
      end

      // Macro columns may be wider than the packed row.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TILE_W-1:0] tile_data = tree[TILE_W-1:0];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ROW_W-1:0] word_terms;
      reg [DATA_W-1:0] tile_word;
      integer w;

      for (p = 0; p < PACK; p = p + 1) begin : g_word_select
        assign word_terms[p*DATA_W+:DATA_W] = tile_data[p*DATA_W+:DATA_W] &
                                              {DATA_W{rd_word_q == p}};
      end

      always @(*) begin
        tile_word = {DATA_W{1'b0}};
        for (w = 0; w < PACK; w = w + 1) tile_word = tile_word | word_terms[w*DATA_W+:DATA_W];
      end

      assign rd_data = use_hold ? hold_data : tile_word;
    end
  endgenerate

endmodule
