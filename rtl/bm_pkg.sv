// Blida-MEE shared widths, formats and unit interface types
package bm_pkg;

  // AXI ports
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned S_ID_W = 6;
  localparam int unsigned M_ID_W = 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;

  // APB port
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Line, page and counter geometry
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W;
  localparam int unsigned BEATS_PER_LINE = LINE_BYTES / AXI_STRB_W;
  localparam int unsigned BEAT_W = 2;
  localparam int unsigned LINE_W = LINE_BYTES * 8;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned LINES_PER_PAGE = 64;
  localparam int unsigned LINE_IN_PAGE_W = 6;
  localparam int unsigned MAJOR_W = 48;
  localparam int unsigned MINOR_W = 7;
  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned TAG_W = 64;
  localparam int unsigned TAGS_PER_MAC_LINE = 8;

  // Minors per counter-block word: word 0 carries the major first
  localparam int unsigned CTR_WORD0_MINORS = 11;
  localparam int unsigned CTR_WORD_MINORS = 18;

  // Region and tree geometry
  localparam int unsigned REGION_LOG2_MIN = 26;
  localparam int unsigned REGION_LOG2_MAX = 34;
  localparam int unsigned REGION_LOG2_W = 6;
  localparam int unsigned TREE_ARITY = 8;
  localparam int unsigned TREE_DEPTH_MIN = 5;
  localparam int unsigned TREE_DEPTH_MAX = 8;
  localparam int unsigned TREE_LEVEL_W = 4;

  // Trackers and check slots
  localparam int unsigned MAX_READ_TRACKERS = 32;
  localparam int unsigned NUM_WRITE_TRACKERS = 16;
  localparam int unsigned NUM_REENC_SLOTS = 4;
  localparam int unsigned READ_SLOT_W = 5;
  localparam int unsigned WRITE_SLOT_W = 4;
  localparam int unsigned CHK_SLOT_W = 6;
  localparam int unsigned CHK_SLOT_WRITE_BASE = 32;
  localparam int unsigned CHK_SLOT_REENC_BASE = 48;
  localparam int unsigned NUM_CHK_SLOTS = CHK_SLOT_REENC_BASE + NUM_REENC_SLOTS;

  // Metadata cache
  localparam int unsigned META_WAYS = 4;
  localparam int unsigned NUM_MSHRS = 8;
  localparam int unsigned NUM_EVICT_ENTRIES = 8;
  localparam int unsigned EVICT_ENTRY_W = $clog2(NUM_EVICT_ENTRIES);
  localparam int unsigned META_TAG_W = 6;
  localparam int unsigned META_CLIENT_CTR = 0;
  localparam int unsigned META_CLIENT_TAG = 1;
  localparam int unsigned META_CLIENT_TREE = 2;
  localparam int unsigned META_CLIENT_REENC = 3;
  localparam int unsigned NUM_META_CLIENTS = 4;
  localparam int unsigned META_PIN_SLOTS = 4;

  // Engine-issued downstream traffic
  localparam int unsigned ENG_SRC_CACHE = 0;
  localparam int unsigned ENG_SRC_TREE = 1;
  localparam int unsigned ENG_SRC_REENC = 2;
  localparam int unsigned NUM_ENG_SRCS = 3;
  localparam int unsigned ENG_INDEX_W = 4;

  // Fault sources and busy inputs of control
  localparam int unsigned FAULT_SRC_TRACKER = 0;
  localparam int unsigned FAULT_SRC_CACHE = 1;
  localparam int unsigned FAULT_SRC_TREE = 2;
  localparam int unsigned FAULT_SRC_REENC = 3;
  localparam int unsigned NUM_FAULT_SRCS = 4;
  localparam int unsigned BUSY_SRC_TRACKER = 0;
  localparam int unsigned BUSY_SRC_CTR = 1;
  localparam int unsigned BUSY_SRC_PAD = 2;
  localparam int unsigned BUSY_SRC_MAC = 3;
  localparam int unsigned BUSY_SRC_CACHE = 4;
  localparam int unsigned BUSY_SRC_MEM = 5;
  localparam int unsigned BUSY_SRC_TREE = 6;
  localparam int unsigned BUSY_SRC_REENC = 7;
  localparam int unsigned NUM_BUSY_SRCS = 8;

  // AES
  localparam int unsigned AES_ROUNDS = 10;
  localparam int unsigned AES_KEY_W = 128;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [AXI_ADDR_W-1:PAGE_OFFSET_W] page_addr_t;
  typedef logic [MAJOR_W-1:0] major_t;
  typedef logic [MINOR_W-1:0] minor_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [AES_KEY_W-1:0] aes_key_t;
  typedef logic [CHK_SLOT_W-1:0] chk_slot_t;

  typedef enum logic [1:0] {
    AXI_BURST_FIXED = 2'd0,
    AXI_BURST_INCR  = 2'd1,
    AXI_BURST_WRAP  = 2'd2
  } axi_burst_e;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'd0,
    AXI_RESP_EXOKAY = 2'd1,
    AXI_RESP_SLVERR = 2'd2,
    AXI_RESP_DECERR = 2'd3
  } axi_resp_e;

  // Split counter of one line
  typedef struct packed {
    major_t major;
    minor_t minor;
  } line_ctr_t;

  // Configuration held by control, stable while protected
  typedef struct packed {
    logic protect;
    logic fail;
    logic [AXI_ADDR_W-1:0] region_base;
    logic [REGION_LOG2_W-1:0] region_log2;
    logic [AXI_ADDR_W-1:0] meta_base;
    line_addr_t mac_base_line;
    line_addr_t ctr_base_line;
    logic [TREE_DEPTH_MAX-1:1][LINE_ADDR_W-1:0] tree_base_line;
    logic [TREE_LEVEL_W-1:0] tree_depth;
  } cfg_t;

  // Pad engine request and result
  typedef struct packed {
    chk_slot_t slot;
    logic [BEAT_W-1:0] beat;
    logic old_ctr;
  } pad_dest_t;

  typedef struct packed {
    line_addr_t line_addr;
    major_t major;
    minor_t minor;
    logic [BEAT_W-1:0] block;
    pad_dest_t dest;
  } pad_req_t;

  typedef struct packed {
    block_t pad;
    pad_dest_t dest;
  } pad_rsp_t;

  // MAC engine: mask request for a check slot
  typedef struct packed {
    chk_slot_t slot;
    line_addr_t line_addr;
    major_t major;
    minor_t minor;
  } mac_chk_req_t;

  // MAC engine: one beat of a line to be tagged
  typedef enum logic {
    MAC_KIND_DATA = 1'b0,
    MAC_KIND_NODE = 1'b1
  } mac_kind_e;

  typedef struct packed {
    block_t data;
    logic [BEAT_W-1:0] beat;
    mac_kind_e kind;
    line_addr_t line_addr;
    major_t major;
    minor_t minor;
    logic [TREE_LEVEL_W-1:0] level;
    logic [CHK_SLOT_W-1:0] dest;
  } mac_gen_beat_t;

  typedef struct packed {
    tag_t tag;
    logic [CHK_SLOT_W-1:0] dest;
  } mac_gen_rsp_t;

  // Downstream data read beat, as seen by the tracker and the MAC engine
  typedef struct packed {
    chk_slot_t slot;
    logic [AXI_DATA_W-1:0] data;
    axi_resp_e resp;
    logic last;
    logic [BEAT_W-1:0] beat;
    logic pass;
  } dn_r_t;

  // Tracker to memory port: data read and write commands
  typedef struct packed {
    chk_slot_t slot;
    logic pass;
    logic [S_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    logic [AXI_SIZE_W-1:0] size;
    axi_burst_e burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } dn_ar_t;

  typedef struct packed {
    logic [WRITE_SLOT_W-1:0] slot;
    logic pass;
    logic [S_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    logic [AXI_SIZE_W-1:0] size;
    axi_burst_e burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } dn_aw_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } dn_w_t;

  typedef struct packed {
    logic [WRITE_SLOT_W-1:0] slot;
    axi_resp_e resp;
  } dn_b_t;

  // Engine-issued line transfers (cache, tree engine, sequencer)
  typedef struct packed {
    logic [ENG_INDEX_W-1:0] index;
    line_addr_t line_addr;
  } eng_cmd_t;

  typedef struct packed {
    logic [ENG_INDEX_W-1:0] index;
    logic [AXI_DATA_W-1:0] data;
    axi_resp_e resp;
    logic last;
    logic [BEAT_W-1:0] beat;
  } eng_r_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic last;
  } eng_w_t;

  typedef struct packed {
    logic [ENG_INDEX_W-1:0] index;
    axi_resp_e resp;
  } eng_b_t;

  // Metadata cache client interface
  // Probe, pinning probe, insert, patch and unpin are the tree engine's node operations. They
  // never allocate a miss register and always answer, with miss set when they had no effect. The
  // walk slot travels in tag[1:0], and a pinning probe carries the node's level in wdata[3:0].
  typedef enum logic [2:0] {
    META_OP_READ      = 3'd0,
    META_OP_WRITE     = 3'd1,
    META_OP_PREFETCH  = 3'd2,
    META_OP_PROBE     = 3'd3,
    META_OP_INSERT    = 3'd4,
    META_OP_PATCH     = 3'd5,
    META_OP_PIN_PROBE = 3'd6,
    META_OP_UNPIN     = 3'd7
  } meta_op_e;

  // Eviction-buffer entry states
  typedef enum logic [2:0] {
    EVICT_FREE      = 3'd0,
    EVICT_COPY      = 3'd1,
    EVICT_QUEUED    = 3'd2,
    EVICT_WRITE     = 3'd3,
    EVICT_TAKE      = 3'd4,
    EVICT_WALK_WAIT = 3'd5,
    EVICT_WALK      = 3'd6,
    EVICT_WALKED    = 3'd7
  } evict_state_e;

  // Work entering the cache's decision stage
  typedef enum logic [1:0] {
    META_KIND_REQUEST = 2'd0,
    META_KIND_REPLAY  = 2'd1,
    META_KIND_INSTALL = 2'd2
  } meta_kind_e;

  typedef enum logic [1:0] {
    META_CLASS_MAC  = 2'd0,
    META_CLASS_CTR  = 2'd1,
    META_CLASS_TREE = 2'd2
  } meta_class_e;

  typedef struct packed {
    meta_op_e op;
    meta_class_e cls;
    line_addr_t line_addr;
    logic [BEAT_W-1:0] word;
    logic [1:0] wmask;
    logic [AXI_DATA_W-1:0] wdata;
    logic [META_TAG_W-1:0] tag;
  } meta_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] rdata;
    logic [META_TAG_W-1:0] tag;
    logic err;
    logic miss;
    logic outstanding;
  } meta_rsp_t;

  // Counter manager interface
  typedef enum logic {
    CTR_OP_LOOKUP    = 1'b0,
    CTR_OP_INCREMENT = 1'b1
  } ctr_op_e;

  typedef struct packed {
    ctr_op_e op;
    chk_slot_t slot;
    line_addr_t line_addr;
  } ctr_req_t;

  typedef struct packed {
    chk_slot_t slot;
    line_ctr_t ctr;
    minor_t old_minor;
    logic overflow;
    logic err;
  } ctr_rsp_t;

  // Fault events towards control
  typedef enum logic [3:0] {
    FAULT_NONE         = 4'd0,
    FAULT_DATA_TAG     = 4'd1,
    FAULT_DATA_RESP    = 4'd2,
    FAULT_META_READ    = 4'd3,
    FAULT_META_WRITE   = 4'd4,
    FAULT_TREE_VERIFY  = 4'd5,
    FAULT_TREE_UPDATE  = 4'd6,
    FAULT_MAJOR_WRAP   = 4'd7,
    FAULT_MINOR_LIMIT  = 4'd8,
    FAULT_FAIL_INPUT   = 4'd9
  } fault_type_e;

  typedef struct packed {
    fault_type_e fault_type;
    logic [AXI_ADDR_W-1:0] addr;
    logic write;
    logic [S_ID_W-1:0] id;
    logic [TREE_LEVEL_W-1:0] level;
    logic fatal;
  } fault_t;

  // Region offset of a line, valid when the line is inside the region
  function automatic line_addr_t region_line_offset(cfg_t cfg, line_addr_t line_addr);
    line_addr_t size_mask;
    logic [REGION_LOG2_W-1:0] line_log2;
    line_log2 = cfg.region_log2 - REGION_LOG2_W'(LINE_OFFSET_W);
    size_mask = ~({LINE_ADDR_W{1'b1}} << line_log2);
    return (line_addr - cfg.region_base[AXI_ADDR_W-1:LINE_OFFSET_W]) & size_mask;
  endfunction

  // Metadata addresses of a data line
  function automatic line_addr_t mac_line_of(cfg_t cfg, line_addr_t line_addr);
    return cfg.mac_base_line + (region_line_offset(cfg, line_addr) >> 3);
  endfunction

  function automatic logic [2:0] mac_slot_of(line_addr_t line_addr);
    return line_addr[2:0];
  endfunction

  function automatic line_addr_t ctr_block_of(cfg_t cfg, line_addr_t line_addr);
    return cfg.ctr_base_line + (region_line_offset(cfg, line_addr) >> LINE_IN_PAGE_W);
  endfunction

  // Counter-block word and bit position of minor j
  function automatic logic [BEAT_W-1:0] minor_word_of(logic [LINE_IN_PAGE_W-1:0] j);
    if (j < 6'd11) return 2'd0;
    else if (j < 6'd29) return 2'd1;
    else if (j < 6'd47) return 2'd2;
    else return 2'd3;
  endfunction

  function automatic logic [6:0] minor_lsb_of(logic [LINE_IN_PAGE_W-1:0] j);
    logic [6:0] index;
    if (j < 6'd11) index = 7'(j);
    else if (j < 6'd29) index = 7'(j - 6'd11);
    else if (j < 6'd47) index = 7'(j - 6'd29);
    else index = 7'(j - 6'd47);
    return (j < 6'd11) ? 7'(7'(MAJOR_W) + 7'(index * 7'(MINOR_W))) : 7'(index * 7'(MINOR_W));
  endfunction

endpackage
