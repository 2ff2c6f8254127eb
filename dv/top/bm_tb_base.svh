// Shared testbench types, AXI address arithmetic and transaction records

typedef bit [33:0] line_t;
typedef bit [511:0] line_data_t;

typedef enum int {
  MODE_BYPASS,
  MODE_PROTECTED,
  MODE_FAIL
} tb_mode_e;

typedef enum int {
  REQ_PASS,
  REQ_PROT,
  REQ_ERROR,
  REQ_FAILED
} req_class_e;

// How the fail state judges a protected read in flight at the first fail cycle
typedef enum int {
  READ_FAIL_NONE,
  READ_FAIL_KEEP,
  READ_FAIL_EITHER,
  READ_FAIL_READY,
  READ_FAIL_BEHIND,
  READ_FAIL_LATER
} read_fail_e;

typedef enum int {
  SHAPE_FULL,
  SHAPE_BEATS,
  SHAPE_NARROW,
  SHAPE_WRAP,
  SHAPE_FIXED,
  SHAPE_ILLEGAL
} shape_e;

localparam bit [1:0] RESP_OKAY = 2'd0;
localparam bit [1:0] RESP_SLVERR = 2'd2;
localparam bit [1:0] RESP_DECERR = 2'd3;
localparam bit [1:0] BURST_FIXED = 2'd0;
localparam bit [1:0] BURST_INCR = 2'd1;
localparam bit [1:0] BURST_WRAP = 2'd2;

// Register offsets
localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_CTRL = 12'h004;
localparam bit [11:0] REG_STATUS = 12'h008;
localparam bit [11:0] REG_EVENTS = 12'h00C;
localparam bit [11:0] REG_IRQ_ENABLE = 12'h010;
localparam bit [11:0] REG_REFUSE_REASON = 12'h014;
localparam bit [11:0] REG_REGION_BASE_LO = 12'h020;
localparam bit [11:0] REG_REGION_BASE_HI = 12'h024;
localparam bit [11:0] REG_REGION_SIZE = 12'h028;
localparam bit [11:0] REG_META_BASE_LO = 12'h030;
localparam bit [11:0] REG_META_BASE_HI = 12'h034;
localparam bit [11:0] REG_FAULT_ADDR_LO = 12'h040;
localparam bit [11:0] REG_FAULT_ADDR_HI = 12'h044;
localparam bit [11:0] REG_FAULT_INFO = 12'h048;
localparam bit [31:0] ID_VALUE = 32'h424D_0100;

function automatic line_t line_of(bit [39:0] addr);
  return addr[39:6];
endfunction

// Address of beat n of a burst (AXI4 rules)
function automatic bit [39:0] beat_addr(bit [39:0] addr, bit [2:0] size, bit [7:0] len,
                                        bit [1:0] burst, int beat);
  bit [39:0] bytes, aligned, wrap_bytes, lower, next;
  bytes   = 40'd1 << size;
  aligned = addr & ~(bytes - 1);
  if (burst == BURST_FIXED || beat == 0) return addr;
  next = aligned + 40'(beat) * bytes;
  if (burst == BURST_WRAP) begin
    wrap_bytes = bytes * (40'(len) + 1);
    lower = addr & ~(wrap_bytes - 1);
    if (next >= lower + wrap_bytes) next -= wrap_bytes;
  end
  return next;
endfunction

// Byte lanes carried by a beat at this address
function automatic bit [15:0] lane_mask(bit [39:0] addr, bit [2:0] size);
  int unsigned bytes, first, last;
  bit [15:0] mask;
  bytes = 1 << size;
  first = 32'(addr[3:0]);
  last  = (32'(addr[3:0]) & ~(bytes - 1)) + bytes - 1;
  mask  = '0;
  for (int k = first; k <= last; k++) mask[k] = 1'b1;
  return mask;
endfunction

// Burst rule of the upstream port: INCR and WRAP inside one line, FIXED of one beat
function automatic bit burst_in_line(bit [39:0] addr, bit [2:0] size, bit [7:0] len,
                                     bit [1:0] burst);
  bit [39:0] last;
  if (size > 3'd4 || burst == 2'd3) return 1'b0;
  if (burst == BURST_FIXED) return len == 8'd0;
  if (burst == BURST_WRAP) return ((40'(len) + 1) << size) <= 40'd64;
  last = (addr & ~((40'd1 << size) - 1)) + ((40'(len) + 1) << size) - 1;
  return line_of(addr) == line_of(last);
endfunction

// One upstream request, built by the tests and handed to the master
class bm_tb_txn;
  bit write;
  bit [5:0] id;
  bit [39:0] addr;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  bit lock;
  bit [3:0] cache;
  bit [2:0] prot;
  bit [3:0] qos;
  bit [127:0] wdata[$];
  bit [15:0] wstrb[$];
  bit pair;
  int unsigned gap;
  int unsigned w_delay;
  bit aw_done;
  longint aw_cycle;
  bit ar_done;
  longint ar_cycle;

  function new(bit is_write = 0, bit [5:0] request_id = 0, bit [39:0] start = 0,
               bit [7:0] beats_minus_one = 3, bit [2:0] beat_size = 4,
               bit [1:0] burst_type = BURST_INCR);
    write = is_write;
    id = request_id;
    addr = start;
    len = beats_minus_one;
    size = beat_size;
    burst = burst_type;
    cache = 4'b0011;
  endfunction

  // Random payload with strobes limited to the lanes each beat carries
  function void fill(int unsigned strobe_percent = 100);
    wdata.delete();
    wstrb.delete();
    for (int b = 0; b <= len; b++) begin
      bit [127:0] d;
      bit [15:0] lanes, s;
      for (int w = 0; w < 4; w++) d[32*w+:32] = $urandom();
      lanes = lane_mask(beat_addr(addr, size, len, burst, b), size);
      s = lanes;
      if (strobe_percent < 100)
        for (int k = 0; k < 16; k++) if ($urandom_range(99) >= strobe_percent) s[k] = 1'b0;
      wdata.push_back(d);
      wstrb.push_back(s);
    end
  endfunction

  function string describe();
    return $sformatf(
        "%s id=%0d addr=%h len=%0d size=%0d burst=%0d",
        write ? "WR" : "RD",
        id,
        addr,
        len,
        size,
        burst
    );
  endfunction
endclass

// Constrained-random burst shape; lengths and offsets are placed in post_randomize
class bm_tb_shape;
  rand shape_e kind;
  rand bit [2:0] size;
  rand bit [4:0] beats;
  int unsigned weight_full = 40;
  int unsigned weight_beats = 15;
  int unsigned weight_narrow = 20;
  int unsigned weight_wrap = 15;
  int unsigned weight_fixed = 5;
  int unsigned weight_illegal = 0;
  bit [7:0] len;
  bit [1:0] burst;
  bit [5:0] offset;

  constraint c_kind {
    kind dist {
      SHAPE_FULL := weight_full,
      SHAPE_BEATS := weight_beats,
      SHAPE_NARROW := weight_narrow,
      SHAPE_WRAP := weight_wrap,
      SHAPE_FIXED := weight_fixed,
      SHAPE_ILLEGAL := weight_illegal
    };
  }
  constraint c_size {
    size <= 3'd4;
    (kind == SHAPE_FULL || kind == SHAPE_BEATS) -> size == 3'd4;
    kind == SHAPE_NARROW -> size < 3'd4;
  }
  constraint c_beats {
    beats inside {[1 : 16]};
    kind == SHAPE_FULL -> beats == 4;
    kind == SHAPE_BEATS -> beats inside {[1 : 3]};
    kind == SHAPE_FIXED -> beats == 1;
    kind == SHAPE_WRAP -> beats inside {2, 4, 8, 16};
    kind == SHAPE_WRAP && size == 3'd4 -> beats inside {2, 4};
    kind == SHAPE_WRAP && size == 3'd3 -> beats inside {2, 4, 8};
    kind == SHAPE_NARROW && size == 3'd3 -> beats <= 8;
    kind == SHAPE_NARROW && size == 3'd2 -> beats <= 16;
  }

  function void weights(int unsigned full, int unsigned short_incr, int unsigned narrow,
                        int unsigned wrap, int unsigned fixed, int unsigned illegal);
    weight_full = full;
    weight_beats = short_incr;
    weight_narrow = narrow;
    weight_wrap = wrap;
    weight_fixed = fixed;
    weight_illegal = illegal;
  endfunction

  function void post_randomize();
    int unsigned bytes, span;
    bytes = 1 << size;
    len   = 8'(beats - 1);
    case (kind)
      SHAPE_FULL: begin
        burst  = BURST_INCR;
        offset = 0;
      end
      SHAPE_FIXED: begin
        burst = BURST_FIXED;
        len = 0;
        offset = 6'($urandom_range(63));
      end
      SHAPE_WRAP: begin
        burst  = BURST_WRAP;
        offset = 6'($urandom_range(63) & ~(bytes - 1));
      end
      SHAPE_ILLEGAL: make_illegal();
      default: begin
        // INCR that ends inside the line, sometimes starting unaligned
        burst = BURST_INCR;
        span  = beats * bytes;
        if (span > 64) begin
          beats = 5'(64 / bytes);
          len   = 8'(beats - 1);
          span  = 64;
        end
        offset = 6'($urandom_range(64 - span) & ~(bytes - 1));
        if (size > 0 && beats > 1 && $urandom_range(3) == 0)
          offset = offset + 6'($urandom_range(bytes - 1));
      end
    endcase
  endfunction

  // Legal AXI bursts that break the line rule
  function void make_illegal();
    case ($urandom_range(
        2
    ))
      0: begin
        burst = BURST_FIXED;
        len = 8'($urandom_range(1, 3));
        size = 3'd4;
        offset = 0;
      end
      1: begin
        burst = BURST_WRAP;
        size = 3'd4;
        len = ($urandom_range(1) != 0) ? 8'd7 : 8'd15;
        offset = 6'($urandom_range(3) * 16);
      end
      default: begin
        burst = BURST_INCR;
        size = 3'($urandom_range(4));
        len = 8'($urandom_range(1, 7));
        offset = 6'(64 - (1 << size));
      end
    endcase
  endfunction

  // Apply to a line; illegal INCR stays inside its 4 KiB page
  function void apply(bm_tb_txn t, line_t line);
    t.addr = {line, 6'b0} + 40'(offset);
    if (kind == SHAPE_ILLEGAL && burst == BURST_INCR && line[5:0] == 6'h3f) t.addr -= 40'd64;
    t.len   = len;
    t.size  = size;
    t.burst = burst;
  endfunction
endclass

typedef class bm_tb_req;

// Line content after one write, in upstream acceptance order
class bm_tb_version;
  bm_tb_version prev;
  bm_tb_req writer;
  line_data_t content;
  bit final_state;
  bit bad;
  longint bad_from = -1;
  bit failed;
endclass

// Scoreboard record of one accepted upstream request
class bm_tb_req;
  bit write;
  bit [5:0] id;
  bit [39:0] addr;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  bit lock;
  bit [3:0] cache;
  bit [2:0] prot;
  bit [3:0] qos;
  bit [127:0] wdata[$];
  bit [15:0] wstrb[$];
  bit data_done;
  longint data_cycle;
  longint seq;
  longint accept_cycle;
  longint done_cycle;
  req_class_e cls;
  line_t line;
  bit full_line;
  bit full_strobe;
  int beats_seen;
  bm_tb_version ver;
  line_data_t snapshot[line_t];
  bit relaxed;
  bit error_ok;
  bit must_error;
  bit may_error;
  bit [1:0] resp;
  bit [1:0] inject_resp;
  bit dn_matched;
  bit dn_written;
  bit dn_b_seen;
  longint dn_offer;
  longint dn_last;
  bit dn_error;
  bit merge_error;
  bit overflow;
  longint first_offer = -1;
  longint offer_transfers;
  read_fail_e fail_verdict;
  bit [1:0] first_resp;

  function string describe();
    return $sformatf(
        "%s id=%0d addr=%h len=%0d size=%0d burst=%0d class=%s accepted@%0d",
        write ? "WR" : "RD",
        id,
        addr,
        len,
        size,
        burst,
        cls.name(),
        accept_cycle
    );
  endfunction
endclass

// Region and metadata geometry
class bm_tb_cfg;
  bit [39:0] region_base = 40'h00_8000_0000;
  int unsigned region_log2 = 26;
  bit [39:0] meta_base = 40'h00_9000_0000;

  function longint unsigned region_bytes();
    return 64'd1 << region_log2;
  endfunction

  // MAC lines, counter blocks and the tree levels below the root
  function int unsigned depth();
    return (region_log2 - 12 + 2) / 3;
  endfunction

  function longint unsigned meta_bytes();
    longint unsigned bytes = region_bytes() / 8 + region_bytes() / 64;
    for (int k = 1; k < depth(); k++) bytes += (region_bytes() >> (12 + 3 * k)) * 64;
    return bytes;
  endfunction

  function bit in_region(bit [39:0] addr);
    return addr >= region_base && addr < region_base + 40'(region_bytes());
  endfunction

  function bit in_meta(bit [39:0] addr);
    return addr >= meta_base && addr < meta_base + 40'(meta_bytes());
  endfunction

  function line_t region_line(int unsigned index);
    return line_of(region_base) + 34'(index);
  endfunction

  function longint unsigned offset_lines(line_t line);
    return 64'(line - line_of(region_base)) & ((64'd1 << (region_log2 - 6)) - 1);
  endfunction

  function line_t mac_line(line_t line);
    return line_of(meta_base) + 34'(offset_lines(line) >> 3);
  endfunction

  function line_t ctr_line(line_t line);
    return line_of(meta_base + 40'(region_bytes() / 8)) + 34'(offset_lines(line) >> 6);
  endfunction

  function bit is_mac_line(line_t line);
    return line >= line_of(meta_base) && line < line_of(meta_base) + 34'(region_bytes() / 512);
  endfunction

  function bit is_ctr_line(line_t line);
    line_t first = line_of(meta_base + 40'(region_bytes() / 8));
    return line >= first && line < first + 34'(region_bytes() / 4096);
  endfunction

  // Node n of tree level k, levels 1 to depth() - 1
  function line_t tree_line(int level, longint unsigned node);
    bit [39:0] first = meta_base + 40'(region_bytes() / 8 + region_bytes() / 64);
    for (int k = 1; k < level; k++) first += 40'((region_bytes() >> (12 + 3 * k)) * 64);
    return line_of(first) + 34'(node);
  endfunction

  function longint unsigned page_of(line_t line);
    return offset_lines(line) >> 6;
  endfunction

  function longint unsigned pages();
    return region_bytes() >> 12;
  endfunction

  // Region placement for a size; 64 MiB keeps the default addresses
  function void set_size(int unsigned log2);
    region_log2 = log2;
    if (log2 == 26) return;
    region_base = log2 >= 31 ? 40'd1 << log2 : 40'h00_8000_0000;
    meta_base   = region_base + 40'(region_bytes());
  endfunction

  function line_t page_line(longint unsigned page, int unsigned j = 0);
    return line_of(region_base) + 34'(page * 64 + 64'(j));
  endfunction

  // Line of the tree path of a page, level 0 being its counter block
  function line_t path_line(int level, longint unsigned page);
    if (level == 0) return line_of(meta_base + 40'(region_bytes() / 8)) + 34'(page);
    return tree_line(level, page >> (3 * level));
  endfunction

  function longint unsigned level_nodes(int level);
    return region_bytes() >> (12 + 3 * level);
  endfunction

  // Tree level and node index of a metadata line: 0 for a counter block, -1 for a MAC line,
  // -2 outside the metadata
  function int level_of(line_t line, output longint unsigned node);
    node = 0;
    if (is_mac_line(line)) return -1;
    if (is_ctr_line(line)) begin
      node = 64'(line - path_line(0, 0));
      return 0;
    end
    for (int level = 1; level < depth(); level++)
    if (line >= tree_line(level, 0) && line < tree_line(level, level_nodes(level))) begin
      node = 64'(line - tree_line(level, 0));
      return level;
    end
    return -2;
  endfunction

  // Child c of node n on level k, a counter block when k is 1
  function line_t child_line(int level, longint unsigned node, int child);
    if (level == 1) return path_line(0, 8 * node + 64'(child));
    return tree_line(level - 1, 8 * node + 64'(child));
  endfunction

  // Data line of slot j of a MAC line, or line j of a counter block's page
  function line_t data_line_of_mac(line_t mac, int j);
    return line_of(region_base) + 34'((mac - line_of(meta_base)) * 8 + 34'(j));
  endfunction

  function line_t data_line_of_ctr(line_t ctr, int j);
    return line_of(region_base) +
        34'((ctr - line_of(meta_base + 40'(region_bytes() / 8))) * 64 + 34'(j));
  endfunction
endclass
