// Reset of the synthesized netlist from unknown state, in Icarus
`timescale 1ns / 1ps

module tb_reset;

  parameter NODE_AW = 10;
  parameter L0_BITS = 8;
  parameter L1_BITS = 6;
  parameter L2_BITS = 6;
  parameter L3_BITS = 6;
  parameter POOL_BITS = 6;
  parameter SESS_BITS = 3;
  parameter DATE_BITS = 5;
  parameter WIN_BITS = 5;

  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  `include "mg_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The run covers the clear pass of the node RAMs (2^NODE_AW cycles) and
  // some idle cycles after it.
  localparam RESET_CYCLES = 16;
  localparam RUN_CYCLES = (1 << NODE_AW) + 500;

  reg clk;
  reg rst_n;
  reg [TIME_W-1:0] time_ns;

  wire s_evt_tready;
  wire m_exp_tvalid;
  wire [REQ_W-1:0] m_exp_tdata;
  wire m_exp_tlast;
  wire s_rsp_tready;
  wire [APB_DW-1:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;

  mg_sweeper dut (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .s_evt_tvalid(1'b0),
      .s_evt_tready(s_evt_tready),
      .s_evt_tdata({EVT_W{1'b0}}),
      .s_evt_tlast(1'b0),
      .m_exp_tvalid(m_exp_tvalid),
      .m_exp_tready(1'b0),
      .m_exp_tdata(m_exp_tdata),
      .m_exp_tlast(m_exp_tlast),
      .s_rsp_tvalid(1'b0),
      .s_rsp_tready(s_rsp_tready),
      .s_rsp_tdata({RSP_W{1'b0}}),
      .apb_psel(1'b0),
      .apb_penable(1'b0),
      .apb_pwrite(1'b0),
      .apb_paddr({APB_AW{1'b0}}),
      .apb_pwdata({APB_DW{1'b0}}),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  // clock and time
  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial time_ns = {TIME_W{1'b0}};
  always @(posedge clk) time_ns <= time_ns + 10;

  // checks
  wire [6:0] control = {s_evt_tready, m_exp_tvalid, m_exp_tlast, s_rsp_tready,
                        apb_pready, apb_pslverr, irq};
  reg [8*12-1:0] control_name[0:6];
  integer cycle;
  integer errors;
  integer bit_index;

  initial begin
    control_name[6] = "s_evt_tready";
    control_name[5] = "m_exp_tvalid";
    control_name[4] = "m_exp_tlast";
    control_name[3] = "s_rsp_tready";
    control_name[2] = "apb_pready";
    control_name[1] = "apb_pslverr";
    control_name[0] = "irq";
  end

  initial begin
    errors = 0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      for (bit_index = 0; bit_index < 7; bit_index = bit_index + 1) begin
        if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) begin
          errors = errors + 1;
          if (errors <= 20)
            $display("FAIL reset %0s is %b at cycle %0d after release", control_name[bit_index],
                     control[bit_index], cycle);
        end
      end
    end
    if (errors == 0) $display("PASS reset %0d cycles, every control output known", RUN_CYCLES);
    else $display("FAIL reset %0d unknown control output samples", errors);
    $finish;
  end

endmodule
