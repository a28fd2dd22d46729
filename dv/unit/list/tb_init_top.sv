// Whole block for the initialization test, with now_tick and INIT_DONE brought out

module tb_init_top #(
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
    input logic clk,
    input logic rst_n,
    input logic [63:0] time_ns,
    output logic s_evt_tready,
    output logic init_done,
    output logic [44:0] now_tick
);
  /* verilator lint_off UNUSEDSIGNAL */
  logic m_exp_tvalid;
  logic [63:0] m_exp_tdata;
  logic m_exp_tlast;
  logic s_rsp_tready;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;
  /* verilator lint_on UNUSEDSIGNAL */

  mg_sweeper #(
      .NODE_AW  (NODE_AW),
      .L0_BITS  (L0_BITS),
      .L1_BITS  (L1_BITS),
      .L2_BITS  (L2_BITS),
      .L3_BITS  (L3_BITS),
      .POOL_BITS(POOL_BITS),
      .SESS_BITS(SESS_BITS),
      .DATE_BITS(DATE_BITS),
      .WIN_BITS (WIN_BITS)
  ) u_sweeper (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_ns     (time_ns),
      .s_evt_tvalid(1'b0),
      .s_evt_tready(s_evt_tready),
      .s_evt_tdata (64'd0),
      .s_evt_tlast (1'b0),
      .m_exp_tvalid(m_exp_tvalid),
      .m_exp_tready(1'b0),
      .m_exp_tdata (m_exp_tdata),
      .m_exp_tlast (m_exp_tlast),
      .s_rsp_tvalid(1'b0),
      .s_rsp_tready(s_rsp_tready),
      .s_rsp_tdata (32'd0),
      .apb_psel    (1'b0),
      .apb_penable (1'b0),
      .apb_pwrite  (1'b0),
      .apb_paddr   (12'd0),
      .apb_pwdata  (32'd0),
      .apb_prdata  (apb_prdata),
      .apb_pready  (apb_pready),
      .apb_pslverr (apb_pslverr),
      .irq         (irq)
  );

  assign init_done = u_sweeper.au_init_done;
  assign now_tick  = u_sweeper.te_now_tick;

endmodule
