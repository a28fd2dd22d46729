// APB register map. sw/mg_gtd_regs.h carries the same offsets and fields.

localparam APB_AW = 12;
localparam APB_DW = 32;

localparam [31:0] MG_ID_VALUE = 32'h4D47_5444;
localparam [31:0] MG_VERSION_VALUE = 32'h0001_0000;

localparam [APB_AW-1:0] REG_ID = 12'h000;
localparam [APB_AW-1:0] REG_VERSION = 12'h004;
localparam [APB_AW-1:0] REG_CTRL = 12'h008;
localparam [APB_AW-1:0] REG_STATUS = 12'h00C;
localparam [APB_AW-1:0] REG_IRQ_STATUS = 12'h010;
localparam [APB_AW-1:0] REG_IRQ_ENABLE = 12'h014;
localparam [APB_AW-1:0] REG_CUR_TICK_LO = 12'h018;
localparam [APB_AW-1:0] REG_CUR_TICK_HI = 12'h01C;
localparam [APB_AW-1:0] REG_NOW_TICK_LO = 12'h020;
localparam [APB_AW-1:0] REG_NOW_TICK_HI = 12'h024;
localparam [APB_AW-1:0] REG_DATE = 12'h028;
localparam [APB_AW-1:0] REG_BUCKETS = 12'h02C;
localparam [APB_AW-1:0] REG_SCRUB_INTERVAL = 12'h030;
localparam [APB_AW-1:0] REG_POOL = 12'h034;
localparam [APB_AW-1:0] REG_FAULT_INFO = 12'h038;
localparam [APB_AW-1:0] REG_LEVELS = 12'h03C;

localparam [APB_AW-1:0] REG_CNT_EVENTS = 12'h040;
localparam [APB_AW-1:0] REG_CNT_REJECTED = 12'h044;
localparam [APB_AW-1:0] REG_CNT_STALE = 12'h048;
localparam [APB_AW-1:0] REG_CNT_REQUESTS = 12'h04C;
localparam [APB_AW-1:0] REG_CNT_ACCEPTS = 12'h050;
localparam [APB_AW-1:0] REG_CNT_STALE_REJECTS = 12'h054;
localparam [APB_AW-1:0] REG_CNT_PROTOCOL = 12'h058;
localparam [APB_AW-1:0] REG_CNT_CORRECTED = 12'h05C;
localparam [APB_AW-1:0] REG_CNT_UNCORRECTABLE = 12'h060;
localparam [APB_AW-1:0] REG_CNT_DROPPED = 12'h064;
localparam [APB_AW-1:0] REG_CNT_SCRUB_LISTS = 12'h068;
localparam [APB_AW-1:0] REG_CNT_SCRUB_MISMATCH = 12'h06C;
localparam [APB_AW-1:0] REG_CNT_ERRLOG_LOST = 12'h070;
localparam [APB_AW-1:0] REG_SKID_HIGH_WATER = 12'h074;

localparam [APB_AW-1:0] REG_ERRLOG_LEVEL = 12'h080;
localparam [APB_AW-1:0] REG_ERRLOG_INFO = 12'h084;
localparam [APB_AW-1:0] REG_ERRLOG_ORDER = 12'h088;
localparam [APB_AW-1:0] REG_ERRLOG_INDEX = 12'h08C;
localparam [APB_AW-1:0] REG_ERRLOG_POP = 12'h090;

// CTRL fields
localparam CTRL_ENABLE_BIT = 0;
localparam CTRL_SCRUB_EN_BIT = 1;
localparam CTRL_REBUILD_REQ_BIT = 8;
localparam CTRL_COUNTER_CLEAR_BIT = 9;

// STATUS fields
localparam STATUS_INIT_DONE_BIT = 0;
localparam STATUS_ENABLED_BIT = 1;
localparam STATUS_FAULT_BIT = 2;
localparam STATUS_CLEARING_BIT = 3;
localparam STATUS_REBUILD_READY_BIT = 4;
localparam STATUS_SNAPSHOT_BIT = 5;
localparam STATUS_CATCHING_UP_BIT = 6;

// Interrupt status and enable fields
localparam IRQ_FAULT_BIT = 0;
localparam IRQ_ERRLOG_BIT = 1;
localparam IRQ_ERRLOG_LOST_BIT = 2;
localparam IRQ_CORRECTED_BIT = 3;
localparam IRQ_REBUILD_READY_BIT = 4;
localparam IRQ_PROTOCOL_BIT = 5;
localparam IRQ_SCRUB_MISMATCH_BIT = 6;
localparam IRQ_COUNT = 7;

// Error log
localparam ERRLOG_DEPTH = 16;

// Reset values
localparam [15:0] SCRUB_INTERVAL_RESET = 16'd64;
