// Flit, codeword and lane formats shared by every unit

// FLIT
localparam integer GFL_FLIT_W = 1024;
localparam integer GFL_FLIT_BYTES = 128;
localparam integer GFL_HDR_W = 32;
localparam integer GFL_PAYLOAD_W = 960;
localparam integer GFL_CRC_W = 32;
localparam integer GFL_CRC_DATA_W = 992;  // header and payload, bytes 0 to 123
localparam integer GFL_PAYLOAD_LSB = 32;
localparam integer GFL_CRC_LSB = 992;

// SEQUENCE SPACE
localparam integer GFL_SEQ_W = 12;
localparam integer GFL_SEQ_SPACE = 4096;
localparam integer GFL_WINDOW_MAX = 1024;
localparam integer GFL_WINDOW_W = 11;  // holds 2 to 1024
localparam integer GFL_WIN_IDX_W = 10;  // seq[9:0] indexes the 1024-entry bitmaps
localparam integer GFL_BANKS = 4;  // RAM bank is seq[1:0]
localparam integer GFL_BANK_W = 2;
localparam integer GFL_BANK_DEPTH = 256;  // seq[9:2]
localparam integer GFL_BANK_ADDR_W = 8;
localparam [GFL_SEQ_W-1:0] GFL_SEQ_NONE = 12'hfff;  // ack and marks after a flush

// HEADER FIELDS (flit bit positions)
localparam integer GFL_HDR_SEQ_LSB = 0;
localparam integer GFL_HDR_ACK_LSB = 12;
localparam integer GFL_HDR_TYPE_LSB = 24;
localparam integer GFL_HDR_TYPE_W = 3;
localparam integer GFL_HDR_REPLAY_BIT = 27;
localparam integer GFL_HDR_EPOCH_LSB = 28;
localparam integer GFL_EPOCH_W = 2;
localparam integer GFL_HDR_RSVD_LSB = 30;

// FLIT TYPES
localparam [2:0] GFL_TYPE_NULL = 3'd0;
localparam [2:0] GFL_TYPE_DATA = 3'd1;
localparam [2:0] GFL_TYPE_NAK = 3'd2;
localparam [2:0] GFL_TYPE_STATUS = 3'd3;
localparam [2:0] GFL_TYPE_INIT = 3'd4;

// NAK PAYLOAD (payload bit positions)
localparam integer GFL_NAK_BASE_LSB = 0;  // 12 bits, multiple of 32
localparam integer GFL_NAK_MAP_LSB = 32;  // bit i reports base + i
localparam integer GFL_NAK_MAP_W = 512;
localparam integer GFL_NAK_ALIGN = 32;

// STATUS PAYLOAD (payload bit positions, indexed by far TX lane ID)
localparam integer GFL_STATUS_LOCKED_LSB = 0;
localparam integer GFL_STATUS_HEALTHY_LSB = 8;
localparam integer GFL_STATUS_MASK_W = 8;
localparam integer GFL_STATUS_NUM_LSB = 16;  // STATUS number, mod 65536
localparam integer GFL_STATUS_NUM_W = 16;
localparam integer GFL_STATUS_LAST_LSB = 32;  // last count of far lane ID j at 32 + 16j
localparam integer GFL_STATUS_LAST_STRIDE = 16;
localparam integer GFL_STATUS_LAST_W = 13;  // codeword count [11:0] and valid bit [12]
localparam integer GFL_STATUS_LAST_VALID_BIT = 12;
localparam integer GFL_STATUS_LASTS_W = GFL_STATUS_MASK_W * GFL_STATUS_LAST_W;

// INIT PAYLOAD (payload bit positions)
localparam integer GFL_INIT_EPOCH_LSB = 0;
localparam integer GFL_INIT_ECHO_VALID_BIT = 2;
localparam integer GFL_INIT_ECHO_EPOCH_LSB = 3;
localparam integer GFL_INIT_SENDER_UP_BIT = 5;

// TX NEW-FLIT BUFFER
localparam integer GFL_NEWBUF_DEPTH = 8;
localparam integer GFL_NEWBUF_PTR_W = 3;
localparam integer GFL_NEWBUF_SLICES = 4;  // gfl_spray_newbuf instances, one bit slice each
localparam integer GFL_NEWBUF_SLICE_W = GFL_FLIT_W / GFL_NEWBUF_SLICES;

// CLIENT BEAT
localparam integer GFL_SLOTS = 2;
localparam integer GFL_CLIENT_W = 1920;  // slot 0 in [959:0], it takes the lower number

// RS(544,514) OVER GF(2^10)
localparam integer GFL_SYM_W = 10;
localparam integer GFL_CW_SYMS = 544;
localparam integer GFL_MSG_SYMS = 514;
localparam integer GFL_PAR_SYMS = 30;
localparam integer GFL_T = 15;
localparam integer GFL_CW_W = 5440;
localparam integer GFL_MSG_W = 5140;
localparam integer GFL_GF_POLY = 'h409;  // x^10 + x^3 + 1

// LANE BEATS
localparam integer GFL_BEAT_W = 160;
localparam integer GFL_BEAT_SYMS = 16;
localparam integer GFL_CW_BEATS = 34;
localparam integer GFL_BEAT_IDX_W = 6;
localparam integer GFL_FLITS_PER_CW = 5;
localparam integer GFL_PAR_BEAT = 32;  // first beat holding parity

// LANE FIELD (codeword bits 5120 to 5139, start of beat 32)
localparam integer GFL_LF_LSB = 5120;
localparam integer GFL_LF_W = 20;
localparam integer GFL_LF_LANE_LSB = 0;
localparam integer GFL_LF_LANE_W = 3;
localparam integer GFL_LF_SLOTS_LSB = 3;  // bit 3 + k is slot k
localparam integer GFL_LF_COUNT_LSB = 8;
localparam integer GFL_LF_COUNT_W = 12;

// MARKER BEAT
localparam integer GFL_MARKER_CMP_W = 152;  // bits compared in hunt and lock
localparam [151:0] GFL_MARKER_PATTERN = 152'h77a9642b9ccbbfa353ea384f4e16a41d3b45f6;
localparam [4:0] GFL_MARKER_TAG = 5'b10101;  // bits [159:155]
localparam integer GFL_MARKER_LANE_LSB = 152;  // bits [154:152]
localparam integer GFL_MARKER_MAX_ERR = 8;  // a match allows this many bit errors
localparam integer GFL_MARKER_IVL_W = 12;  // codewords between markers

// LANES
localparam integer GFL_MAX_LANES = 8;
localparam integer GFL_LANE_W = 3;

// LOCK AND HEALTH LIMITS
localparam integer GFL_MARKER_COUNT_W = 4;  // LOCK_GOOD and LOSS_BAD
localparam integer GFL_LOSS_UNCORR_W = 8;
localparam integer GFL_HEALTH_WINDOW_W = 12;  // codewords per window
localparam integer GFL_HEALTH_UNCORR_W = 8;
localparam integer GFL_HEALTH_CORR_W = 16;  // holds 4095 codewords of 15 symbols
localparam integer GFL_HEALTH_CLEAN_W = 4;
localparam integer GFL_CORR_COUNT_W = 4;  // symbols corrected in one codeword, 0 to GFL_T

// TIMERS AND COUNTERS
localparam integer GFL_TIMER_W = 20;
localparam integer GFL_COUNTER_W = 32;
localparam integer GFL_EVENT_COUNT_W = 2;  // events of one kind per cycle, 0 to 2
localparam integer GFL_LOST_INC_W = GFL_WIN_IDX_W + 1;  // numbers found lost per cycle, 0 to 1024

// LINK STATES
localparam integer GFL_LINK_STATE_W = 2;
localparam [GFL_LINK_STATE_W-1:0] GFL_LINK_DOWN = 2'd0;
localparam [GFL_LINK_STATE_W-1:0] GFL_LINK_INIT = 2'd1;
localparam [GFL_LINK_STATE_W-1:0] GFL_LINK_UP = 2'd2;
