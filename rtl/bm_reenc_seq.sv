// Page re-encryption sequencer. On a minor overflow it blocks the page, waits until the tracker
// has no user of it left, reads the page's counter block and re-encrypts the 64 lines under
// (major + 1, minor 0) in four line slots of its own. A line is read, checked under its old counter
// and written back as old ciphertext ^ old pad ^ new pad with a new tag, and a line never written
// becomes encrypted zeros. The new counter block goes out last, and then the page is released.
module bm_reenc_seq
  import bm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic ctrl_zeroize_i,

    output logic   seq_ctrl_busy_o,
    output logic   seq_ctrl_fault_valid_o,
    output fault_t seq_ctrl_fault_o,

    // tracker
    input  logic       trk_seq_ovf_valid_i,
    input  page_addr_t trk_seq_ovf_page_i,
    output logic       seq_trk_ovf_ready_o,
    input  logic       trk_seq_page_busy_i,
    output logic       seq_trk_block_valid_o,
    output page_addr_t seq_trk_block_page_o,

    // metadata cache client
    output logic      seq_cache_req_valid_o,
    output meta_req_t seq_cache_req_o,
    input  logic      cache_seq_req_ready_i,
    input  logic      cache_seq_rsp_valid_i,
    input  meta_rsp_t cache_seq_rsp_i,

    // pad engine
    output logic     seq_pad_valid_o,
    output pad_req_t seq_pad_req_o,
    input  logic     pad_seq_ready_i,
    input  logic     pad_seq_valid_i,
    input  pad_rsp_t pad_seq_rsp_i,

    // MAC checks
    output logic         seq_mac_open_valid_o,
    output chk_slot_t    seq_mac_open_slot_o,
    input  logic         mac_seq_open_ready_i,
    output logic         seq_mac_mask_valid_o,
    output mac_chk_req_t seq_mac_mask_o,
    input  logic         mac_seq_mask_ready_i,
    output logic         seq_mac_tag_valid_o,
    output chk_slot_t    seq_mac_tag_slot_o,
    output tag_t         seq_mac_tag_o,
    input  logic         mac_seq_tag_ready_i,
    input  logic         mac_seq_result_valid_i,
    input  chk_slot_t    mac_seq_result_slot_i,
    input  logic         mac_seq_result_match_i,

    // MAC tag generation
    output logic          seq_mac_gen_valid_o,
    output mac_gen_beat_t seq_mac_gen_beat_o,
    input  logic          mac_seq_gen_ready_i,
    input  logic          mac_seq_gen_valid_i,
    input  mac_gen_rsp_t  mac_seq_gen_rsp_i,

    // memory port engine source
    output logic     seq_mem_ar_valid_o,
    output eng_cmd_t seq_mem_ar_o,
    input  logic     mem_seq_ar_ready_i,
    input  logic     mem_seq_r_valid_i,
    input  eng_r_t   mem_seq_r_i,
    output logic     seq_mem_aw_valid_o,
    output eng_cmd_t seq_mem_aw_o,
    input  logic     mem_seq_aw_ready_i,
    output logic     seq_mem_w_valid_o,
    output eng_w_t   seq_mem_w_o,
    input  logic     mem_seq_w_ready_i,
    input  logic     mem_seq_b_valid_i,
    input  eng_b_t   mem_seq_b_i
);

  localparam int unsigned SLOTS = NUM_REENC_SLOTS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_LINE - 1);

  // Cache tags: counter-block words use 0 to 3, line slots 16 to 19
  localparam int unsigned CACHE_TAG_SLOT_BIT = 4;

  typedef enum logic [1:0] {
    WRITE_IDLE = 2'd0,
    WRITE_AW   = 2'd1,
    WRITE_DATA = 2'd2
  } write_state_e;

  // Request picks over the line slots
  typedef enum logic [2:0] {
    PICK_OPEN  = 3'd0,
    PICK_AR    = 3'd1,
    PICK_MASK  = 3'd2,
    PICK_TAG   = 3'd3,
    PICK_PAD   = 3'd4,
    PICK_CACHE = 3'd5,
    PICK_GEN   = 3'd6,
    PICK_AW    = 3'd7
  } pick_e;

  localparam int unsigned NUM_PICKS = 8;

  function automatic logic in_reenc_range(chk_slot_t slot);
    return slot >= CHK_SLOT_W'(CHK_SLOT_REENC_BASE)
        && slot < CHK_SLOT_W'(CHK_SLOT_REENC_BASE + SLOTS);
  endfunction

  function automatic chk_slot_t check_slot(logic [SLOT_W-1:0] index);
    return CHK_SLOT_W'(CHK_SLOT_REENC_BASE) + CHK_SLOT_W'(index);
  endfunction

  logic clock_enable;
  logic clk_gated;

  // Slot signals
  logic [SLOTS-1:0] slot_active;
  logic [SLOTS-1:0][LINE_IN_PAGE_W-1:0] slot_line;
  minor_t [SLOTS-1:0] slot_minor;
  logic [SLOTS-1:0] slot_load;
  logic [SLOTS-1:0] open_want;
  logic [SLOTS-1:0] ar_want;
  logic [SLOTS-1:0] mask_want;
  logic [SLOTS-1:0] cache_want;
  logic [SLOTS-1:0] cache_write;
  logic [SLOTS-1:0] tag_want;
  tag_t [SLOTS-1:0] slot_tag;
  logic [SLOTS-1:0] pad_want;
  logic [SLOTS-1:0] pad_old;
  logic [SLOTS-1:0][BEAT_W-1:0] pad_block;
  logic [SLOTS-1:0] gen_want;
  logic [SLOTS-1:0] aw_want;
  logic [SLOTS-1:0] fault_want;
  fault_type_e [SLOTS-1:0] slot_fault_type;
  block_t [SLOTS-1:0][BEATS_PER_LINE-1:0] slot_buffer;

  function automatic line_addr_t line_addr_of(page_addr_t page, logic [LINE_IN_PAGE_W-1:0] line);
    return {page, line};
  endfunction

  // Page control
  logic ovf_accept;
  logic live;
  page_addr_t page;
  major_t major;
  major_t new_major;
  line_addr_t ctr_line;
  line_addr_t mac_line;
  logic alloc_valid;
  logic [SLOT_W-1:0] alloc_slot;
  logic [LINE_IN_PAGE_W-1:0] alloc_line;
  minor_t alloc_minor;
  logic page_cache_want;
  meta_req_t page_cache_req;
  logic page_cache_take;
  logic ctr_rsp_valid;
  logic [BEAT_W-1:0] ctr_rsp_word;
  logic page_fault_want;
  fault_type_e page_fault_type;
  logic page_busy;
  write_state_e write_state_q;

  assign ctr_rsp_valid = cache_seq_rsp_valid_i && !cache_seq_rsp_i.tag[CACHE_TAG_SLOT_BIT];
  assign ctr_rsp_word  = cache_seq_rsp_i.tag[BEAT_W-1:0];

  bm_reenc_seq_page #(
      .SLOTS(SLOTS)
  ) u_page (
      .clk_i                (clk_gated),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_i),
      .ctrl_zeroize_i       (ctrl_zeroize_i),
      .trk_seq_ovf_valid_i  (trk_seq_ovf_valid_i),
      .trk_seq_ovf_page_i   (trk_seq_ovf_page_i),
      .seq_trk_ovf_ready_o  (seq_trk_ovf_ready_o),
      .trk_seq_page_busy_i  (trk_seq_page_busy_i),
      .seq_trk_block_valid_o(seq_trk_block_valid_o),
      .seq_trk_block_page_o (seq_trk_block_page_o),
      .slot_active_i        (slot_active),
      .write_idle_i         (write_state_q == WRITE_IDLE),
      .write_data_i         (write_state_q == WRITE_DATA),
      .alloc_valid_o        (alloc_valid),
      .alloc_slot_o         (alloc_slot),
      .alloc_line_o         (alloc_line),
      .alloc_minor_o        (alloc_minor),
      .ovf_accept_o         (ovf_accept),
      .live_o               (live),
      .page_o               (page),
      .major_o              (major),
      .new_major_o          (new_major),
      .ctr_line_o           (ctr_line),
      .mac_line_o           (mac_line),
      .cache_want_o         (page_cache_want),
      .cache_req_o          (page_cache_req),
      .cache_take_i         (page_cache_take),
      .ctr_rsp_valid_i      (ctr_rsp_valid),
      .ctr_rsp_word_i       (ctr_rsp_word),
      .ctr_rsp_rdata_i      (cache_seq_rsp_i.rdata),
      .ctr_rsp_err_i        (cache_seq_rsp_i.err),
      .fault_want_o         (page_fault_want),
      .fault_type_o         (page_fault_type),
      .busy_o               (page_busy)
  );

  // Slot request picks
  logic open_valid;
  logic [SLOT_W-1:0] open_index;
  logic ar_valid;
  logic [SLOT_W-1:0] ar_index;
  logic mask_valid;
  logic [SLOT_W-1:0] mask_index;
  logic tag_valid;
  logic [SLOT_W-1:0] tag_index;
  logic pad_valid;
  logic [SLOT_W-1:0] pad_index;
  logic cache_pick_valid;
  logic [SLOT_W-1:0] cache_index;
  logic gen_pick_valid;
  logic [SLOT_W-1:0] gen_pick_index;
  logic aw_pick_valid;
  logic [SLOT_W-1:0] aw_pick_index;

  logic open_take;
  logic ar_take;
  logic mask_take;
  logic tag_take;
  logic pad_take;
  logic cache_slot_take;
  logic gen_lock;
  logic aw_lock;
  logic [SLOTS-1:0] gen_locked;
  logic [SLOTS-1:0] aw_locked;



  logic [NUM_PICKS-1:0][SLOTS-1:0] pick_want;
  logic [NUM_PICKS-1:0] pick_take;
  logic [NUM_PICKS-1:0] pick_valid;
  logic [NUM_PICKS-1:0][SLOT_W-1:0] pick_index;

  assign pick_want[PICK_OPEN] = open_want;
  assign pick_want[PICK_AR] = ar_want;
  assign pick_want[PICK_MASK] = mask_want;
  assign pick_want[PICK_TAG] = tag_want;
  assign pick_want[PICK_PAD] = pad_want;
  assign pick_want[PICK_CACHE] = cache_want;
  assign pick_want[PICK_GEN] = gen_want & ~gen_locked;
  assign pick_want[PICK_AW] = aw_want & ~aw_locked;

  assign pick_take[PICK_OPEN] = open_take;
  assign pick_take[PICK_AR] = ar_take;
  assign pick_take[PICK_MASK] = mask_take;
  assign pick_take[PICK_TAG] = tag_take;
  assign pick_take[PICK_PAD] = pad_take;
  assign pick_take[PICK_CACHE] = cache_slot_take;
  assign pick_take[PICK_GEN] = gen_lock;
  assign pick_take[PICK_AW] = aw_lock;

  for (genvar k = 0; k < NUM_PICKS; k++) begin : g_pick
    bm_reenc_seq_pick #(
        .NUM_REQS(SLOTS)
    ) u_pick (
        .clk_i  (clk_gated),
        .rst_ni (rst_ni),
        .clear_i(ctrl_zeroize_i),
        .want_i (pick_want[k]),
        .take_i (pick_take[k]),
        .valid_o(pick_valid[k]),
        .index_o(pick_index[k])
    );
  end

  assign open_valid = pick_valid[PICK_OPEN];
  assign open_index = pick_index[PICK_OPEN];
  assign ar_valid = pick_valid[PICK_AR];
  assign ar_index = pick_index[PICK_AR];
  assign mask_valid = pick_valid[PICK_MASK];
  assign mask_index = pick_index[PICK_MASK];
  assign tag_valid = pick_valid[PICK_TAG];
  assign tag_index = pick_index[PICK_TAG];
  assign pad_valid = pick_valid[PICK_PAD];
  assign pad_index = pick_index[PICK_PAD];
  assign cache_pick_valid = pick_valid[PICK_CACHE];
  assign cache_index = pick_index[PICK_CACHE];
  assign gen_pick_valid = pick_valid[PICK_GEN];
  assign gen_pick_index = pick_index[PICK_GEN];
  assign aw_pick_valid = pick_valid[PICK_AW];
  assign aw_pick_index = pick_index[PICK_AW];

  // MAC check requests
  assign seq_mac_open_valid_o = open_valid;
  assign seq_mac_open_slot_o = check_slot(open_index);
  assign open_take = open_valid && mac_seq_open_ready_i;

  assign seq_mac_mask_valid_o = mask_valid;
  assign seq_mac_mask_o = '{
          slot: check_slot(mask_index),
          line_addr: line_addr_of(page, slot_line[mask_index]),
          major: major,
          minor: slot_minor[mask_index]
      };
  assign mask_take = mask_valid && mac_seq_mask_ready_i;

  assign seq_mac_tag_valid_o = tag_valid;
  assign seq_mac_tag_slot_o = check_slot(tag_index);
  assign seq_mac_tag_o = slot_tag[tag_index];
  assign tag_take = tag_valid && mac_seq_tag_ready_i;

  // Pad requests, old pads first
  assign seq_pad_valid_o = pad_valid;
  assign seq_pad_req_o = '{
          line_addr: line_addr_of(page, slot_line[pad_index]),
          major: pad_old[pad_index] ? major : new_major,
          minor: pad_old[pad_index] ? slot_minor[pad_index] : '0,
          block: pad_block[pad_index],
          dest: '{
              slot: check_slot(pad_index),
              beat: pad_block[pad_index],
              old_ctr: pad_old[pad_index]
          }
      };
  assign pad_take = pad_valid && pad_seq_ready_i;

  // Downstream reads
  assign seq_mem_ar_valid_o = ar_valid;
  assign seq_mem_ar_o = '{
          index: ENG_INDEX_W'(ar_index),
          line_addr: line_addr_of(page, slot_line[ar_index])
      };
  assign ar_take = ar_valid && mem_seq_ar_ready_i;

  // Cache requests, through one output register
  logic cache_valid_q;
  meta_req_t cache_req_q;
  logic cache_free;
  logic cache_load;
  meta_req_t slot_cache_req;
  line_addr_t slot_mac_line;
  logic [LINE_IN_PAGE_W-1:0] cache_line;

  assign cache_free = !cache_valid_q || cache_seq_req_ready_i;
  assign cache_load = cache_free && (page_cache_want || cache_pick_valid) && !ctrl_zeroize_i;
  assign page_cache_take = cache_load && page_cache_want;
  assign cache_slot_take = cache_load && !page_cache_want;

  assign cache_line = slot_line[cache_index];
  assign slot_mac_line = mac_line + line_addr_t'(cache_line[LINE_IN_PAGE_W-1:3]);

  always_comb begin
    slot_cache_req = '0;
    slot_cache_req.cls = META_CLASS_MAC;
    slot_cache_req.line_addr = slot_mac_line;
    slot_cache_req.word = cache_line[2:1];
    slot_cache_req.tag = META_TAG_W'(1 << CACHE_TAG_SLOT_BIT) | META_TAG_W'(cache_index);
    if (cache_write[cache_index]) begin
      slot_cache_req.op = META_OP_WRITE;
      slot_cache_req.wmask = cache_line[0] ? 2'b10 : 2'b01;
      slot_cache_req.wdata = {slot_tag[cache_index], slot_tag[cache_index]};
    end else begin
      slot_cache_req.op = META_OP_READ;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_valid_q <= 1'b0;
    end else if (ctrl_zeroize_i || cache_free) begin
      cache_valid_q <= cache_load;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (cache_load) begin
      cache_req_q <= page_cache_want ? page_cache_req : slot_cache_req;
    end
  end

  assign seq_cache_req_valid_o = cache_valid_q;
  assign seq_cache_req_o = cache_req_q;

  // Tag generation, one line at a time
  logic gen_busy_q;
  logic [SLOT_W-1:0] gen_slot_q;
  logic [BEAT_W-1:0] gen_beat_q;
  logic gen_take;
  logic gen_last;

  assign gen_lock = !gen_busy_q && gen_pick_valid && !ctrl_zeroize_i;
  assign gen_take = gen_busy_q && mac_seq_gen_ready_i;
  assign gen_last = gen_take && gen_beat_q == LAST_BEAT;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_busy_q <= 1'b0;
      gen_beat_q <= '0;
    end else if (ctrl_zeroize_i) begin
      gen_busy_q <= 1'b0;
      gen_beat_q <= '0;
    end else if (gen_lock || gen_take) begin
      gen_busy_q <= gen_lock || !gen_last;
      gen_beat_q <= gen_lock ? '0 : gen_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (!ctrl_zeroize_i && gen_lock) begin
      gen_slot_q <= gen_pick_index;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_gen_locked
    assign gen_locked[s] = gen_busy_q && gen_slot_q == SLOT_W'(s);
  end

  assign seq_mac_gen_valid_o = gen_busy_q;
  assign seq_mac_gen_beat_o = '{
          data: slot_buffer[gen_slot_q][gen_beat_q],
          beat: gen_beat_q,
          kind: MAC_KIND_DATA,
          line_addr: line_addr_of(page, slot_line[gen_slot_q]),
          major: new_major,
          minor: '0,
          level: '0,
          dest: check_slot(gen_slot_q)
      };

  // Downstream writes. The AW stays on offer in a zeroize cycle and is taken whenever the memory
  // port is ready, and a zeroize withdraws only an AW that was not taken. A W burst whose AW has
  // been taken always completes, even across a zeroize, because the memory port would otherwise
  // wait for its beats forever.
  logic [SLOT_W-1:0] write_slot_q;
  logic [BEAT_W-1:0] write_beat_q;
  logic aw_take;
  logic aw_drop;
  logic w_take;
  logic w_last;

  assign aw_lock = (write_state_q == WRITE_IDLE) && aw_pick_valid && !ctrl_zeroize_i;
  assign aw_take = (write_state_q == WRITE_AW) && mem_seq_aw_ready_i;
  assign aw_drop = (write_state_q == WRITE_AW) && !mem_seq_aw_ready_i && ctrl_zeroize_i;
  assign w_take  = (write_state_q == WRITE_DATA) && mem_seq_w_ready_i;
  assign w_last  = w_take && write_beat_q == LAST_BEAT;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      write_state_q <= WRITE_IDLE;
    end else if (aw_lock || aw_take || aw_drop || w_last) begin
      case (write_state_q)
        WRITE_IDLE: write_state_q <= WRITE_AW;
        WRITE_AW: write_state_q <= aw_take ? WRITE_DATA : WRITE_IDLE;
        default: write_state_q <= WRITE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      write_beat_q <= '0;
    end else if (aw_lock || w_take) begin
      write_beat_q <= aw_lock ? '0 : write_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (aw_lock) begin
      write_slot_q <= aw_pick_index;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_aw_locked
    assign aw_locked[s] = write_state_q == WRITE_AW && write_slot_q == SLOT_W'(s);
  end

  assign seq_mem_aw_valid_o = (write_state_q == WRITE_AW);
  assign seq_mem_aw_o = '{
          index: ENG_INDEX_W'(write_slot_q),
          line_addr: line_addr_of(page, slot_line[write_slot_q])
      };
  assign seq_mem_w_valid_o = (write_state_q == WRITE_DATA);
  assign seq_mem_w_o = '{
          data: slot_buffer[write_slot_q][write_beat_q],
          last: write_beat_q == LAST_BEAT
      };

  // Faults, one a cycle. Page faults only arise while no slot is active. A fault that a slot or
  // the page hands over in a zeroize cycle is still reported, because its take has ended it there.
  logic fault_valid_q;
  fault_t fault_q;
  logic [SLOTS-1:0] fault_take;
  logic slot_fault_any;
  logic [SLOT_W-1:0] fault_slot;

  assign slot_fault_any = |fault_want;

  always_comb begin
    fault_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (fault_want[s]) fault_slot = SLOT_W'(s);
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_fault_take
    assign fault_take[s] = !page_fault_want && slot_fault_any && fault_slot == SLOT_W'(s);
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
    end else if (page_fault_want || slot_fault_any || fault_valid_q) begin
      fault_valid_q <= page_fault_want || slot_fault_any;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (page_fault_want || slot_fault_any) begin
      fault_q.write <= 1'b0;
      fault_q.id    <= '0;
      fault_q.level <= '0;
      if (page_fault_want) begin
        fault_q.fault_type <= page_fault_type;
        fault_q.addr <= (page_fault_type == FAULT_MAJOR_WRAP) ? {page, PAGE_OFFSET_W'(0)}
            : {ctr_line, LINE_OFFSET_W'(0)};
        fault_q.fatal <= (page_fault_type != FAULT_META_READ);
      end else begin
        fault_q.fault_type <= slot_fault_type[fault_slot];
        fault_q.addr <= {line_addr_of(page, slot_line[fault_slot]), LINE_OFFSET_W'(0)};
        fault_q.fatal <= 1'b0;
      end
    end
  end

  assign seq_ctrl_fault_valid_o = fault_valid_q;
  assign seq_ctrl_fault_o = fault_q;

  // Line slots
  logic r_slot_valid;
  logic pad_rsp_valid;
  logic result_valid;
  logic gen_rsp_valid;
  logic slot_cache_rsp_valid;
  logic [SLOT_W-1:0] r_slot;
  logic [SLOT_W-1:0] pad_rsp_slot;
  logic [SLOT_W-1:0] result_slot;
  logic [SLOT_W-1:0] gen_rsp_slot;
  logic [SLOT_W-1:0] b_slot;
  logic [SLOT_W-1:0] cache_rsp_slot;

  // Slot indices never exceed SLOTS, and the beat count marks the last beat
  logic unused_engine_bits;
  assign unused_engine_bits = mem_seq_r_i.last ^ (^mem_seq_r_i.index[ENG_INDEX_W-1:SLOT_W])
      ^ (^mem_seq_b_i.index[ENG_INDEX_W-1:SLOT_W]) ^ cache_seq_rsp_i.miss
      ^ cache_seq_rsp_i.outstanding;

  assign r_slot = mem_seq_r_i.index[SLOT_W-1:0];
  assign r_slot_valid = mem_seq_r_valid_i;
  assign pad_rsp_valid = pad_seq_valid_i && in_reenc_range(pad_seq_rsp_i.dest.slot);
  assign pad_rsp_slot = pad_seq_rsp_i.dest.slot[SLOT_W-1:0];
  assign result_valid = mac_seq_result_valid_i && in_reenc_range(mac_seq_result_slot_i);
  assign result_slot = mac_seq_result_slot_i[SLOT_W-1:0];
  assign gen_rsp_valid = mac_seq_gen_valid_i && in_reenc_range(mac_seq_gen_rsp_i.dest);
  assign gen_rsp_slot = mac_seq_gen_rsp_i.dest[SLOT_W-1:0];
  assign b_slot = mem_seq_b_i.index[SLOT_W-1:0];
  assign slot_cache_rsp_valid = cache_seq_rsp_valid_i && cache_seq_rsp_i.tag[CACHE_TAG_SLOT_BIT];
  assign cache_rsp_slot = cache_seq_rsp_i.tag[SLOT_W-1:0];

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic here_active;

    assign here_active = slot_active[s] && !ctrl_zeroize_i;

    bm_reenc_seq_slot u_slot (
        .clk_i            (clk_gated),
        .rst_ni           (rst_ni),
        .clear_i          (ctrl_zeroize_i),
        .alloc_i          (alloc_valid && alloc_slot == SLOT_W'(s)),
        .alloc_line_i     (alloc_line),
        .alloc_minor_i    (alloc_minor),
        .alloc_fresh_i    (major == '0 && alloc_minor == '0),
        .active_o         (slot_active[s]),
        .line_o           (slot_line[s]),
        .minor_o          (slot_minor[s]),
        .open_want_o      (open_want[s]),
        .open_take_i      (open_take && open_index == SLOT_W'(s)),
        .ar_want_o        (ar_want[s]),
        .ar_take_i        (ar_take && ar_index == SLOT_W'(s)),
        .mask_want_o      (mask_want[s]),
        .mask_take_i      (mask_take && mask_index == SLOT_W'(s)),
        .cache_want_o     (cache_want[s]),
        .cache_write_o    (cache_write[s]),
        .cache_take_i     (cache_slot_take && cache_index == SLOT_W'(s)),
        .tag_want_o       (tag_want[s]),
        .tag_take_i       (tag_take && tag_index == SLOT_W'(s)),
        .tag_o            (slot_tag[s]),
        .pad_want_o       (pad_want[s]),
        .pad_old_o        (pad_old[s]),
        .pad_block_o      (pad_block[s]),
        .pad_take_i       (pad_take && pad_index == SLOT_W'(s)),
        .gen_want_o       (gen_want[s]),
        .gen_sent_i       (gen_last && gen_slot_q == SLOT_W'(s)),
        .aw_want_o        (aw_want[s]),
        .aw_take_i        (aw_take && write_slot_q == SLOT_W'(s)),
        .fault_want_o     (fault_want[s]),
        .fault_type_o     (slot_fault_type[s]),
        .fault_take_i     (fault_take[s]),
        .cache_rsp_valid_i(here_active && slot_cache_rsp_valid && cache_rsp_slot == SLOT_W'(s)),
        .cache_rsp_rdata_i(cache_seq_rsp_i.rdata),
        .cache_rsp_err_i  (cache_seq_rsp_i.err),
        .pad_valid_i      (here_active && pad_rsp_valid && pad_rsp_slot == SLOT_W'(s)),
        .pad_beat_i       (pad_seq_rsp_i.dest.beat),
        .pad_i            (pad_seq_rsp_i.pad),
        .r_valid_i        (here_active && r_slot_valid && r_slot == SLOT_W'(s)),
        .r_beat_i         (mem_seq_r_i.beat),
        .r_data_i         (mem_seq_r_i.data),
        .r_resp_i         (mem_seq_r_i.resp),
        .result_valid_i   (here_active && result_valid && result_slot == SLOT_W'(s)),
        .result_match_i   (mac_seq_result_match_i),
        .gen_valid_i      (here_active && gen_rsp_valid && gen_rsp_slot == SLOT_W'(s)),
        .gen_tag_i        (mac_seq_gen_rsp_i.tag),
        .b_valid_i        (here_active && mem_seq_b_valid_i && b_slot == SLOT_W'(s)),
        .b_resp_i         (mem_seq_b_i.resp),
        .buffer_o         (slot_buffer[s]),
        .load_o           (slot_load[s])
    );
  end

  // Busy and unit clock gate
  assign seq_ctrl_busy_o = page_busy || (|slot_active)
      || fault_valid_q || cache_valid_q || gen_busy_q || (write_state_q != WRITE_IDLE);

  assign clock_enable = seq_ctrl_busy_o || ovf_accept || ctrl_zeroize_i || (|slot_load) || !live;

  bm_clock_gate u_clock_gate (
      .clk_i        (clk_i),
      .enable_i     (clock_enable),
      .test_enable_i(1'b0),
      .clk_o        (clk_gated)
  );

endmodule
