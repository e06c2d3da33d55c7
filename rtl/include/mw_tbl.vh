// Table write bus from mw_csr and table entry formats

// Each includer uses only some of these constants
/* verilator lint_off UNUSEDPARAM */
localparam integer TBL_ID_W = 6;
localparam integer TBL_ADDR_W = 24;
localparam integer TBL_DATA_W = 512;

// Table identifiers
localparam [TBL_ID_W-1:0] TBL_HCL_BOUND = 6'h01;
localparam [TBL_ID_W-1:0] TBL_HCL_VECTOR = 6'h02;
localparam [TBL_ID_W-1:0] TBL_HCL_STRIDE = 6'h03;
localparam [TBL_ID_W-1:0] TBL_HCL_ACTION = 6'h04;
localparam [TBL_ID_W-1:0] TBL_HCL_GROUP = 6'h05;
localparam [TBL_ID_W-1:0] TBL_ANC_BLOOM = 6'h10;
localparam [TBL_ID_W-1:0] TBL_VER_INDEX = 6'h18;
localparam [TBL_ID_W-1:0] TBL_VER_NODE = 6'h19;
localparam [TBL_ID_W-1:0] TBL_VER_QUAL = 6'h1A;
localparam [TBL_ID_W-1:0] TBL_RUL_CONTENT = 6'h20;
localparam [TBL_ID_W-1:0] TBL_RUL_LIST = 6'h21;
localparam [TBL_ID_W-1:0] TBL_RUL_RULE = 6'h22;
localparam [TBL_ID_W-1:0] TBL_RUL_MOD = 6'h23;
localparam [TBL_ID_W-1:0] TBL_RUL_SHARED = 6'h24;
localparam [TBL_ID_W-1:0] TBL_RUL_GROUP = 6'h25;

// Header classifier fields
localparam integer HCL_FIELD_SRC_IP = 0;
localparam integer HCL_FIELD_DST_IP = 1;
localparam integer HCL_FIELD_SRC_PORT = 2;
localparam integer HCL_FIELD_DST_PORT = 3;
localparam integer HCL_GROUPS = 16;
localparam integer HCL_GROUP_RULES = 256;
localparam integer HCL_BOUNDS = 512;
localparam integer HCL_INTERVALS = 513;

// HCL_BOUND: addr {group[3:0], field[1:0], index[8:0]}, data[127:0] boundary
// HCL_VECTOR: addr {group[3:0], field[1:0], interval[9:0]}, data[255:0]
// HCL_STRIDE: addr {group[3:0], stride[1:0], nibble[3:0]}, data[255:0]
localparam integer HCL_STRIDE_PROTO_LO = 0;
localparam integer HCL_STRIDE_PROTO_HI = 1;
localparam integer HCL_STRIDE_FLAGS_LO = 2;
localparam integer HCL_STRIDE_FLAGS_HI = 3;
// HCL_ACTION: addr {action[1:0], word[2:0]}, data[511:0] mask of header rules
localparam integer HCL_ACTION_DROP = 0;
localparam integer HCL_ACTION_BLOCK = 1;
localparam integer HCL_ACTION_ALERT = 2;
localparam integer HCL_ACTION_MIRROR = 3;
// HCL_GROUP: addr header ID, data[3:0] rule group

// ANC_BLOOM: addr {class[1:0], hash[1:0], word[6:0]}, data[511:0]
localparam integer ANC_CLASSES = 3;
localparam integer ANC_HASHES = 3;
localparam integer ANC_PART_BITS = 65536;

// VER_INDEX: addr {class[1:0], index[14:0]}, banked
localparam integer VX_VALID_LSB = 0;
localparam integer VX_CHECK_LSB = 1;
localparam integer VX_CHECK_W = 16;
localparam integer VX_ROOT_LSB = 17;
localparam integer VX_ROOT_W = 16;
localparam integer VX_W = 33;

// VER_NODE: addr node[14:0], shared pool
localparam integer VN_BYTES_LSB = 0;
localparam integer VN_LEN_LSB = 256;
localparam integer VN_LEN_W = 6;
localparam integer VN_KIND_LSB = 262;
localparam integer VN_PRED_LSB = 264;
localparam integer VN_PRED_W = 8;
localparam integer VN_CASE_LSB = 272;
localparam integer VN_END_LSB = 273;
localparam integer VN_CONTENT_LSB = 274;
localparam integer VN_CHILD_CNT_LSB = 288;
localparam integer VN_CHILD_CNT_W = 4;
localparam integer VN_CHILD_LSB = 292;
localparam integer VN_CHILD_W = 24;
localparam integer VN_CHILD_N = 8;
localparam integer VN_QUAL_VALID_LSB = 484;
localparam integer VN_QUAL_LSB = 485;
localparam integer VN_QUAL_W = 14;
localparam integer VN_SELECT_LSB = 499;
localparam integer VN_WIDE_LSB = 500;
localparam integer VN_WIDE_BITS_LSB = 501;
localparam integer VN_WIDE_BITS_W = 3;
localparam integer VN_W = 504;
localparam [1:0] KIND_WHOLE = 2'd0;
localparam [1:0] KIND_FIRST = 2'd1;
localparam [1:0] KIND_MIDDLE = 2'd2;
localparam [1:0] KIND_LAST = 2'd3;

// VER_QUAL: addr qualifier[13:0]
localparam integer VQ_BYTES_LSB = 0;
localparam integer VQ_LEN_LSB = 24;
localparam integer VQ_CASE_LSB = 26;
localparam integer VQ_DIST_LSB = 27;
localparam integer VQ_DIST_W = 11;
localparam integer VQ_WINDOW_LSB = 38;
localparam integer VQ_WINDOW_W = 6;
localparam integer VQ_W = 44;

// RUL_CONTENT: addr content ID, banked
localparam integer RC_LIST_LSB = 0;
localparam integer RC_LIST_W = 16;
localparam integer RC_LEN_LSB = 16;
localparam integer RC_LEN_W = 5;
localparam integer RC_SHARED_LSB = 21;
localparam integer RC_KEEP_LSB = 22;
localparam integer RC_KEEP_W = 2;
localparam integer RC_HDR_VALID_LSB = 24;
localparam integer RC_HDR_LSB = 25;
localparam integer RC_LIMIT_VALID_LSB = 37;
localparam integer RC_LIMIT_LSB = 38;
localparam integer RC_LIMIT_W = 17;
localparam integer RC_W = 55;

// Keep modes of RUL_CONTENT
localparam [RC_KEEP_W-1:0] KEEP_NONE = 2'd0;
localparam [RC_KEEP_W-1:0] KEEP_FIRST = 2'd1;
localparam [RC_KEEP_W-1:0] KEEP_LAST = 2'd2;
localparam [RC_KEEP_W-1:0] KEEP_EVERY = 2'd3;

// RUL_LIST: addr list[15:0], shared pool, 16 rule IDs and the next entry
localparam integer RL_RULES_N = 16;
localparam integer RL_NEXT_VALID_LSB = 240;
localparam integer RL_NEXT_LSB = 241;
localparam integer RL_NEXT_W = 16;
localparam integer RL_NEXT_CNT_LSB = 257;
localparam integer RL_W = 262;

// RUL_RULE: addr rule ID, banked
localparam integer RR_ACT_LSB = 0;
localparam integer RR_HDR_LSB = 4;
localparam integer RR_CNT_LSB = 16;
localparam integer RR_CNT_W = 4;
localparam integer RR_CONTENTS_LSB = 20;
localparam integer RR_CONTENTS_N = 8;
localparam integer RR_MOD_VALID_LSB = 132;
localparam integer RR_MOD_LSB = 133;
localparam integer RR_MOD_W = 16;
localparam integer RR_W = 149;

// RUL_MOD: addr {block[12:0], content[2:0]}, shared pool
localparam integer RM_FIELD_W = 16;
localparam integer RM_OFFSET_LSB = 0;
localparam integer RM_DEPTH_LSB = 16;
localparam integer RM_DISTANCE_LSB = 32;
localparam integer RM_WITHIN_LSB = 48;
localparam integer RM_FLAG_OFFSET = 64;
localparam integer RM_FLAG_DEPTH = 65;
localparam integer RM_FLAG_DISTANCE = 66;
localparam integer RM_FLAG_WITHIN = 67;
localparam integer RM_LENGTH_LSB = 68;
localparam integer RM_LENGTH_W = 11;
localparam integer RM_W = 79;

// RUL_SHARED: addr bucket[12:0], banked, four ways
localparam integer RS_WAYS = 4;
localparam integer RS_WAY_W = 40;
localparam integer RS_CONTENT_LSB = 1;
localparam integer RS_HDR_LSB = 15;
localparam integer RS_GROUP_LSB = 27;
localparam integer RS_GROUP_W = 13;
localparam integer RS_W = 160;

// RUL_GROUP: addr group line[12:0], shared pool
localparam integer RG_LIST_LSB = 0;
localparam integer RG_RULES_LSB = 16;
localparam integer RG_DICT_CNT_LSB = 21;
localparam integer RG_NEXT_VALID_LSB = 25;
localparam integer RG_NEXT_LSB = 26;
localparam integer RG_DICT_LSB = 39;
localparam integer RG_DICT_N = 15;
localparam integer RG_MASK_LSB = 249;
localparam integer RG_W = 489;
/* verilator lint_on UNUSEDPARAM */
