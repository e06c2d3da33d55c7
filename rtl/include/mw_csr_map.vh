// AXI4-Lite register offsets and event counter indices

// Each includer uses only some of these constants
/* verilator lint_off UNUSEDPARAM */
localparam integer CSR_ADDR_W = 16;

// Identification and control
localparam [CSR_ADDR_W-1:0] REG_ID = 16'h0000;
localparam [CSR_ADDR_W-1:0] REG_STATUS = 16'h0004;
localparam [CSR_ADDR_W-1:0] REG_CONTROL = 16'h0008;
localparam [CSR_ADDR_W-1:0] REG_EPOCH = 16'h000C;
localparam [CSR_ADDR_W-1:0] REG_PARSE_ACTION = 16'h0010;
localparam [CSR_ADDR_W-1:0] REG_FAIL_MODE = 16'h0014;
localparam [CSR_ADDR_W-1:0] REG_HOLD_TIMEOUT = 16'h0018;
localparam [CSR_ADDR_W-1:0] REG_IDLE_TIMEOUT = 16'h001C;
localparam [CSR_ADDR_W-1:0] REG_CLOSE_TIMEOUT = 16'h0020;
localparam [CSR_ADDR_W-1:0] REG_AGING_RATE = 16'h0024;
localparam [CSR_ADDR_W-1:0] REG_TICK_DIV = 16'h0028;

// DRAM regions
localparam [CSR_ADDR_W-1:0] REG_DIR_BASE_LO = 16'h0040;
localparam [CSR_ADDR_W-1:0] REG_DIR_BASE_HI = 16'h0044;
localparam [CSR_ADDR_W-1:0] REG_CTX_BASE_LO = 16'h0048;
localparam [CSR_ADDR_W-1:0] REG_CTX_BASE_HI = 16'h004C;
localparam [CSR_ADDR_W-1:0] REG_SET_BASE_LO = 16'h0050;
localparam [CSR_ADDR_W-1:0] REG_SET_BASE_HI = 16'h0054;
localparam [CSR_ADDR_W-1:0] REG_HELD_BASE_LO = 16'h0058;
localparam [CSR_ADDR_W-1:0] REG_HELD_BASE_HI = 16'h005C;
localparam [CSR_ADDR_W-1:0] REG_STASH_BASE_LO = 16'h0060;
localparam [CSR_ADDR_W-1:0] REG_STASH_BASE_HI = 16'h0064;
localparam [CSR_ADDR_W-1:0] REG_BUCKETS_LOG2 = 16'h0068;
localparam [CSR_ADDR_W-1:0] REG_FLOW_START = 16'h006C;

// Host alert ring
localparam [CSR_ADDR_W-1:0] REG_ALERT_BASE_LO = 16'h0080;
localparam [CSR_ADDR_W-1:0] REG_ALERT_BASE_HI = 16'h0084;
localparam [CSR_ADDR_W-1:0] REG_ALERT_SIZE_LOG2 = 16'h0088;
localparam [CSR_ADDR_W-1:0] REG_ALERT_PROD = 16'h008C;
localparam [CSR_ADDR_W-1:0] REG_ALERT_CONS = 16'h0090;
localparam [CSR_ADDR_W-1:0] REG_IRQ_COUNT = 16'h0094;
localparam [CSR_ADDR_W-1:0] REG_IRQ_TIMER = 16'h0098;
localparam [CSR_ADDR_W-1:0] REG_IRQ_STATUS = 16'h009C;
localparam [CSR_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h00A0;

// Host mirror ring
localparam [CSR_ADDR_W-1:0] REG_MIRROR_BASE_LO = 16'h00C0;
localparam [CSR_ADDR_W-1:0] REG_MIRROR_BASE_HI = 16'h00C4;
localparam [CSR_ADDR_W-1:0] REG_MIRROR_SIZE_LOG2 = 16'h00C8;
localparam [CSR_ADDR_W-1:0] REG_MIRROR_PROD = 16'h00CC;
localparam [CSR_ADDR_W-1:0] REG_MIRROR_POST = 16'h00D0;

// Indirect table access
localparam [CSR_ADDR_W-1:0] REG_TBL_SELECT = 16'h0100;
localparam [CSR_ADDR_W-1:0] REG_TBL_ADDR = 16'h0104;
localparam [CSR_ADDR_W-1:0] REG_TBL_COMMAND = 16'h0108;
localparam [CSR_ADDR_W-1:0] REG_TBL_DATA0 = 16'h0140;
localparam integer TBL_DATA_WORDS = 16;

// Event counters, 64 bits each at COUNTER_BASE + 8 * index
localparam [CSR_ADDR_W-1:0] REG_COUNTER_BASE = 16'h1000;
localparam integer EVT_W = 128;

// Status bits
localparam integer STATUS_INIT_DONE = 0;
localparam integer STATUS_SWAP_PENDING = 1;
localparam integer STATUS_ACTIVE_BANK = 2;

// Control bits
localparam integer CONTROL_SWAP = 0;
localparam integer CONTROL_COUNTER_CLEAR = 1;

// Interrupt bits
localparam integer IRQ_ALERT = 0;
localparam integer IRQ_MIRROR = 1;
localparam integer IRQ_SWAP = 2;

// Event counter indices
localparam integer EVT_PRS_FRAME = 0;
localparam integer EVT_PRS_MAC_ERR = 1;
localparam integer EVT_PRS_TRUNC = 2;
localparam integer EVT_PRS_OVERSIZE = 3;
localparam integer EVT_PRS_RUNT = 4;
localparam integer EVT_PRS_PARSE_ERR = 5;
localparam integer EVT_PRS_HDR_LONG = 6;
localparam integer EVT_PRS_NONFLOW = 7;
localparam integer EVT_HCL_HDR_OVF = 8;
localparam integer EVT_HCL_HO_MATCH = 9;
localparam integer EVT_FLW_HIT = 10;
localparam integer EVT_FLW_MISS = 11;
localparam integer EVT_FLW_NEW = 12;
localparam integer EVT_FLW_TABLE_FULL = 13;
localparam integer EVT_FLW_EVICT = 14;
localparam integer EVT_FLW_PARK = 15;
localparam integer EVT_FLW_DRAM_ERR = 16;
localparam integer EVT_FLW_STASH = 17;
localparam integer EVT_TRO_INORDER = 18;
localparam integer EVT_TRO_RETRANS = 19;
localparam integer EVT_TRO_ANOMALY = 20;
localparam integer EVT_TRO_OOO = 21;
localparam integer EVT_TRO_FAIL_OPEN = 22;
localparam integer EVT_TRO_FAIL_CLOSED = 23;
localparam integer EVT_TRO_RST = 24;
localparam integer EVT_TRO_DROP_SEQ = 25;
localparam integer EVT_PBF_RSV_WAIT = 26;
localparam integer EVT_PBF_REINJ = 27;
localparam integer EVT_ANC_CANDIDATE = 28;
localparam integer EVT_ANC_STALL = 29;
localparam integer EVT_VER_MATCH = 30;
localparam integer EVT_VER_FALSE = 31;
localparam integer EVT_VER_CHAIN_OVF = 32;
localparam integer EVT_VER_CUT = 33;
localparam integer EVT_VER_CHAIN_SAVE = 72;
localparam integer EVT_VER_CHAIN_RESUME = 73;
localparam integer EVT_VER_CHAIN_DROP = 74;
localparam integer EVT_RUL_EVENT = 34;
localparam integer EVT_RUL_CHECK = 35;
localparam integer EVT_RUL_MATCH = 36;
localparam integer EVT_RUL_SET_OVF = 37;
localparam integer EVT_RUL_MOD_CHECK = 80;
localparam integer EVT_RUL_LIST_NEXT = 81;
localparam integer EVT_RUL_SHARED_READ = 82;
localparam integer EVT_RUL_GROUP_CHECK = 83;
localparam integer EVT_VDT_PASS = 38;
localparam integer EVT_VDT_DROP_RULE = 39;
localparam integer EVT_VDT_DROP_BLOCKED = 40;
localparam integer EVT_VDT_DROP_FRAME = 41;
localparam integer EVT_VDT_DROP_PARSE = 42;
localparam integer EVT_VDT_DROP_FAIL = 43;
localparam integer EVT_VDT_ALERT = 44;
localparam integer EVT_VDT_MIRROR = 45;
localparam integer EVT_HIF_ALERT = 46;
localparam integer EVT_HIF_ALERT_DROP = 47;
localparam integer EVT_HIF_MIRROR = 48;
localparam integer EVT_HIF_MIRROR_DROP = 49;
localparam integer EVT_MEM_READ = 50;
localparam integer EVT_MEM_WRITE = 51;
localparam integer EVT_MEM_READ_ERR = 52;
localparam integer EVT_MEM_WRITE_ERR = 53;
localparam integer EVT_VDT_DROP_TCP = 54;
localparam integer EVT_TRO_HELD = 55;
localparam integer EVT_TRO_HOLD_OVF = 56;
localparam integer EVT_TRO_REINJ = 57;
localparam integer EVT_TRO_DEFER = 58;
localparam integer EVT_TRO_DRAIN = 59;
localparam integer EVT_TRO_HELD_ERR = 60;
localparam integer EVT_TRO_HOLD_TIMEOUT = 61;
localparam integer EVT_TRO_HELD_DROP = 62;
localparam integer EVT_TRO_HELD_COPY = 63;

// Index 64 to 71 is kept for mw_flw
// drains, flushes and aging, 72 to 79 for mw_ver chains, 80 to 87 for mw_rul
// groups and modifiers, 88 to 103 for mw_csr, mw_vdt, mw_hif and mw_pbf.
localparam integer EVT_CSR_SWAP = 88;
localparam integer EVT_CSR_SWAP_REFUSED = 89;
localparam integer EVT_HIF_MIRROR_DESC_ERR = 90;
localparam integer EVT_HIF_MIRROR_TRUNC = 91;
localparam integer EVT_HIF_WRITE_ERR = 92;
localparam integer EVT_VDT_MIRROR_BUSY = 93;
/* verilator lint_on UNUSEDPARAM */
