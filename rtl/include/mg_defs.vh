// Mineola-GTD shared definitions. Included inside every unit after its
// parameter list, so every size follows the top's parameters.

`include "mg_func.vh"

// Wire format widths
localparam HANDLE_W = 16;
localparam GEN_W = 8;
localparam OPC_W = 4;
localparam CLASS_W = 2;
localparam SESS_W = 3;
localparam DATE_W = 16;
localparam TIME_W = 64;
localparam EVT_W = 64;
localparam REQ_W = 64;
localparam RSP_W = 32;
localparam TAG_W = 5;
localparam ERR_W = 5;

// Absolute tick registers (a 64-bit time over 10^6 needs 45 bits)
localparam TICK_W = 45;
localparam NS_PER_TICK = 1000000;

// Sizes derived from the parameters
localparam NODE_COUNT = 1 << NODE_AW;
localparam L0_SLOTS = 1 << L0_BITS;
localparam L1_SLOTS = 1 << L1_BITS;
localparam L2_SLOTS = 1 << L2_BITS;
localparam L3_SLOTS = 1 << L3_BITS;
localparam WHEEL_BITS = L0_BITS + L1_BITS + L2_BITS + L3_BITS;
localparam POOL_SIZE = 1 << POOL_BITS;
localparam SESSIONS = 1 << SESS_BITS;
localparam DATES = 1 << DATE_BITS;
localparam WINDOW = 1 << WIN_BITS;
localparam PREFETCH_DEPTH = 4;
// Events between their last beat and their settle pulse, counted modulo
// 2^EVT_COUNT_W. Far fewer than 2^(EVT_COUNT_W-1) are ever in flight.
localparam EVT_COUNT_W = 8;
localparam SKID_DEPTH = 16;
localparam SKID_URGENT = 8;
localparam SKID_NEAR_FULL = 12;

// Page, superpage and hyperpage shifts of a tick
localparam PAGE_SHIFT = L0_BITS;
localparam SUPER_SHIFT = L0_BITS + L1_BITS;
localparam HYPER_SHIFT = L0_BITS + L1_BITS + L2_BITS;

// List-id map: wheel levels 0 to 3, then the session pool
localparam LIST_L0_BASE = 0;
localparam LIST_L1_BASE = LIST_L0_BASE + L0_SLOTS;
localparam LIST_L2_BASE = LIST_L1_BASE + L1_SLOTS;
localparam LIST_L3_BASE = LIST_L2_BASE + L2_SLOTS;
localparam LIST_POOL_BASE = LIST_L3_BASE + L3_SLOTS;
localparam LIST_COUNT = LIST_POOL_BASE + POOL_SIZE;
localparam LIST_W = mg_clog2(LIST_COUNT);
localparam COUNT_W = NODE_AW + 1;

// Due queue: room for every pool list, one overdue list and a level 0 share
localparam DUE_AW = POOL_BITS + 1;
localparam DUE_DEPTH = 1 << DUE_AW;
localparam DUE_L0_LIMIT = DUE_DEPTH - POOL_SIZE - 1;

// Order key kept in the node: low wheel bits of the tick, the session or the date
localparam KEY_W = (WHEEL_BITS > DATE_W) ? WHEEL_BITS : DATE_W;

// Node info word
localparam STATE_W = 2;
localparam INFO_STATE_LSB = 0;
localparam INFO_LIST_LSB = INFO_STATE_LSB + STATE_W;
localparam INFO_GEN_LSB = INFO_LIST_LSB + LIST_W;
localparam INFO_CLASS_LSB = INFO_GEN_LSB + GEN_W;
localparam INFO_KEY_LSB = INFO_CLASS_LSB + CLASS_W;
localparam INFO_MARK_BIT = INFO_KEY_LSB + KEY_W;
localparam INFO_W = INFO_MARK_BIT + 1;

// List entry word
localparam ENTRY_HEAD_LSB = 0;
localparam ENTRY_TAIL_LSB = ENTRY_HEAD_LSB + NODE_AW;
localparam ENTRY_COUNT_LSB = ENTRY_TAIL_LSB + NODE_AW;
localparam ENTRY_POLARITY_BIT = ENTRY_COUNT_LSB + COUNT_W;
localparam ENTRY_W = ENTRY_POLARITY_BIT + 1;

// Stored word widths with SECDED
localparam PTR_CODE_W = NODE_AW + mg_secded_checks(NODE_AW);
localparam INFO_CODE_W = INFO_W + mg_secded_checks(INFO_W);
localparam ENTRY_CODE_W = ENTRY_W + mg_secded_checks(ENTRY_W);

// Book event opcodes
localparam [OPC_W-1:0] OPC_INSERT = 4'd1;
localparam [OPC_W-1:0] OPC_CANCEL = 4'd2;
localparam [OPC_W-1:0] OPC_FILL = 4'd3;
localparam [OPC_W-1:0] OPC_AMEND = 4'd4;
localparam [OPC_W-1:0] OPC_CLOSE = 4'd5;
localparam [OPC_W-1:0] OPC_ROLL = 4'd6;
localparam [OPC_W-1:0] OPC_SNAP_BEGIN = 4'd7;
localparam [OPC_W-1:0] OPC_SNAP_ORDER = 4'd8;
localparam [OPC_W-1:0] OPC_SNAP_END = 4'd9;

// Order classes
localparam [CLASS_W-1:0] CLASS_TIME = 2'd0;
localparam [CLASS_W-1:0] CLASS_DAY = 2'd1;
localparam [CLASS_W-1:0] CLASS_GTD = 2'd2;

// Event beat 0 fields
localparam B0_OPC_LSB = 0;
localparam B0_CLASS_LSB = 4;
localparam B0_HANDLE_LSB = 8;
localparam B0_GEN_LSB = 24;
localparam B0_SESS_LSB = 32;
localparam B0_DATE_LSB = 40;

// Expiry request fields
localparam REQ_TAG_LSB = 0;
localparam REQ_CLASS_LSB = 5;
localparam REQ_OVERDUE_BIT = 7;
localparam REQ_HANDLE_LSB = 8;
localparam REQ_GEN_LSB = 24;
localparam REQ_KEY_LSB = 32;
localparam REQ_KEY_W = 32;

// Reply fields
localparam RSP_TAG_LSB = 0;
localparam RSP_ACCEPT_BIT = 5;
localparam RSP_HANDLE_LSB = 8;
localparam RSP_GEN_LSB = 24;

// Error codes
localparam [ERR_W-1:0] ERR_NONE = 5'd0;
localparam [ERR_W-1:0] ERR_FRAMING = 5'd1;
localparam [ERR_W-1:0] ERR_OPCODE = 5'd2;
localparam [ERR_W-1:0] ERR_NOT_ENABLED = 5'd3;
localparam [ERR_W-1:0] ERR_ELAPSED = 5'd4;
localparam [ERR_W-1:0] ERR_PAST_HORIZON = 5'd5;
localparam [ERR_W-1:0] ERR_HANDLE_LIVE = 5'd6;
localparam [ERR_W-1:0] ERR_HANDLE_RANGE = 5'd7;
localparam [ERR_W-1:0] ERR_CLASS = 5'd8;
localparam [ERR_W-1:0] ERR_SESSION_CLOSED = 5'd9;
localparam [ERR_W-1:0] ERR_DATE_RANGE = 5'd10;
localparam [ERR_W-1:0] ERR_CLOSE_CLOSED = 5'd11;
localparam [ERR_W-1:0] ERR_ROLL_DATE = 5'd12;
localparam [ERR_W-1:0] ERR_ROLL_OPEN = 5'd13;
localparam [ERR_W-1:0] ERR_ROLL_POOL = 5'd14;
localparam [ERR_W-1:0] ERR_SNAP_MISPLACED = 5'd15;
localparam [ERR_W-1:0] ERR_RECOVERING = 5'd16;

// Node states
localparam [STATE_W-1:0] NODE_FREE = 2'd0;
localparam [STATE_W-1:0] NODE_LINKED = 2'd1;
localparam [STATE_W-1:0] NODE_POPPED = 2'd2;

// List pipeline operations
localparam LOP_W = 4;
localparam [LOP_W-1:0] LOP_NOP = 4'd0;
localparam [LOP_W-1:0] LOP_LINK = 4'd1;
localparam [LOP_W-1:0] LOP_UNLINK = 4'd2;
localparam [LOP_W-1:0] LOP_POP = 4'd3;
localparam [LOP_W-1:0] LOP_MOVE = 4'd4;
localparam [LOP_W-1:0] LOP_TICK = 4'd5;
localparam [LOP_W-1:0] LOP_CLOSE = 4'd6;
localparam [LOP_W-1:0] LOP_ROLL = 4'd7;
localparam [LOP_W-1:0] LOP_CHECKOUT = 4'd8;
localparam [LOP_W-1:0] LOP_CHECKIN = 4'd9;
localparam [LOP_W-1:0] LOP_SCRUB = 4'd10;
localparam [LOP_W-1:0] LOP_CLEAR = 4'd11;
localparam [LOP_W-1:0] LOP_ADVANCE = 4'd12;
localparam [LOP_W-1:0] LOP_PUSH = 4'd13;

// Requestors at the list engine
localparam SRC_W = 2;
localparam [SRC_W-1:0] SRC_FE = 2'd0;
localparam [SRC_W-1:0] SRC_TE = 2'd1;
localparam [SRC_W-1:0] SRC_EM = 2'd2;
localparam [SRC_W-1:0] SRC_AU = 2'd3;

// List operation results
localparam RES_W = 3;
localparam [RES_W-1:0] RES_OK = 3'd0;
localparam [RES_W-1:0] RES_STALE = 3'd1;
localparam [RES_W-1:0] RES_LIVE = 3'd2;
localparam [RES_W-1:0] RES_MISMATCH = 3'd3;
localparam [RES_W-1:0] RES_FAULT = 3'd4;
localparam [RES_W-1:0] RES_SKIP = 3'd5;

// Checked-out list registers
localparam CO_EMIT = 0;
localparam CO_CASC = 1;
localparam CO_COUNT = 2;

// In-flight link scoreboard history, in issue cycles
localparam SB_DEPTH = 16;

// Slot table write kinds at P6
localparam [1:0] ST_WR_NORMAL = 2'd0;
localparam [1:0] ST_WR_CHECKOUT = 2'd1;
localparam [1:0] ST_WR_CHECKIN = 2'd2;

// Scrubber steps, carried in the class field of a SCRUB
localparam [CLASS_W-1:0] SCRUB_START = 2'd0;
localparam [CLASS_W-1:0] SCRUB_NODE = 2'd1;
localparam [CLASS_W-1:0] SCRUB_END = 2'd2;

// Cycles a scrubber request waits before it is guarded
localparam SCRUB_GUARD = 64;

// Find-next-set levels and latency
localparam [1:0] FNS_LEVEL0 = 2'd0;
localparam [1:0] FNS_LEVEL1 = 2'd1;
localparam [1:0] FNS_LEVEL2 = 2'd2;
localparam [1:0] FNS_LEVEL3 = 2'd3;
localparam FNS_LAT = 2;

// Node store error flag positions
localparam NS_NEXT = 0;
localparam NS_PREV = 1;
localparam NS_INFO = 2;
