// DRAM port, packet buffer and host port widths

// Each includer uses only some of these constants
/* verilator lint_off UNUSEDPARAM */
// DRAM AXI4 master
localparam integer DRAM_ADDR_W = 40;
localparam integer DRAM_DATA_W = 512;
localparam integer DRAM_ID_W = 8;
localparam integer DRAM_LINE_BYTES = 64;
localparam integer MEM_TAG_W = 6;
localparam integer MEM_LEN_W = 8;
localparam integer MEM_CLIENT_W = 2;
localparam [MEM_CLIENT_W-1:0] MEM_CLIENT_FLW = 2'd0;
localparam [MEM_CLIENT_W-1:0] MEM_CLIENT_TRO = 2'd1;
localparam [MEM_CLIENT_W-1:0] MEM_CLIENT_RUL = 2'd2;

// DRAM region strides
localparam integer DIR_LINE_BYTES = 64;
localparam integer CTX_BYTES = 128;
localparam integer SET_BYTES = 256;
localparam integer HELD_FRAME_BYTES = 9216;

// Directory line: four ways and the overflow mark
localparam integer DIR_WAYS = 4;
localparam integer DIR_WAY_W = 44;
localparam integer DIR_WAY_VALID_LSB = 0;
localparam integer DIR_WAY_FP_LSB = 1;
localparam integer DIR_WAY_SET_LSB = 33;
localparam integer DIR_WAY_SET_W = 11;
localparam integer DIR_OVERFLOW_LSB = 176;

// Matched-content set line: 8 entries of content ID and end offset
localparam integer SET_ENTRY_W = 46;
localparam integer SET_LINE_ENTRIES = 8;
localparam integer SET_ENTRIES = 32;

// Packet buffer
localparam integer PBF_CELL_BYTES = 256;
localparam integer PBF_CELL_W = 2048;
localparam integer PBF_BEAT_W = 512;
localparam integer PBF_CELL_ADDR_W = 12;
localparam integer PBF_REINJ_CELLS = 36;
localparam integer PBF_FRAME_CELLS_MAX = 36;
localparam integer FRAME_BYTES_MAX = 9216;

// Host AXI4 master
localparam integer HOST_ADDR_W = 64;
localparam integer HOST_DATA_W = 256;
localparam integer HOST_ID_W = 4;
localparam integer ALERT_RECORD_BYTES = 64;

// Alert record fields, bit offsets in the 64-byte record (little-endian bytes)
localparam integer AR_SRC_IP_LSB = 0;
localparam integer AR_DST_IP_LSB = 128;
localparam integer AR_SPORT_LSB = 256;
localparam integer AR_DPORT_LSB = 272;
localparam integer AR_PROTO_LSB = 288;
localparam integer AR_FLAGS_LSB = 296;
localparam integer AR_PKT_LEN_LSB = 304;
localparam integer AR_RULE_LSB = 320;
localparam integer AR_ACTION_LSB = 352;
localparam integer AR_STREAM_OFF_LSB = 384;
localparam integer AR_TIMESTAMP_LSB = 448;
localparam integer AR_FLAG_IPV6 = 0;
localparam integer AR_FLAG_HEADER_ONLY = 1;
localparam integer AR_FLAG_PARSE = 2;
/* verilator lint_on UNUSEDPARAM */
