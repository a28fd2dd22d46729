// Written by dv/mutants/miter.py for au_rebuild_ready_q 

module mg_regs_miter (
    input clk,
    input rst_n,
    input apb_psel,
    input apb_penable,
    input apb_pwrite,
    input [11:0] apb_paddr,
    input [31:0] apb_pwdata,
    input au_init_done,
    input au_fault,
    input au_clearing,
    input au_rebuild_ready,
    input au_snapshot,
    input [31:0] au_fault_info,
    input au_cnt_scrub_list,
    input au_cnt_scrub_mismatch,
    input te_catching_up,
    input [44:0] te_cur,
    input [44:0] te_now_tick,
    input [15:0] ss_date,
    input [7:0] ss_open,
    input [6:0] ss_pool_free,
    input [5:0] em_win_level,
    input [7:0] em_due_level,
    input em_cnt_request,
    input em_cnt_accept,
    input em_cnt_stale_reject,
    input em_cnt_protocol,
    input em_cnt_dropped,
    input [4:0] fe_skid_level,
    input fe_log_valid,
    input [4:0] fe_log_code,
    input [3:0] fe_log_opcode,
    input [1:0] fe_log_class,
    input [2:0] fe_log_session,
    input [7:0] fe_log_gen,
    input [15:0] fe_log_handle,
    input [15:0] fe_log_date,
    input [31:0] fe_log_index,
    input fe_cnt_event,
    input fe_cnt_reject,
    input fe_cnt_stale,
    input le_corrected,
    input le_uncorrectable
);

  wire [31:0] gold_apb_prdata;
  wire gold_apb_pready;
  wire gold_apb_pslverr;
  wire gold_irq;
  wire gold_rg_enable;
  wire gold_rg_scrub_en;
  wire [15:0] gold_rg_scrub_interval;
  wire gold_rg_rebuild_req;
  wire gold_rg_date_we;
  wire [15:0] gold_rg_date_wdata;
  wire gold_rg_psel_q;
  wire gold_rg_penable_q;
  wire gold_rg_pwrite_q;
  wire [11:0] gold_rg_paddr_q;
  wire [31:0] gold_rg_pwdata_q;
  wire gold_rg_enable_q;
  wire gold_rg_scrub_en_q;
  wire gold_rg_enabled_once;
  wire [15:0] gold_rg_scrub_interval_q;
  wire gold_rg_rebuild_req_q;
  wire [3:0] gold_u_errlog_rg_wr_ptr;
  wire [3:0] gold_u_errlog_rg_rd_ptr;
  wire [4:0] gold_u_errlog_rg_count;
  wire gold_au_fault_q;
  wire gold_au_rebuild_ready_q;
  wire [6:0] gold_rg_irq_status;
  wire [6:0] gold_rg_irq_enable;
  wire gold_rg_irq_q;
  wire [6:0] gold_rg_irq_seen;
  wire [415:0] gold_rg_counter;
  wire [4:0] gold_rg_high_water;
  wire [12:0] gold_rg_count_up_q;
  wire gold_rg_counter_clear_q;
  wire [85:0] gold_u_errlog_rg_mem_0_;
  wire [85:0] gold_u_errlog_rg_mem_1_;
  wire [85:0] gold_u_errlog_rg_mem_2_;
  wire [85:0] gold_u_errlog_rg_mem_3_;
  wire [85:0] gold_u_errlog_rg_mem_4_;
  wire [85:0] gold_u_errlog_rg_mem_5_;
  wire [85:0] gold_u_errlog_rg_mem_6_;
  wire [85:0] gold_u_errlog_rg_mem_7_;
  wire [85:0] gold_u_errlog_rg_mem_8_;
  wire [85:0] gold_u_errlog_rg_mem_9_;
  wire [85:0] gold_u_errlog_rg_mem_10_;
  wire [85:0] gold_u_errlog_rg_mem_11_;
  wire [85:0] gold_u_errlog_rg_mem_12_;
  wire [85:0] gold_u_errlog_rg_mem_13_;
  wire [85:0] gold_u_errlog_rg_mem_14_;
  wire [85:0] gold_u_errlog_rg_mem_15_;

  wire [31:0] gate_apb_prdata;
  wire gate_apb_pready;
  wire gate_apb_pslverr;
  wire gate_irq;
  wire gate_rg_enable;
  wire gate_rg_scrub_en;
  wire [15:0] gate_rg_scrub_interval;
  wire gate_rg_rebuild_req;
  wire gate_rg_date_we;
  wire [15:0] gate_rg_date_wdata;
  wire gate_rg_psel_q;
  wire gate_rg_penable_q;
  wire gate_rg_pwrite_q;
  wire [11:0] gate_rg_paddr_q;
  wire [31:0] gate_rg_pwdata_q;
  wire gate_rg_enable_q;
  wire gate_rg_scrub_en_q;
  wire gate_rg_enabled_once;
  wire [15:0] gate_rg_scrub_interval_q;
  wire gate_rg_rebuild_req_q;
  wire [3:0] gate_u_errlog_rg_wr_ptr;
  wire [3:0] gate_u_errlog_rg_rd_ptr;
  wire [4:0] gate_u_errlog_rg_count;
  wire gate_au_fault_q;
  wire gate_au_rebuild_ready_q;
  wire [6:0] gate_rg_irq_status;
  wire [6:0] gate_rg_irq_enable;
  wire gate_rg_irq_q;
  wire [6:0] gate_rg_irq_seen;
  wire [415:0] gate_rg_counter;
  wire [4:0] gate_rg_high_water;
  wire [12:0] gate_rg_count_up_q;
  wire gate_rg_counter_clear_q;
  wire [85:0] gate_u_errlog_rg_mem_0_;
  wire [85:0] gate_u_errlog_rg_mem_1_;
  wire [85:0] gate_u_errlog_rg_mem_2_;
  wire [85:0] gate_u_errlog_rg_mem_3_;
  wire [85:0] gate_u_errlog_rg_mem_4_;
  wire [85:0] gate_u_errlog_rg_mem_5_;
  wire [85:0] gate_u_errlog_rg_mem_6_;
  wire [85:0] gate_u_errlog_rg_mem_7_;
  wire [85:0] gate_u_errlog_rg_mem_8_;
  wire [85:0] gate_u_errlog_rg_mem_9_;
  wire [85:0] gate_u_errlog_rg_mem_10_;
  wire [85:0] gate_u_errlog_rg_mem_11_;
  wire [85:0] gate_u_errlog_rg_mem_12_;
  wire [85:0] gate_u_errlog_rg_mem_13_;
  wire [85:0] gate_u_errlog_rg_mem_14_;
  wire [85:0] gate_u_errlog_rg_mem_15_;

  mg_regs_gold gold (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .au_init_done(au_init_done),
      .au_fault(au_fault),
      .au_clearing(au_clearing),
      .au_rebuild_ready(au_rebuild_ready),
      .au_snapshot(au_snapshot),
      .au_fault_info(au_fault_info),
      .au_cnt_scrub_list(au_cnt_scrub_list),
      .au_cnt_scrub_mismatch(au_cnt_scrub_mismatch),
      .te_catching_up(te_catching_up),
      .te_cur(te_cur),
      .te_now_tick(te_now_tick),
      .ss_date(ss_date),
      .ss_open(ss_open),
      .ss_pool_free(ss_pool_free),
      .em_win_level(em_win_level),
      .em_due_level(em_due_level),
      .em_cnt_request(em_cnt_request),
      .em_cnt_accept(em_cnt_accept),
      .em_cnt_stale_reject(em_cnt_stale_reject),
      .em_cnt_protocol(em_cnt_protocol),
      .em_cnt_dropped(em_cnt_dropped),
      .fe_skid_level(fe_skid_level),
      .fe_log_valid(fe_log_valid),
      .fe_log_code(fe_log_code),
      .fe_log_opcode(fe_log_opcode),
      .fe_log_class(fe_log_class),
      .fe_log_session(fe_log_session),
      .fe_log_gen(fe_log_gen),
      .fe_log_handle(fe_log_handle),
      .fe_log_date(fe_log_date),
      .fe_log_index(fe_log_index),
      .fe_cnt_event(fe_cnt_event),
      .fe_cnt_reject(fe_cnt_reject),
      .fe_cnt_stale(fe_cnt_stale),
      .le_corrected(le_corrected),
      .le_uncorrectable(le_uncorrectable),
      .apb_prdata(gold_apb_prdata),
      .apb_pready(gold_apb_pready),
      .apb_pslverr(gold_apb_pslverr),
      .irq(gold_irq),
      .rg_enable(gold_rg_enable),
      .rg_scrub_en(gold_rg_scrub_en),
      .rg_scrub_interval(gold_rg_scrub_interval),
      .rg_rebuild_req(gold_rg_rebuild_req),
      .rg_date_we(gold_rg_date_we),
      .rg_date_wdata(gold_rg_date_wdata),
      .rg_psel_q(gold_rg_psel_q),
      .rg_penable_q(gold_rg_penable_q),
      .rg_pwrite_q(gold_rg_pwrite_q),
      .rg_paddr_q(gold_rg_paddr_q),
      .rg_pwdata_q(gold_rg_pwdata_q),
      .rg_enable_q(gold_rg_enable_q),
      .rg_scrub_en_q(gold_rg_scrub_en_q),
      .rg_enabled_once(gold_rg_enabled_once),
      .rg_scrub_interval_q(gold_rg_scrub_interval_q),
      .rg_rebuild_req_q(gold_rg_rebuild_req_q),
      .\u_errlog.rg_wr_ptr (gold_u_errlog_rg_wr_ptr),
      .\u_errlog.rg_rd_ptr (gold_u_errlog_rg_rd_ptr),
      .\u_errlog.rg_count (gold_u_errlog_rg_count),
      .au_fault_q(gold_au_fault_q),
      .au_rebuild_ready_q(gold_au_rebuild_ready_q),
      .rg_irq_status(gold_rg_irq_status),
      .rg_irq_enable(gold_rg_irq_enable),
      .rg_irq_q(gold_rg_irq_q),
      .rg_irq_seen(gold_rg_irq_seen),
      .rg_counter(gold_rg_counter),
      .rg_high_water(gold_rg_high_water),
      .rg_count_up_q(gold_rg_count_up_q),
      .rg_counter_clear_q(gold_rg_counter_clear_q),
      .\u_errlog.rg_mem[0] (gold_u_errlog_rg_mem_0_),
      .\u_errlog.rg_mem[1] (gold_u_errlog_rg_mem_1_),
      .\u_errlog.rg_mem[2] (gold_u_errlog_rg_mem_2_),
      .\u_errlog.rg_mem[3] (gold_u_errlog_rg_mem_3_),
      .\u_errlog.rg_mem[4] (gold_u_errlog_rg_mem_4_),
      .\u_errlog.rg_mem[5] (gold_u_errlog_rg_mem_5_),
      .\u_errlog.rg_mem[6] (gold_u_errlog_rg_mem_6_),
      .\u_errlog.rg_mem[7] (gold_u_errlog_rg_mem_7_),
      .\u_errlog.rg_mem[8] (gold_u_errlog_rg_mem_8_),
      .\u_errlog.rg_mem[9] (gold_u_errlog_rg_mem_9_),
      .\u_errlog.rg_mem[10] (gold_u_errlog_rg_mem_10_),
      .\u_errlog.rg_mem[11] (gold_u_errlog_rg_mem_11_),
      .\u_errlog.rg_mem[12] (gold_u_errlog_rg_mem_12_),
      .\u_errlog.rg_mem[13] (gold_u_errlog_rg_mem_13_),
      .\u_errlog.rg_mem[14] (gold_u_errlog_rg_mem_14_),
      .\u_errlog.rg_mem[15] (gold_u_errlog_rg_mem_15_)
  );

  mg_regs_gate gate (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .au_init_done(au_init_done),
      .au_fault(au_fault),
      .au_clearing(au_clearing),
      .au_rebuild_ready(au_rebuild_ready),
      .au_snapshot(au_snapshot),
      .au_fault_info(au_fault_info),
      .au_cnt_scrub_list(au_cnt_scrub_list),
      .au_cnt_scrub_mismatch(au_cnt_scrub_mismatch),
      .te_catching_up(te_catching_up),
      .te_cur(te_cur),
      .te_now_tick(te_now_tick),
      .ss_date(ss_date),
      .ss_open(ss_open),
      .ss_pool_free(ss_pool_free),
      .em_win_level(em_win_level),
      .em_due_level(em_due_level),
      .em_cnt_request(em_cnt_request),
      .em_cnt_accept(em_cnt_accept),
      .em_cnt_stale_reject(em_cnt_stale_reject),
      .em_cnt_protocol(em_cnt_protocol),
      .em_cnt_dropped(em_cnt_dropped),
      .fe_skid_level(fe_skid_level),
      .fe_log_valid(fe_log_valid),
      .fe_log_code(fe_log_code),
      .fe_log_opcode(fe_log_opcode),
      .fe_log_class(fe_log_class),
      .fe_log_session(fe_log_session),
      .fe_log_gen(fe_log_gen),
      .fe_log_handle(fe_log_handle),
      .fe_log_date(fe_log_date),
      .fe_log_index(fe_log_index),
      .fe_cnt_event(fe_cnt_event),
      .fe_cnt_reject(fe_cnt_reject),
      .fe_cnt_stale(fe_cnt_stale),
      .le_corrected(le_corrected),
      .le_uncorrectable(le_uncorrectable),
      .apb_prdata(gate_apb_prdata),
      .apb_pready(gate_apb_pready),
      .apb_pslverr(gate_apb_pslverr),
      .irq(gate_irq),
      .rg_enable(gate_rg_enable),
      .rg_scrub_en(gate_rg_scrub_en),
      .rg_scrub_interval(gate_rg_scrub_interval),
      .rg_rebuild_req(gate_rg_rebuild_req),
      .rg_date_we(gate_rg_date_we),
      .rg_date_wdata(gate_rg_date_wdata),
      .rg_psel_q(gate_rg_psel_q),
      .rg_penable_q(gate_rg_penable_q),
      .rg_pwrite_q(gate_rg_pwrite_q),
      .rg_paddr_q(gate_rg_paddr_q),
      .rg_pwdata_q(gate_rg_pwdata_q),
      .rg_enable_q(gate_rg_enable_q),
      .rg_scrub_en_q(gate_rg_scrub_en_q),
      .rg_enabled_once(gate_rg_enabled_once),
      .rg_scrub_interval_q(gate_rg_scrub_interval_q),
      .rg_rebuild_req_q(gate_rg_rebuild_req_q),
      .\u_errlog.rg_wr_ptr (gate_u_errlog_rg_wr_ptr),
      .\u_errlog.rg_rd_ptr (gate_u_errlog_rg_rd_ptr),
      .\u_errlog.rg_count (gate_u_errlog_rg_count),
      .au_fault_q(gate_au_fault_q),
      .au_rebuild_ready_q(gate_au_rebuild_ready_q),
      .rg_irq_status(gate_rg_irq_status),
      .rg_irq_enable(gate_rg_irq_enable),
      .rg_irq_q(gate_rg_irq_q),
      .rg_irq_seen(gate_rg_irq_seen),
      .rg_counter(gate_rg_counter),
      .rg_high_water(gate_rg_high_water),
      .rg_count_up_q(gate_rg_count_up_q),
      .rg_counter_clear_q(gate_rg_counter_clear_q),
      .\u_errlog.rg_mem[0] (gate_u_errlog_rg_mem_0_),
      .\u_errlog.rg_mem[1] (gate_u_errlog_rg_mem_1_),
      .\u_errlog.rg_mem[2] (gate_u_errlog_rg_mem_2_),
      .\u_errlog.rg_mem[3] (gate_u_errlog_rg_mem_3_),
      .\u_errlog.rg_mem[4] (gate_u_errlog_rg_mem_4_),
      .\u_errlog.rg_mem[5] (gate_u_errlog_rg_mem_5_),
      .\u_errlog.rg_mem[6] (gate_u_errlog_rg_mem_6_),
      .\u_errlog.rg_mem[7] (gate_u_errlog_rg_mem_7_),
      .\u_errlog.rg_mem[8] (gate_u_errlog_rg_mem_8_),
      .\u_errlog.rg_mem[9] (gate_u_errlog_rg_mem_9_),
      .\u_errlog.rg_mem[10] (gate_u_errlog_rg_mem_10_),
      .\u_errlog.rg_mem[11] (gate_u_errlog_rg_mem_11_),
      .\u_errlog.rg_mem[12] (gate_u_errlog_rg_mem_12_),
      .\u_errlog.rg_mem[13] (gate_u_errlog_rg_mem_13_),
      .\u_errlog.rg_mem[14] (gate_u_errlog_rg_mem_14_),
      .\u_errlog.rg_mem[15] (gate_u_errlog_rg_mem_15_)
  );

  reg init = 1'b1;
  reg after_reset = 1'b1;
  always @(posedge clk) begin
    init <= 1'b0;
    after_reset <= !rst_n;
  end

  always @* begin
    if (init) assume (!rst_n);
    // au_rebuild_ready is a register of mg_audit on the same reset
    if (!rst_n || after_reset) assume (!au_rebuild_ready);

    // registers without a reset power up the same in both copies
    if (init) begin
      assume (gold_rg_psel_q == gate_rg_psel_q);
      assume (gold_rg_penable_q == gate_rg_penable_q);
      assume (gold_rg_pwrite_q == gate_rg_pwrite_q);
      assume (gold_rg_paddr_q == gate_rg_paddr_q);
      assume (gold_rg_pwdata_q == gate_rg_pwdata_q);
      assume (gold_rg_enable_q == gate_rg_enable_q);
      assume (gold_rg_scrub_en_q == gate_rg_scrub_en_q);
      assume (gold_rg_enabled_once == gate_rg_enabled_once);
      assume (gold_rg_scrub_interval_q == gate_rg_scrub_interval_q);
      assume (gold_rg_rebuild_req_q == gate_rg_rebuild_req_q);
      assume (gold_u_errlog_rg_wr_ptr == gate_u_errlog_rg_wr_ptr);
      assume (gold_u_errlog_rg_rd_ptr == gate_u_errlog_rg_rd_ptr);
      assume (gold_u_errlog_rg_count == gate_u_errlog_rg_count);
      assume (gold_au_fault_q == gate_au_fault_q);
      assume (gold_rg_irq_status == gate_rg_irq_status);
      assume (gold_rg_irq_enable == gate_rg_irq_enable);
      assume (gold_rg_irq_q == gate_rg_irq_q);
      assume (gold_rg_irq_seen == gate_rg_irq_seen);
      assume (gold_rg_counter == gate_rg_counter);
      assume (gold_rg_high_water == gate_rg_high_water);
      assume (gold_rg_count_up_q == gate_rg_count_up_q);
      assume (gold_rg_counter_clear_q == gate_rg_counter_clear_q);
      assume (gold_u_errlog_rg_mem_0_ == gate_u_errlog_rg_mem_0_);
      assume (gold_u_errlog_rg_mem_1_ == gate_u_errlog_rg_mem_1_);
      assume (gold_u_errlog_rg_mem_2_ == gate_u_errlog_rg_mem_2_);
      assume (gold_u_errlog_rg_mem_3_ == gate_u_errlog_rg_mem_3_);
      assume (gold_u_errlog_rg_mem_4_ == gate_u_errlog_rg_mem_4_);
      assume (gold_u_errlog_rg_mem_5_ == gate_u_errlog_rg_mem_5_);
      assume (gold_u_errlog_rg_mem_6_ == gate_u_errlog_rg_mem_6_);
      assume (gold_u_errlog_rg_mem_7_ == gate_u_errlog_rg_mem_7_);
      assume (gold_u_errlog_rg_mem_8_ == gate_u_errlog_rg_mem_8_);
      assume (gold_u_errlog_rg_mem_9_ == gate_u_errlog_rg_mem_9_);
      assume (gold_u_errlog_rg_mem_10_ == gate_u_errlog_rg_mem_10_);
      assume (gold_u_errlog_rg_mem_11_ == gate_u_errlog_rg_mem_11_);
      assume (gold_u_errlog_rg_mem_12_ == gate_u_errlog_rg_mem_12_);
      assume (gold_u_errlog_rg_mem_13_ == gate_u_errlog_rg_mem_13_);
      assume (gold_u_errlog_rg_mem_14_ == gate_u_errlog_rg_mem_14_);
      assume (gold_u_errlog_rg_mem_15_ == gate_u_errlog_rg_mem_15_);
    end

    if (!init) begin
      assert (gold_apb_prdata == gate_apb_prdata);
      assert (gold_apb_pready == gate_apb_pready);
      assert (gold_apb_pslverr == gate_apb_pslverr);
      assert (gold_irq == gate_irq);
      assert (gold_rg_enable == gate_rg_enable);
      assert (gold_rg_scrub_en == gate_rg_scrub_en);
      assert (gold_rg_scrub_interval == gate_rg_scrub_interval);
      assert (gold_rg_rebuild_req == gate_rg_rebuild_req);
      assert (gold_rg_date_we == gate_rg_date_we);
      assert (gold_rg_date_wdata == gate_rg_date_wdata);
      assert (gold_rg_psel_q == gate_rg_psel_q);
      assert (gold_rg_penable_q == gate_rg_penable_q);
      assert (gold_rg_pwrite_q == gate_rg_pwrite_q);
      assert (gold_rg_paddr_q == gate_rg_paddr_q);
      assert (gold_rg_pwdata_q == gate_rg_pwdata_q);
      assert (gold_rg_enable_q == gate_rg_enable_q);
      assert (gold_rg_scrub_en_q == gate_rg_scrub_en_q);
      assert (gold_rg_enabled_once == gate_rg_enabled_once);
      assert (gold_rg_scrub_interval_q == gate_rg_scrub_interval_q);
      assert (gold_rg_rebuild_req_q == gate_rg_rebuild_req_q);
      assert (gold_u_errlog_rg_wr_ptr == gate_u_errlog_rg_wr_ptr);
      assert (gold_u_errlog_rg_rd_ptr == gate_u_errlog_rg_rd_ptr);
      assert (gold_u_errlog_rg_count == gate_u_errlog_rg_count);
      assert (gold_au_fault_q == gate_au_fault_q);
      if (rst_n && !after_reset) assert (gold_au_rebuild_ready_q == gate_au_rebuild_ready_q);
      assert (gold_rg_irq_status == gate_rg_irq_status);
      assert (gold_rg_irq_enable == gate_rg_irq_enable);
      assert (gold_rg_irq_q == gate_rg_irq_q);
      assert (gold_rg_irq_seen == gate_rg_irq_seen);
      assert (gold_rg_counter == gate_rg_counter);
      assert (gold_rg_high_water == gate_rg_high_water);
      assert (gold_rg_count_up_q == gate_rg_count_up_q);
      assert (gold_rg_counter_clear_q == gate_rg_counter_clear_q);
      assert (gold_u_errlog_rg_mem_0_ == gate_u_errlog_rg_mem_0_);
      assert (gold_u_errlog_rg_mem_1_ == gate_u_errlog_rg_mem_1_);
      assert (gold_u_errlog_rg_mem_2_ == gate_u_errlog_rg_mem_2_);
      assert (gold_u_errlog_rg_mem_3_ == gate_u_errlog_rg_mem_3_);
      assert (gold_u_errlog_rg_mem_4_ == gate_u_errlog_rg_mem_4_);
      assert (gold_u_errlog_rg_mem_5_ == gate_u_errlog_rg_mem_5_);
      assert (gold_u_errlog_rg_mem_6_ == gate_u_errlog_rg_mem_6_);
      assert (gold_u_errlog_rg_mem_7_ == gate_u_errlog_rg_mem_7_);
      assert (gold_u_errlog_rg_mem_8_ == gate_u_errlog_rg_mem_8_);
      assert (gold_u_errlog_rg_mem_9_ == gate_u_errlog_rg_mem_9_);
      assert (gold_u_errlog_rg_mem_10_ == gate_u_errlog_rg_mem_10_);
      assert (gold_u_errlog_rg_mem_11_ == gate_u_errlog_rg_mem_11_);
      assert (gold_u_errlog_rg_mem_12_ == gate_u_errlog_rg_mem_12_);
      assert (gold_u_errlog_rg_mem_13_ == gate_u_errlog_rg_mem_13_);
      assert (gold_u_errlog_rg_mem_14_ == gate_u_errlog_rg_mem_14_);
      assert (gold_u_errlog_rg_mem_15_ == gate_u_errlog_rg_mem_15_);
    end
  end

endmodule
