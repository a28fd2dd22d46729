// Assertions on the APB slave and the register side effects, bound into mg_regs
// Assertions are disabled through rst_n, which the design uses as an
// asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module mg_regs_checker (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    rg_irq_pending,
    rg_rebuild_req,
    rg_date_we,
    rg_log_level,
    rg_log_lost,
    rg_errlog_lost_bit
);
  parameter LOG_LIMIT = 16;

  input clk;
  input rst_n;
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [11:0] apb_paddr;
  input [31:0] apb_pwdata;
  input [31:0] apb_prdata;
  input apb_pready;
  input apb_pslverr;
  input irq;
  input rg_irq_pending;
  input rg_rebuild_req;
  input rg_date_we;
  input [4:0] rg_log_level;
  input rg_log_lost;
  input rg_errlog_lost_bit;

  // The checks are enabled from the first cycle after reset, which also
  // keeps every $past inside a valid history.
  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // APB protocol
  // A transfer takes exactly one wait state, so pready is low in the first
  // access cycle and high in the second, and is low outside an access.
  wire apb_setup = apb_psel && !apb_penable;
  wire apb_access = apb_psel && apb_penable;

  apb_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) apb_penable |-> apb_psel);
  apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) apb_setup |=> apb_access);
  apb_access_after_setup_or_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    apb_access |-> $past(apb_setup) || $past(apb_access && !apb_pready));
  apb_hold_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    apb_access && !apb_pready |=> apb_access);
  apb_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    apb_access |->
      apb_paddr == $past(
      apb_paddr
  ) && apb_pwrite == $past(
      apb_pwrite
  ) && (!apb_pwrite || apb_pwdata == $past(
      apb_pwdata
  )));
  apb_wait_first_access :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    apb_access && $past(apb_setup) |-> !apb_pready);
  apb_ready_second_access :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    apb_access && !apb_pready |=> apb_pready);
  apb_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) apb_pready |-> apb_access);
  apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) apb_pslverr |-> apb_pready);
  apb_data_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    !(apb_pready && !apb_pwrite) |-> apb_prdata == 32'd0);

  // side effects
  irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) irq == $past(rg_irq_pending));
  rebuild_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) rg_rebuild_req |=> !rg_rebuild_req);
  date_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) rg_date_we |=> !rg_date_we);
  errlog_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) rg_log_level <= LOG_LIMIT);
  errlog_lost_raises_irq :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) rg_log_lost |=> rg_errlog_lost_bit);

endmodule

bind mg_regs mg_regs_checker #(
    .LOG_LIMIT(ERRLOG_DEPTH)
) u_regs_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pwrite        (apb_pwrite),
    .apb_paddr         (apb_paddr),
    .apb_pwdata        (apb_pwdata),
    .apb_prdata        (apb_prdata),
    .apb_pready        (apb_pready),
    .apb_pslverr       (apb_pslverr),
    .irq               (irq),
    .rg_irq_pending    (|(rg_irq_status & rg_irq_enable)),
    .rg_rebuild_req    (rg_rebuild_req),
    .rg_date_we        (rg_date_we),
    .rg_log_level      (rg_log_level),
    .rg_log_lost       (rg_log_lost),
    .rg_errlog_lost_bit(rg_irq_status[IRQ_ERRLOG_LOST_BIT])
);
