// APB3 register block with one wait state on every transfer. It holds the
// control bits, interrupt status, event counters and the error log, and reads
// the status of the other units directly. A transfer is decoded in its first
// access cycle, and the read data and error are registered for the second, so
// every APB output comes from a flop.
module mg_regs (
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
    rg_enable,
    rg_scrub_en,
    rg_scrub_interval,
    rg_rebuild_req,
    rg_date_we,
    rg_date_wdata,
    au_init_done,
    au_fault,
    au_clearing,
    au_rebuild_ready,
    au_snapshot,
    au_fault_info,
    au_cnt_scrub_list,
    au_cnt_scrub_mismatch,
    te_catching_up,
    te_cur,
    te_now_tick,
    ss_date,
    ss_open,
    ss_pool_free,
    em_win_level,
    em_due_unretired,
    em_cnt_request,
    em_cnt_accept,
    em_cnt_stale_reject,
    em_cnt_protocol,
    em_cnt_dropped,
    fe_skid_level,
    fe_log_valid,
    fe_log_code,
    fe_log_opcode,
    fe_log_class,
    fe_log_session,
    fe_log_gen,
    fe_log_handle,
    fe_log_date,
    fe_log_index,
    fe_cnt_event,
    fe_cnt_reject,
    fe_cnt_stale,
    le_corrected,
    le_uncorrectable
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

  // Each unit uses only part of the shared constants.
  /* verilator lint_off UNUSEDPARAM */
  `include "mg_defs.vh"
  `include "mg_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // APB
  input apb_psel;
  /* verilator lint_off UNUSEDSIGNAL */
  input apb_penable;
  /* verilator lint_on UNUSEDSIGNAL */
  input apb_pwrite;
  input [APB_AW-1:0] apb_paddr;
  input [APB_DW-1:0] apb_pwdata;
  output [APB_DW-1:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;
  output irq;

  // control
  output rg_enable;
  output rg_scrub_en;
  output [15:0] rg_scrub_interval;
  output rg_rebuild_req;
  output rg_date_we;
  output [DATE_W-1:0] rg_date_wdata;

  // status
  input au_init_done;
  input au_fault;
  input au_clearing;
  input au_rebuild_ready;
  input au_snapshot;
  input [31:0] au_fault_info;
  input au_cnt_scrub_list;
  input au_cnt_scrub_mismatch;
  input te_catching_up;
  input [TICK_W-1:0] te_cur;
  input [TICK_W-1:0] te_now_tick;
  input [DATE_W-1:0] ss_date;
  input [SESSIONS-1:0] ss_open;
  input [POOL_BITS:0] ss_pool_free;
  input [WIN_BITS:0] em_win_level;
  input [DUE_AW:0] em_due_unretired;
  input em_cnt_request;
  input em_cnt_accept;
  input em_cnt_stale_reject;
  input em_cnt_protocol;
  input em_cnt_dropped;
  input [4:0] fe_skid_level;

  // error log and event counters
  input fe_log_valid;
  input [ERR_W-1:0] fe_log_code;
  input [OPC_W-1:0] fe_log_opcode;
  input [CLASS_W-1:0] fe_log_class;
  input [SESS_W-1:0] fe_log_session;
  input [GEN_W-1:0] fe_log_gen;
  input [HANDLE_W-1:0] fe_log_handle;
  input [DATE_W-1:0] fe_log_date;
  input [31:0] fe_log_index;
  input fe_cnt_event;
  input fe_cnt_reject;
  input fe_cnt_stale;
  input le_corrected;
  input le_uncorrectable;

  // Counter numbers, in address order from REG_CNT_EVENTS
  localparam CNT_EVENTS = 0;
  localparam CNT_REJECTED = 1;
  localparam CNT_STALE = 2;
  localparam CNT_REQUESTS = 3;
  localparam CNT_ACCEPTS = 4;
  localparam CNT_STALE_REJECTS = 5;
  localparam CNT_PROTOCOL = 6;
  localparam CNT_CORRECTED = 7;
  localparam CNT_UNCORRECTABLE = 8;
  localparam CNT_DROPPED = 9;
  localparam CNT_SCRUB_LISTS = 10;
  localparam CNT_SCRUB_MISMATCH = 11;
  localparam CNT_ERRLOG_LOST = 12;
  localparam CNT_TOTAL = 13;

  // Error log entry fields
  localparam L_GEN_LSB = 0;
  localparam L_SESS_LSB = L_GEN_LSB + GEN_W;
  localparam L_CLASS_LSB = L_SESS_LSB + SESS_W;
  localparam L_OPCODE_LSB = L_CLASS_LSB + CLASS_W;
  localparam L_CODE_LSB = L_OPCODE_LSB + OPC_W;
  localparam L_HANDLE_LSB = L_CODE_LSB + ERR_W;
  localparam L_DATE_LSB = L_HANDLE_LSB + HANDLE_W;
  localparam L_INDEX_LSB = L_DATE_LSB + DATE_W;
  localparam LOG_W = L_INDEX_LSB + 32;
  localparam LOG_LEVEL_W = 5;

  // ERRLOG_INFO bit positions
  localparam ERRLOG_VALID_BIT = 31;
  localparam ERRLOG_CODE_LSB = 24;
  localparam ERRLOG_OPCODE_LSB = 16;
  localparam ERRLOG_CLASS_LSB = 12;
  localparam ERRLOG_SESS_LSB = 8;

  // LEVELS field positions
  localparam LEVELS_DUE_LSB = 8;
  localparam LEVELS_SKID_LSB = 16;

  // APB inputs
  // Every APB input goes straight into a flop, because the ports carry a
  // large external delay. A setup phase is always followed by its access
  // phase, so the first access cycle decodes the flopped setup, and a write
  // takes effect at its end.
  reg rg_psel_q;
  reg [1:0] rg_transfer_left;
  reg rg_pwrite_q;
  reg [APB_AW-1:0] rg_paddr_q;
  reg [APB_DW-1:0] rg_pwdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_psel_q <= 1'b0;
    end else begin
      rg_psel_q <= apb_psel;
    end
  end

  always @(posedge clk) begin
    rg_pwrite_q <= apb_pwrite;
    rg_paddr_q  <= apb_paddr;
    rg_pwdata_q <= apb_pwdata;
  end

  // APB phases
  // rg_access is the first access cycle, and the two samples after it belong
  // to the same transfer. We find it from psel alone, because a setup that
  // comes while the internal reset is still asserted leaves the master waiting
  // in its access phase, and that transfer must still end.
  wire rg_access = rg_psel_q & (rg_transfer_left == 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_transfer_left <= 2'd0;
    end else if (rg_access) begin
      rg_transfer_left <= 2'd2;
    end else if (rg_transfer_left != 2'd0) begin
      rg_transfer_left <= rg_transfer_left - 2'd1;
    end
  end

  wire rg_write = rg_access & rg_pwrite_q;
  wire rg_write_ctrl = rg_write & rg_paddr_q == REG_CTRL;
  wire rg_write_irq_status = rg_write & rg_paddr_q == REG_IRQ_STATUS;
  wire rg_write_irq_enable = rg_write & rg_paddr_q == REG_IRQ_ENABLE;
  wire rg_write_date = rg_write & rg_paddr_q == REG_DATE;
  wire rg_write_scrub = rg_write & rg_paddr_q == REG_SCRUB_INTERVAL;
  wire rg_write_pop = rg_write & rg_paddr_q == REG_ERRLOG_POP;
  wire rg_counter_clear = rg_write_ctrl & rg_pwdata_q[CTRL_COUNTER_CLEAR_BIT];

  // Control
  reg rg_enable_q;
  reg rg_scrub_en_q;
  reg rg_enabled_once;
  reg [15:0] rg_scrub_interval_q;
  reg rg_rebuild_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_enable_q <= 1'b0;
      rg_scrub_en_q <= 1'b0;
      rg_enabled_once <= 1'b0;
      rg_scrub_interval_q <= SCRUB_INTERVAL_RESET;
      rg_rebuild_req_q <= 1'b0;
    end else begin
      if (rg_write_ctrl) begin
        rg_enable_q   <= rg_pwdata_q[CTRL_ENABLE_BIT];
        rg_scrub_en_q <= rg_pwdata_q[CTRL_SCRUB_EN_BIT];
      end
      rg_enabled_once <= rg_enabled_once | rg_enable_q;
      if (rg_write_scrub) begin
        rg_scrub_interval_q <= rg_pwdata_q[15:0];
      end
      rg_rebuild_req_q <= rg_write_ctrl & rg_pwdata_q[CTRL_REBUILD_REQ_BIT] & au_fault;
    end
  end

  // Error log
  wire [LOG_W-1:0] rg_log_head;
  wire [LOG_LEVEL_W-1:0] rg_log_level;
  wire rg_log_stored;
  wire rg_log_lost;

  mg_errlog #(
      .WIDTH  (LOG_W),
      .DEPTH  (ERRLOG_DEPTH),
      .LEVEL_W(LOG_LEVEL_W)
  ) u_errlog (
      .clk(clk),
      .rst_n(rst_n),
      .rg_log_push(fe_log_valid),
      .rg_log_data({
        fe_log_index,
        fe_log_date,
        fe_log_handle,
        fe_log_code,
        fe_log_opcode,
        fe_log_class,
        fe_log_session,
        fe_log_gen
      }),
      .rg_log_pop(rg_write_pop),
      .rg_log_head(rg_log_head),
      .rg_log_level(rg_log_level),
      .rg_log_stored(rg_log_stored),
      .rg_log_lost(rg_log_lost)
  );

  // Interrupts
  reg rg_au_fault_q;
  reg rg_au_rebuild_ready_q;
  reg [IRQ_COUNT-1:0] rg_irq_status;
  reg [IRQ_COUNT-1:0] rg_irq_enable;
  reg rg_irq_q;

  wire [IRQ_COUNT-1:0] rg_irq_set;
  wire [IRQ_COUNT-1:0] rg_irq_clear = rg_write_irq_status ? rg_pwdata_q[IRQ_COUNT-1:0] :
    {IRQ_COUNT{1'b0}};

  assign rg_irq_set[IRQ_FAULT_BIT] = au_fault & ~rg_au_fault_q;
  assign rg_irq_set[IRQ_ERRLOG_BIT] = rg_log_stored;
  assign rg_irq_set[IRQ_ERRLOG_LOST_BIT] = rg_log_lost;
  assign rg_irq_set[IRQ_CORRECTED_BIT] = le_corrected;
  assign rg_irq_set[IRQ_REBUILD_READY_BIT] = au_rebuild_ready & ~rg_au_rebuild_ready_q;
  assign rg_irq_set[IRQ_PROTOCOL_BIT] = em_cnt_protocol;
  assign rg_irq_set[IRQ_SCRUB_MISMATCH_BIT] = au_cnt_scrub_mismatch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_au_fault_q <= 1'b0;
      rg_au_rebuild_ready_q <= 1'b0;
      rg_irq_status <= {IRQ_COUNT{1'b0}};
      rg_irq_enable <= {IRQ_COUNT{1'b0}};
      rg_irq_q <= 1'b0;
    end else begin
      rg_au_fault_q <= au_fault;
      rg_au_rebuild_ready_q <= au_rebuild_ready;
      rg_irq_status <= rg_irq_status & ~rg_irq_clear | rg_irq_set;
      if (rg_write_irq_enable) begin
        rg_irq_enable <= rg_pwdata_q[IRQ_COUNT-1:0];
      end
      rg_irq_q <= |(rg_irq_status & rg_irq_enable);
    end
  end

  // Counters. An increment in the cycle of a clear is kept.
  reg [32*CNT_TOTAL-1:0] rg_counter;
  reg [4:0] rg_high_water;

  wire [CNT_TOTAL-1:0] rg_count_up;

  assign rg_count_up[CNT_EVENTS] = fe_cnt_event;
  assign rg_count_up[CNT_REJECTED] = fe_cnt_reject;
  assign rg_count_up[CNT_STALE] = fe_cnt_stale;
  assign rg_count_up[CNT_REQUESTS] = em_cnt_request;
  assign rg_count_up[CNT_ACCEPTS] = em_cnt_accept;
  assign rg_count_up[CNT_STALE_REJECTS] = em_cnt_stale_reject;
  assign rg_count_up[CNT_PROTOCOL] = em_cnt_protocol;
  assign rg_count_up[CNT_CORRECTED] = le_corrected;
  assign rg_count_up[CNT_UNCORRECTABLE] = le_uncorrectable;
  assign rg_count_up[CNT_DROPPED] = em_cnt_dropped;
  assign rg_count_up[CNT_SCRUB_LISTS] = au_cnt_scrub_list;
  assign rg_count_up[CNT_SCRUB_MISMATCH] = au_cnt_scrub_mismatch;
  assign rg_count_up[CNT_ERRLOG_LOST] = rg_log_lost;

  // The increments and the clear are registered ahead of the adders, because
  // the increments arrive late from the list engine and the clear is decoded
  // from the APB inputs. Every count lands one cycle later, which software
  // cannot see. The next read is decoded two cycles after the clear at the
  // earliest, when the counters have cleared.
  reg [CNT_TOTAL-1:0] rg_count_up_q;
  reg rg_counter_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_count_up_q <= {CNT_TOTAL{1'b0}};
      rg_counter_clear_q <= 1'b0;
    end else begin
      rg_count_up_q <= rg_count_up;
      rg_counter_clear_q <= rg_counter_clear;
    end
  end

  genvar counter;
  generate
    for (counter = 0; counter < CNT_TOTAL; counter = counter + 1) begin : g_counter
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rg_counter[32*counter+:32] <= 32'd0;
        end else if (rg_counter_clear_q) begin
          rg_counter[32*counter+:32] <= {31'd0, rg_count_up_q[counter]};
        end else begin
          rg_counter[32*counter+:32] <= rg_counter[32*counter+:32] +
            {31'd0, rg_count_up_q[counter]};
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_high_water <= 5'd0;
    end else if (rg_counter_clear) begin
      rg_high_water <= 5'd0;
    end else if (fe_skid_level > rg_high_water) begin
      rg_high_water <= fe_skid_level;
    end
  end

  // Read mux
  // The first access cycle reads from the flopped setup address. irq is
  // registered from IRQ_STATUS in the same cycle, so in the second access
  // cycle it agrees with the data returned.
  reg [APB_DW-1:0] rg_read_data;
  reg rg_mapped;

  always @* begin
    rg_read_data = {APB_DW{1'b0}};
    rg_mapped = 1'b1;
    case (rg_paddr_q)
      REG_ID: rg_read_data = MG_ID_VALUE;
      REG_VERSION: rg_read_data = MG_VERSION_VALUE;
      REG_CTRL: begin
        rg_read_data[CTRL_ENABLE_BIT]   = rg_enable_q;
        rg_read_data[CTRL_SCRUB_EN_BIT] = rg_scrub_en_q;
      end
      REG_STATUS: begin
        rg_read_data[STATUS_INIT_DONE_BIT] = au_init_done;
        rg_read_data[STATUS_ENABLED_BIT] = au_init_done & rg_enable_q;
        rg_read_data[STATUS_FAULT_BIT] = au_fault;
        rg_read_data[STATUS_CLEARING_BIT] = au_clearing;
        rg_read_data[STATUS_REBUILD_READY_BIT] = au_rebuild_ready;
        rg_read_data[STATUS_SNAPSHOT_BIT] = au_snapshot;
        rg_read_data[STATUS_CATCHING_UP_BIT] = te_catching_up;
      end
      REG_IRQ_STATUS: rg_read_data[IRQ_COUNT-1:0] = rg_irq_status;
      REG_IRQ_ENABLE: rg_read_data[IRQ_COUNT-1:0] = rg_irq_enable;
      REG_CUR_TICK_LO: rg_read_data = te_cur[31:0];
      REG_CUR_TICK_HI: rg_read_data[TICK_W-33:0] = te_cur[TICK_W-1:32];
      REG_NOW_TICK_LO: rg_read_data = te_now_tick[31:0];
      REG_NOW_TICK_HI: rg_read_data[TICK_W-33:0] = te_now_tick[TICK_W-1:32];
      REG_DATE: rg_read_data[DATE_W-1:0] = ss_date;
      REG_BUCKETS: rg_read_data[SESSIONS-1:0] = ss_open;
      REG_SCRUB_INTERVAL: rg_read_data[15:0] = rg_scrub_interval_q;
      REG_POOL: rg_read_data[POOL_BITS:0] = ss_pool_free;
      REG_FAULT_INFO: rg_read_data = au_fault_info;
      REG_LEVELS: begin
        rg_read_data[WIN_BITS:0] = em_win_level;
        rg_read_data[LEVELS_DUE_LSB+:DUE_AW+1] = em_due_unretired;
        rg_read_data[LEVELS_SKID_LSB+:5] = fe_skid_level;
      end
      REG_CNT_EVENTS: rg_read_data = rg_counter[32*CNT_EVENTS+:32];
      REG_CNT_REJECTED: rg_read_data = rg_counter[32*CNT_REJECTED+:32];
      REG_CNT_STALE: rg_read_data = rg_counter[32*CNT_STALE+:32];
      REG_CNT_REQUESTS: rg_read_data = rg_counter[32*CNT_REQUESTS+:32];
      REG_CNT_ACCEPTS: rg_read_data = rg_counter[32*CNT_ACCEPTS+:32];
      REG_CNT_STALE_REJECTS: rg_read_data = rg_counter[32*CNT_STALE_REJECTS+:32];
      REG_CNT_PROTOCOL: rg_read_data = rg_counter[32*CNT_PROTOCOL+:32];
      REG_CNT_CORRECTED: rg_read_data = rg_counter[32*CNT_CORRECTED+:32];
      REG_CNT_UNCORRECTABLE: rg_read_data = rg_counter[32*CNT_UNCORRECTABLE+:32];
      REG_CNT_DROPPED: rg_read_data = rg_counter[32*CNT_DROPPED+:32];
      REG_CNT_SCRUB_LISTS: rg_read_data = rg_counter[32*CNT_SCRUB_LISTS+:32];
      REG_CNT_SCRUB_MISMATCH: rg_read_data = rg_counter[32*CNT_SCRUB_MISMATCH+:32];
      REG_CNT_ERRLOG_LOST: rg_read_data = rg_counter[32*CNT_ERRLOG_LOST+:32];
      REG_SKID_HIGH_WATER: rg_read_data[4:0] = rg_high_water;
      REG_ERRLOG_LEVEL: rg_read_data[LOG_LEVEL_W-1:0] = rg_log_level;
      REG_ERRLOG_INFO: begin
        rg_read_data[ERRLOG_VALID_BIT] = rg_log_level != {LOG_LEVEL_W{1'b0}};
        rg_read_data[ERRLOG_CODE_LSB+:ERR_W] = rg_log_head[L_CODE_LSB+:ERR_W];
        rg_read_data[ERRLOG_OPCODE_LSB+:OPC_W] = rg_log_head[L_OPCODE_LSB+:OPC_W];
        rg_read_data[ERRLOG_CLASS_LSB+:CLASS_W] = rg_log_head[L_CLASS_LSB+:CLASS_W];
        rg_read_data[ERRLOG_SESS_LSB+:SESS_W] = rg_log_head[L_SESS_LSB+:SESS_W];
        rg_read_data[GEN_W-1:0] = rg_log_head[L_GEN_LSB+:GEN_W];
      end
      REG_ERRLOG_ORDER: rg_read_data = rg_log_head[L_HANDLE_LSB+:HANDLE_W+DATE_W];
      REG_ERRLOG_INDEX: rg_read_data = rg_log_head[L_INDEX_LSB+:32];
      REG_ERRLOG_POP: rg_read_data = {APB_DW{1'b0}};
      default: rg_mapped = 1'b0;
    endcase
  end

  // Completion
  reg [APB_DW-1:0] rg_prdata_q;
  reg rg_pready_q;
  reg rg_pslverr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_prdata_q  <= {APB_DW{1'b0}};
      rg_pready_q  <= 1'b0;
      rg_pslverr_q <= 1'b0;
    end else begin
      rg_prdata_q  <= rg_access & ~rg_pwrite_q ? rg_read_data : {APB_DW{1'b0}};
      rg_pready_q  <= rg_access;
      rg_pslverr_q <= rg_access & ~rg_mapped;
    end
  end

  assign apb_prdata = rg_prdata_q;
  assign apb_pready = rg_pready_q;
  assign apb_pslverr = rg_pslverr_q;
  assign irq = rg_irq_q;
  assign rg_enable = rg_enable_q;
  assign rg_scrub_en = rg_scrub_en_q;
  assign rg_scrub_interval = rg_scrub_interval_q;
  assign rg_rebuild_req = rg_rebuild_req_q;
  // The date goes to the session manager at the end of the first access
  // cycle, so a read right behind the write already sees it.
  assign rg_date_we = rg_write_date & ~rg_enabled_once & ~rg_enable_q;
  assign rg_date_wdata = rg_pwdata_q[DATE_W-1:0];

endmodule
