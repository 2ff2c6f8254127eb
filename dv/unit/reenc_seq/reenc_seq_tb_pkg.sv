// Re-encryption sequencer testbench classes
// verilator lint_off DECLFILENAME
// The package holds every class of the testbench, so class names never match the file name.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
// Lint does not see class members that are set and read through handles.
package reenc_seq_tb_pkg;

  import bm_pkg::*;
  import bm_check_log_pkg::*;
  import bm_crypto_pkg::*;

  localparam int unsigned LINES = LINES_PER_PAGE;
  localparam int unsigned RELEASE_LIMIT = 80000;
  localparam int unsigned IDLE_CYCLES = 16;
  localparam int unsigned KEY_READY_LIMIT = 400;
  localparam int unsigned DRAIN_WAIT = 3;

  // Region of 64 MiB and its metadata area, with addresses from the metadata address map
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h10_0000_0000;
  localparam int unsigned REGION_LOG2 = 26;
  localparam logic [AXI_ADDR_W-1:0] META_BASE = 40'h20_0000_0000;

  typedef enum {
    GROUP_MODEL,
    GROUP_CIPHERTEXT,
    GROUP_TAG,
    GROUP_COUNTER,
    GROUP_FAULT,
    GROUP_DRAIN,
    GROUP_RELEASE,
    GROUP_TRAFFIC,
    GROUP_IDLE,
    GROUP_ZEROIZE,
    GROUP_RESET,
    NUM_GROUPS
  } check_group_e;

  function automatic block_t random_block();
    return block_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int b = 0; b < BEATS_PER_LINE; b++) line[BLOCK_W*b+:BLOCK_W] = random_block();
    return line;
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Metadata addresses, byte arithmetic of the address map
  function automatic line_addr_t line_of_byte(logic [AXI_ADDR_W-1:0] addr);
    return addr[AXI_ADDR_W-1:LINE_OFFSET_W];
  endfunction

  function automatic line_addr_t mac_line_address(line_addr_t line_addr);
    logic [AXI_ADDR_W-1:0] offset;
    offset = {line_addr, 6'b0} - REGION_BASE;
    return line_of_byte(META_BASE + (offset >> 9) * 64);
  endfunction

  function automatic line_addr_t counter_block_address(page_addr_t page);
    logic [AXI_ADDR_W-1:0] offset;
    offset = {page, 12'b0} - REGION_BASE;
    return line_of_byte(META_BASE + (40'd1 << REGION_LOG2) / 8 + (offset >> 12) * 64);
  endfunction

  function automatic line_t counter_block(major_t major, minor_t minors[LINES]);
    line_t block;
    block = '0;
    block[MAJOR_W-1:0] = major;
    for (int j = 0; j < LINES; j++) begin
      if (j < 11) block[48+7*j+:7] = minors[j];
      else if (j < 29) block[128+7*(j-11)+:7] = minors[j];
      else if (j < 47) block[256+7*(j-29)+:7] = minors[j];
      else block[384+7*(j-47)+:7] = minors[j];
    end
    return block;
  endfunction

  function automatic line_t encrypt_line(aes_key_t key, line_addr_t line_addr, major_t major,
                                         minor_t minor, line_t plain);
    line_t cipher;
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      cipher[BLOCK_W*b+:BLOCK_W] = plain[BLOCK_W*b+:BLOCK_W] ^
          pad_of(key, line_addr, major, minor, BEAT_W'(b));
    end
    return cipher;
  endfunction

  // Metadata cache model: word reads and masked word writes, answered out of order
  class cache_model;
    virtual reenc_seq_if vif;
    line_t lines[line_addr_t];
    bit read_err[longint];
    int unsigned ready_percent;
    int unsigned max_delay;

    typedef struct {
      int unsigned due;
      meta_rsp_t   rsp;
    } pending_t;
    pending_t pending[$];

    int unsigned requests;
    int unsigned ctr_writes;
    int unsigned first_ctr_cycle;
    bit ctr_seen;

    function new(virtual reenc_seq_if bus);
      vif = bus;
      ready_percent = 100;
      max_delay = 4;
    endfunction

    function longint word_key(line_addr_t line_addr, logic [BEAT_W-1:0] word);
      return longint'({line_addr, word});
    endfunction

    function line_t line_at(line_addr_t line_addr);
      if (lines.exists(line_addr)) return lines[line_addr];
      return '0;
    endfunction

    function void flush();
      pending.delete();
    endfunction

    function void new_page();
      ctr_seen   = 0;
      ctr_writes = 0;
      requests   = 0;
    endfunction

    function void drive();
      int pick;
      vif.cache_req_ready = chance(ready_percent);
      vif.cache_rsp_valid = 1'b0;
      vif.cache_rsp = meta_rsp_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      pick = -1;
      foreach (pending[i]) begin
        if (pending[i].due <= vif.cycle && (pick < 0 || chance(30))) pick = i;
      end
      if (pick >= 0) begin
        vif.cache_rsp_valid = 1'b1;
        vif.cache_rsp = pending[pick].rsp;
        pending.delete(pick);
      end
    endfunction

    function void sample ();
      meta_req_t req;
      pending_t entry;
      line_t line;
      if (!(vif.cache_req_valid && vif.cache_req_ready)) return;
      req = vif.cache_req;
      requests++;
      if (req.cls == META_CLASS_CTR && !ctr_seen) begin
        ctr_seen = 1;
        first_ctr_cycle = vif.cycle;
      end
      line = line_at(req.line_addr);
      entry.due = vif.cycle + 1 + $urandom_range(max_delay);
      entry.rsp.tag = req.tag;
      entry.rsp.err = read_err.exists(word_key(req.line_addr, req.word));
      entry.rsp.rdata = '0;
      if (req.op == META_OP_READ) begin
        if (!entry.rsp.err) entry.rsp.rdata = line[AXI_DATA_W*req.word+:AXI_DATA_W];
      end else begin
        entry.rsp.err = 1'b0;
        if (req.cls == META_CLASS_CTR) ctr_writes++;
        if (req.wmask[0]) line[AXI_DATA_W*req.word+:TAG_W] = req.wdata[TAG_W-1:0];
        if (req.wmask[1]) line[AXI_DATA_W*req.word+TAG_W+:TAG_W] = req.wdata[AXI_DATA_W-1:TAG_W];
        lines[req.line_addr] = line;
      end
      pending.push_back(entry);
    endfunction
  endclass

  // Memory model of the sequencer's engine source
  class memory_model;
    virtual reenc_seq_if vif;
    line_t lines[line_addr_t];
    axi_resp_e read_err[line_addr_t];
    bit write_err[line_addr_t];
    int unsigned ready_percent;
    int unsigned valid_percent;
    int unsigned latency_min;
    int unsigned latency_max;

    typedef struct {
      logic [ENG_INDEX_W-1:0] index;
      line_addr_t line_addr;
      line_t data;
      axi_resp_e resp;
      int unsigned due;
    } read_t;

    typedef struct {
      logic [ENG_INDEX_W-1:0] index;
      line_addr_t line_addr;
      line_t data;
      int unsigned beats;
      int unsigned due;
    } write_t;

    read_t reads[$];
    bit reading;
    read_t current;
    int unsigned beat;
    write_t aws[$];
    write_t writes[$];
    int unsigned read_count[line_addr_t];
    int unsigned write_count[line_addr_t];
    int unsigned b_count;

    function new(virtual reenc_seq_if bus);
      vif = bus;
      ready_percent = 100;
      valid_percent = 100;
      latency_min = 20;
      latency_max = 60;
    endfunction

    function void flush();
      reads.delete();
      aws.delete();
      writes.delete();
      reading = 0;
    endfunction

    function void new_page();
      read_count.delete();
      write_count.delete();
      b_count = 0;
    endfunction

    function bit idle();
      return reads.size() == 0 && aws.size() == 0 && writes.size() == 0 && !reading;
    endfunction

    function void drive();
      int pick;
      vif.ar_ready = chance(ready_percent);
      vif.aw_ready = chance(ready_percent);
      vif.w_ready = aws.size() != 0 && chance(ready_percent);
      vif.r_valid = 1'b0;
      vif.r = eng_r_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      vif.b_valid = 1'b0;
      vif.b = eng_b_t'($urandom());

      // Read beats, one burst at a time and never in a cycle the MAC engine holds
      if (!reading) begin
        pick = -1;
        foreach (reads[i]) begin
          if (reads[i].due <= vif.cycle && pick < 0) pick = i;
        end
        if (pick >= 0) begin
          current = reads[pick];
          reads.delete(pick);
          reading = 1;
          beat = 0;
        end
      end
      if (reading && !vif.mac_hold && chance(valid_percent)) begin
        vif.r_valid = 1'b1;
        vif.r.index = current.index;
        vif.r.data  = current.data[BLOCK_W*beat+:BLOCK_W];
        vif.r.resp  = current.resp;
        vif.r.beat  = BEAT_W'(beat);
        vif.r.last  = (beat == BEATS_PER_LINE - 1);
        beat++;
        if (beat == BEATS_PER_LINE) reading = 0;
      end

      // Write responses in any order
      pick = -1;
      foreach (writes[i]) begin
        if (writes[i].due <= vif.cycle && (pick < 0 || chance(30))) pick = i;
      end
      if (pick >= 0 && chance(valid_percent)) begin
        vif.b_valid = 1'b1;
        vif.b.index = writes[pick].index;
        vif.b.resp  = write_err.exists(writes[pick].line_addr) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        if (!write_err.exists(writes[pick].line_addr)) begin
          lines[writes[pick].line_addr] = writes[pick].data;
        end
        b_count++;
        writes.delete(pick);
      end
    endfunction

    function void sample ();
      if (vif.ar_valid && vif.ar_ready) begin
        read_t entry;
        entry.index = vif.ar.index;
        entry.line_addr = vif.ar.line_addr;
        entry.data = lines.exists(entry.line_addr) ? lines[entry.line_addr] : random_line();
        entry.resp = read_err.exists(entry.line_addr) ? read_err[entry.line_addr] : AXI_RESP_OKAY;
        entry.due = vif.cycle + $urandom_range(latency_min, latency_max);
        reads.push_back(entry);
        if (read_count.exists(entry.line_addr)) read_count[entry.line_addr]++;
        else read_count[entry.line_addr] = 1;
      end
      if (vif.aw_valid && vif.aw_ready) begin
        write_t entry;
        entry.index = vif.aw.index;
        entry.line_addr = vif.aw.line_addr;
        entry.data = '0;
        entry.beats = 0;
        aws.push_back(entry);
        if (write_count.exists(entry.line_addr)) write_count[entry.line_addr]++;
        else write_count[entry.line_addr] = 1;
      end
      if (vif.w_valid && vif.w_ready && aws.size() != 0) begin
        aws[0].data[BLOCK_W*aws[0].beats+:BLOCK_W] = vif.w.data;
        aws[0].beats++;
        if (aws[0].beats == BEATS_PER_LINE) begin
          aws[0].due = vif.cycle + $urandom_range(latency_min, latency_max);
          writes.push_back(aws[0]);
          void'(aws.pop_front());
        end
      end
    endfunction
  endclass

  // Tracker side: overflow requests and the page-busy level
  class tracker_model;
    virtual reenc_seq_if vif;
    page_addr_t requests[$];
    int unsigned busy_cycles;
    bit busy_early;
    int unsigned block_cycle;
    int unsigned busy_end;
    bit block_seen;
    int unsigned accepted;
    int unsigned accept_cycle;
    page_addr_t accepted_pages[$];
    int unsigned release_cycle;
    int unsigned releases;
    bit prev_block;

    function new(virtual reenc_seq_if bus);
      vif = bus;
    endfunction

    function void flush();
      requests.delete();
      block_seen = 0;
      prev_block = 0;
    endfunction

    // Busy reads 0 for the first cycles of a block when busy_early is clear, to catch an early
    // sample, and then stays high for busy_cycles.
    function void drive();
      vif.ovf_valid = requests.size() != 0;
      vif.ovf_page  = requests.size() != 0 ? requests[0] : page_addr_t'($urandom());
      vif.page_busy = 1'b0;
      if (vif.block_valid && block_seen) begin
        if (vif.cycle < block_cycle + DRAIN_WAIT) vif.page_busy = busy_early && busy_cycles != 0;
        else vif.page_busy = vif.cycle < busy_end;
      end else if (!vif.block_valid) begin
        vif.page_busy = chance(50);
      end
    endfunction

    function void sample ();
      if (vif.ovf_valid && vif.ovf_ready) begin
        accepted_pages.push_back(requests.pop_front());
        accepted++;
        accept_cycle = vif.cycle;
      end
      if (!vif.block_valid && prev_block) begin
        release_cycle = vif.cycle;
        releases++;
        block_seen = 0;
      end
      prev_block = vif.block_valid;
    endfunction

    // Called in the first cycle the block is seen high, before the drive of that cycle
    function void on_block(int unsigned cycle);
      block_seen = 1;
      block_cycle = cycle;
      busy_end = cycle + DRAIN_WAIT + busy_cycles;
    endfunction
  endclass

  typedef enum {
    LINE_FRESH,
    LINE_GOOD,
    LINE_BAD_DATA,
    LINE_BAD_TAG,
    LINE_READ_ERR,
    LINE_WRITE_ERR,
    LINE_TAG_READ_ERR
  } line_kind_e;

  typedef struct packed {
    fault_type_e fault_type;
    logic [AXI_ADDR_W-1:0] addr;
    logic fatal;
  } fault_entry_t;

  // One page to re-encrypt, its starting contents and what must come out
  class page_case;
    string name;
    page_addr_t page;
    major_t major;
    minor_t minors[LINES];
    line_kind_e kinds[LINES];
    line_t plain[LINES];
    line_t cipher_in[LINES];
    tag_t tag_in[LINES];
    bit ctr_err;
    int unsigned busy_cycles;
    bit busy_early;

    function new(string case_name, int unsigned page_index);
      name = case_name;
      page = page_addr_t'(REGION_BASE >> PAGE_OFFSET_W) + page_addr_t'(page_index);
      major = '0;
      ctr_err = 0;
      busy_cycles = 0;
      busy_early = 0;
      foreach (kinds[j]) begin
        kinds[j]  = LINE_GOOD;
        minors[j] = minor_t'($urandom_range(1, 127));
        plain[j]  = random_line();
      end
    endfunction

    function line_addr_t line_addr(int j);
      return {page, LINE_IN_PAGE_W'(j)};
    endfunction

    function bit written_after(int j);
      return ctr_err == 0 && major != '1 && kinds[j] inside {LINE_FRESH, LINE_GOOD, LINE_WRITE_ERR};
    endfunction

    function bit read_expected(int j);
      return ctr_err == 0 && major != '1 && kinds[j] != LINE_FRESH;
    endfunction
  endclass

  class reenc_env;
    virtual reenc_seq_if vif;
    check_log log;
    cache_model cache;
    memory_model memory;
    tracker_model tracker;
    aes_key_t enc_key;
    aes_key_t mac_key;
    fault_entry_t faults[$];
    bit prev_block;
    bit models_on;
    int unsigned zeroize_cycle;
    bit after_zeroize;
    int unsigned late_requests;
    bit all_slots_seen;
    int unsigned check_ready_percent = 100;

    function new(virtual reenc_seq_if bus);
      vif = bus;
      log = new(NUM_GROUPS);
      log.names[GROUP_MODEL] = "model self test";
      log.names[GROUP_CIPHERTEXT] = "line contents";
      log.names[GROUP_TAG] = "stored tags";
      log.names[GROUP_COUNTER] = "counter block";
      log.names[GROUP_FAULT] = "faults";
      log.names[GROUP_DRAIN] = "wait for page users";
      log.names[GROUP_RELEASE] = "page block and release";
      log.names[GROUP_TRAFFIC] = "line traffic";
      log.names[GROUP_IDLE] = "idle clock";
      log.names[GROUP_ZEROIZE] = "zeroize";
      log.names[GROUP_RESET] = "reset";
      cache = new(bus);
      memory = new(bus);
      tracker = new(bus);
    endfunction

    function cfg_t make_cfg();
      cfg_t cfg;
      cfg = '0;
      cfg.protect = 1'b1;
      cfg.region_base = REGION_BASE;
      cfg.region_log2 = REGION_LOG2_W'(REGION_LOG2);
      cfg.meta_base = META_BASE;
      cfg.mac_base_line = line_of_byte(META_BASE);
      cfg.ctr_base_line = line_of_byte(META_BASE + (40'd1 << REGION_LOG2) / 8);
      return cfg;
    endfunction

    task cycle_loop();
      forever begin
        @(posedge vif.clk);
        #1;
        if (vif.rst_n && models_on) begin
          if (vif.block_valid && !prev_block) tracker.on_block(vif.cycle);
          cache.drive();
          memory.drive();
          tracker.drive();
          vif.open_ready = chance(check_ready_percent);
          vif.tag_ready  = chance(check_ready_percent);
        end
        @(negedge vif.clk);
        if (vif.rst_n && models_on) begin
          // A fault handed over in the zeroize cycle is reported in the cycle after it
          if (after_zeroize && (vif.ar_valid || vif.aw_valid || vif.cache_req_valid
              || vif.block_valid || (vif.fault_valid && vif.cycle != zeroize_cycle))) begin
            late_requests++;
          end
          cache.sample();
          memory.sample();
          tracker.sample();
          if (vif.fault_valid) begin
            faults.push_back('{vif.fault.fault_type, vif.fault.addr, vif.fault.fatal});
          end
          prev_block = vif.block_valid;
          if (vif.slot_active == '1) all_slots_seen = 1;
        end
      end
    endtask

    task quiet_inputs();
      vif.zeroize = 1'b0;
      vif.engine_zeroize = 1'b0;
      vif.key_load = 1'b0;
      vif.ovf_valid = 1'b0;
      vif.ovf_page = '0;
      vif.page_busy = 1'b0;
      vif.cache_req_ready = 1'b0;
      vif.cache_rsp_valid = 1'b0;
      vif.cache_rsp = '0;
      vif.ar_ready = 1'b0;
      vif.r_valid = 1'b0;
      vif.r = '0;
      vif.aw_ready = 1'b0;
      vif.w_ready = 1'b0;
      vif.b_valid = 1'b0;
      vif.b = '0;
      vif.open_ready = 1'b0;
      vif.tag_ready = 1'b0;
    endtask

    task reset();
      models_on = 0;
      quiet_inputs();
      vif.cfg = make_cfg();
      vif.enc_key = '0;
      vif.mac_key = '0;
      vif.rst_n = 1'b0;
      repeat (4) @(posedge vif.clk);
      #1;
      log.check(GROUP_RESET,
                !vif.ovf_ready && !vif.block_valid && !vif.busy
                && !vif.cache_req_valid && !vif.ar_valid && !vif.aw_valid && !vif.w_valid
                && !vif.fault_valid,
                "outputs active during reset");
      vif.rst_n = 1'b1;
      #1;
      log.check(GROUP_RESET, !vif.ovf_ready, "overflow ready in the first cycle after reset");
      cache.flush();
      memory.flush();
      tracker.flush();
      prev_block = 0;
      models_on  = 1;
      @(posedge vif.clk);
    endtask

    task load_keys();
      int unsigned waited;
      enc_key = random_block();
      mac_key = random_block();
      @(posedge vif.clk);
      #2;
      vif.enc_key  = enc_key;
      vif.mac_key  = mac_key;
      vif.key_load = 1'b1;
      @(posedge vif.clk);
      #2;
      vif.key_load = 1'b0;
      waited = 0;
      while (!(vif.pad_key_ready && vif.mac_key_ready) && waited < KEY_READY_LIMIT) begin
        @(posedge vif.clk);
        waited++;
      end
      log.check(GROUP_MODEL, waited < KEY_READY_LIMIT, "engine keys never became ready");
    endtask

    // Starting contents of a page in the cache and memory models
    function void install(page_case pc);
      line_addr_t ctr_line;
      line_t ctr;
      int unsigned flip;
      ctr_line = counter_block_address(pc.page);
      foreach (pc.kinds[j]) begin
        line_addr_t line_addr;
        line_addr_t mac_line;
        line_t mac;
        line_addr = pc.line_addr(j);
        mac_line = mac_line_address(line_addr);
        mac = cache.line_at(mac_line);
        memory.read_err.delete(line_addr);
        memory.write_err.delete(line_addr);
        cache.read_err.delete(cache.word_key(mac_line, BEAT_W'(j[2:1])));
        if (pc.kinds[j] == LINE_FRESH) begin
          pc.minors[j] = '0;
          pc.plain[j] = '0;
          pc.cipher_in[j] = random_line();
          pc.tag_in[j] = tag_t'({$urandom(), $urandom()});
        end else begin
          pc.cipher_in[j] = encrypt_line(enc_key, line_addr, pc.major, pc.minors[j], pc.plain[j]);
          pc.tag_in[j] = data_tag_of(mac_key, line_addr, pc.major, pc.minors[j], pc.cipher_in[j]);
          if (pc.kinds[j] == LINE_BAD_DATA) begin
            flip = $urandom_range(LINE_W - 1);
            pc.cipher_in[j][flip] = !pc.cipher_in[j][flip];
          end else if (pc.kinds[j] == LINE_BAD_TAG) begin
            flip = $urandom_range(TAG_W - 1);
            pc.tag_in[j][flip] = !pc.tag_in[j][flip];
          end
        end
        memory.lines[line_addr] = pc.cipher_in[j];
        mac[TAG_W*j[2:0]+:TAG_W] = pc.tag_in[j];
        cache.lines[mac_line] = mac;
      end

      // Errors after the contents, because two lines share a MAC-line word
      foreach (pc.kinds[j]) begin
        line_addr_t line_addr;
        line_addr = pc.line_addr(j);
        case (pc.kinds[j])
          LINE_READ_ERR:
          memory.read_err[line_addr] = chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
          LINE_WRITE_ERR: memory.write_err[line_addr] = 1;
          LINE_TAG_READ_ERR:
          cache.read_err[cache.word_key(mac_line_address(line_addr), BEAT_W'(j[2:1]))] = 1;
          default: ;
        endcase
      end

      ctr = counter_block(pc.major, pc.minors);
      cache.lines[ctr_line] = ctr;
      for (int w = 0; w < BEATS_PER_LINE; w++)
      cache.read_err.delete(cache.word_key(ctr_line, BEAT_W'(w)));
      if (pc.ctr_err) cache.read_err[cache.word_key(ctr_line, BEAT_W'($urandom_range(3)))] = 1;
    endfunction

    // Waits for the block of the page to rise and fall, and checks the waiting rule
    task run_page(page_case pc, bit expect_done = 1);
      int unsigned start;
      int unsigned first_free;
      cache.new_page();
      memory.new_page();
      faults.delete();
      tracker.busy_cycles = pc.busy_cycles;
      tracker.busy_early = pc.busy_early;
      tracker.releases = 0;
      tracker.requests.push_back(pc.page);
      start = vif.cycle;
      while (tracker.releases == 0 && vif.cycle < start + RELEASE_LIMIT) @(posedge vif.clk);
      log.check(GROUP_RELEASE, tracker.releases == 1, $sformatf(
                "%s: page not released within %0d cycles", pc.name, RELEASE_LIMIT));
      $display("%s: page released after %0d cycles", pc.name, tracker.release_cycle - start);
      log.check(GROUP_RELEASE,
                tracker.accepted_pages.size() != 0 && tracker.accepted_pages[$] == pc.page,
                $sformatf("%s: wrong page accepted", pc.name));

      // The counter block may be read only after the busy level was seen low from the third cycle
      first_free = tracker.block_cycle + DRAIN_WAIT + pc.busy_cycles;
      log.check(GROUP_DRAIN, cache.ctr_seen && cache.first_ctr_cycle > first_free, $sformatf(
                "%s: counter block read in cycle %0d, page users gone from cycle %0d",
                pc.name,
                cache.first_ctr_cycle,
                first_free
                ));
    endtask

    task wait_idle();
      int unsigned waited;
      waited = 0;
      while ((vif.busy || !memory.idle() || cache.pending.size() != 0) && waited < 2000) begin
        @(posedge vif.clk);
        waited++;
      end
      repeat (IDLE_CYCLES) @(posedge vif.clk);
      #2;
      log.check(GROUP_IDLE, !vif.busy && !vif.clock_enable,
                "sequencer clock still enabled when idle");
    endtask

    function void check_page(page_case pc);
      major_t new_major;
      line_t ctr;
      line_t expect_ctr;
      fault_entry_t expected[$];
      bit page_fail;

      page_fail = pc.ctr_err || pc.major == '1;
      new_major = pc.major + 1'b1;

      foreach (pc.kinds[j]) begin
        line_addr_t line_addr;
        line_t expect_line;
        tag_t expect_tag;
        line_t got_line;
        tag_t got_tag;
        line_addr   = pc.line_addr(j);
        expect_line = pc.cipher_in[j];
        expect_tag  = pc.tag_in[j];
        if (!page_fail && pc.kinds[j] inside {LINE_FRESH, LINE_GOOD, LINE_WRITE_ERR}) begin
          line_t fresh_cipher;
          fresh_cipher = encrypt_line(enc_key, line_addr, new_major, '0, pc.plain[j]);
          expect_tag   = data_tag_of(mac_key, line_addr, new_major, '0, fresh_cipher);
          if (pc.kinds[j] != LINE_WRITE_ERR) expect_line = fresh_cipher;
        end
        got_line = memory.lines[line_addr];
        got_tag  = cache.line_at(mac_line_address(line_addr)) [TAG_W*j[2:0]+:TAG_W];
        log.check(GROUP_CIPHERTEXT, got_line == expect_line, $sformatf(
                  "%s: line %0d (%s) holds the wrong ciphertext", pc.name, j, pc.kinds[j].name()));
        log.check(GROUP_TAG, got_tag == expect_tag, $sformatf(
                  "%s: line %0d (%s) has tag %h, expected %h",
                  pc.name,
                  j,
                  pc.kinds[j].name(),
                  got_tag,
                  expect_tag
                  ));

        log.check(GROUP_TRAFFIC, (memory.read_count.exists(line_addr
                  ) ? memory.read_count[line_addr] : 0) == (pc.read_expected(j) ? 1 : 0), $sformatf(
                  "%s: line %0d (%s) read a wrong number of times", pc.name, j, pc.kinds[j].name()
                  ));
        log.check(
            GROUP_TRAFFIC, (memory.write_count.exists(line_addr
            ) ? memory.write_count[line_addr] : 0) == (pc.written_after(j) ? 1 : 0), $sformatf(
            "%s: line %0d (%s) written a wrong number of times", pc.name, j, pc.kinds[j].name()));

        if (!page_fail) begin
          case (pc.kinds[j])
            LINE_BAD_DATA, LINE_BAD_TAG:
            expected.push_back('{FAULT_DATA_TAG, {line_addr, 6'b0}, 1'b0});
            LINE_READ_ERR, LINE_WRITE_ERR:
            expected.push_back('{FAULT_DATA_RESP, {line_addr, 6'b0}, 1'b0});
            LINE_TAG_READ_ERR: expected.push_back('{FAULT_META_READ, {line_addr, 6'b0}, 1'b0});
            default: ;
          endcase
        end
      end

      // Counter block
      ctr = cache.line_at(counter_block_address(pc.page));
      if (page_fail) begin
        expect_ctr = counter_block(pc.major, pc.minors);
      end else begin
        minor_t zeros[LINES];
        foreach (zeros[j]) zeros[j] = '0;
        expect_ctr = counter_block(new_major, zeros);
      end
      log.check(GROUP_COUNTER, ctr == expect_ctr, $sformatf(
                "%s: counter block %h, expected %h", pc.name, ctr, expect_ctr));
      log.check(GROUP_COUNTER, cache.ctr_writes == (page_fail ? 0 : BEATS_PER_LINE), $sformatf(
                "%s: %0d counter-block word writes", pc.name, cache.ctr_writes));

      if (pc.ctr_err) begin
        expected.push_back('{FAULT_META_READ, {counter_block_address(pc.page), 6'b0}, 1'b0});
      end else if (pc.major == '1) begin
        expected.push_back('{FAULT_MAJOR_WRAP, {pc.page, 12'b0}, 1'b1});
      end

      // Faults as a multiset
      log.check(GROUP_FAULT, faults.size() == expected.size(), $sformatf(
                "%s: %0d faults, expected %0d", pc.name, faults.size(), expected.size()));
      foreach (expected[e]) begin
        int found;
        found = -1;
        foreach (faults[f]) begin
          if (found < 0 && faults[f] == expected[e]) found = f;
        end
        log.check(
            GROUP_FAULT, found >= 0, $sformatf(
            "%s: missing fault type %0d at %h", pc.name, expected[e].fault_type, expected[e].addr));
        if (found >= 0) faults.delete(found);
      end
    endfunction

    // Cases
    function page_case mixed_case(string name, int unsigned page_index, int unsigned fresh_percent);
      page_case pc;
      pc = new(name, page_index);
      foreach (pc.kinds[j]) if (chance(fresh_percent)) pc.kinds[j] = LINE_FRESH;
      return pc;
    endfunction

    task do_page(page_case pc);
      install(pc);
      run_page(pc);
      wait_idle();
      check_page(pc);
    endtask

    task test_mixed();
      page_case pc;
      pc = mixed_case("mixed", 3, 40);
      pc.kinds[0] = LINE_FRESH;
      pc.kinds[63] = LINE_GOOD;
      do_page(pc);
    endtask

    // Last page of the region, so the metadata addresses reach the top of their tables
    task test_major_nonzero();
      page_case pc;
      pc = new("major", (1 << (REGION_LOG2 - PAGE_OFFSET_W)) - 1);
      pc.major = major_t'({$urandom(), $urandom()});
      foreach (pc.minors[j]) if (chance(25)) pc.minors[j] = '0;
      do_page(pc);
    endtask

    task test_errors();
      page_case pc;
      pc = mixed_case("errors", 40, 20);
      pc.kinds[1] = LINE_BAD_DATA;
      pc.kinds[2] = LINE_BAD_TAG;
      pc.kinds[9] = LINE_READ_ERR;
      pc.kinds[10] = LINE_READ_ERR;
      pc.kinds[20] = LINE_WRITE_ERR;
      pc.kinds[34] = LINE_TAG_READ_ERR;
      pc.kinds[35] = LINE_TAG_READ_ERR;
      pc.kinds[50] = LINE_BAD_DATA;
      pc.kinds[51] = LINE_WRITE_ERR;
      do_page(pc);
    endtask

    task test_counter_error();
      page_case pc;
      pc = mixed_case("counter_error", 41, 30);
      pc.ctr_err = 1;
      do_page(pc);
    endtask

    task test_major_wrap();
      page_case pc;
      pc = new("major_wrap", 42);
      pc.major = '1;
      do_page(pc);
    endtask

    task test_busy();
      page_case pc;
      pc = mixed_case("busy", 43, 30);
      pc.busy_cycles = 300;
      pc.busy_early = 0;
      do_page(pc);
      pc = mixed_case("busy_early", 44, 30);
      pc.busy_cycles = 25;
      pc.busy_early = 1;
      do_page(pc);
    endtask

    task test_backpressure();
      page_case pc;
      cache.ready_percent = 30;
      cache.max_delay = 12;
      memory.ready_percent = 30;
      memory.valid_percent = 50;
      check_ready_percent = 40;
      pc = mixed_case("backpressure", 45, 25);
      pc.kinds[5] = LINE_BAD_DATA;
      pc.kinds[6] = LINE_WRITE_ERR;
      do_page(pc);
      cache.ready_percent = 100;
      cache.max_delay = 4;
      memory.ready_percent = 100;
      memory.valid_percent = 100;
      check_ready_percent = 100;
    endtask

    // Random mixes of every line kind under random backpressure
    task test_random();
      page_case pc;
      for (int n = 0; n < 2; n++) begin
        cache.ready_percent = $urandom_range(20, 100);
        cache.max_delay = $urandom_range(1, 16);
        memory.ready_percent = $urandom_range(20, 100);
        memory.valid_percent = $urandom_range(30, 100);
        check_ready_percent = $urandom_range(30, 100);
        pc = new($sformatf("random_%0d", n), $urandom_range(60, 16000));
        pc.major = chance(50) ? '0 : major_t'({$urandom(), $urandom()});
        pc.busy_cycles = $urandom_range(40);
        pc.busy_early = chance(50);
        foreach (pc.kinds[j]) begin
          int unsigned pick;
          pick = $urandom_range(99);
          if (pick < 8) pc.kinds[j] = line_kind_e'($urandom_range(LINE_BAD_DATA, LINE_WRITE_ERR));
          else if (pick < 40 && pc.major == '0) pc.kinds[j] = LINE_FRESH;
          else if (pick < 50) pc.minors[j] = '0;
          if (pc.major == '0 && pc.kinds[j] != LINE_FRESH && pc.minors[j] == '0) begin
            pc.minors[j] = 7'd1;
          end
        end
        do_page(pc);
      end
      cache.ready_percent = 100;
      cache.max_delay = 4;
      memory.ready_percent = 100;
      memory.valid_percent = 100;
      check_ready_percent = 100;
    endtask

    // A second overflow waits until the first page is released
    task test_second_overflow();
      page_case first;
      page_case second;
      int unsigned start;
      first  = mixed_case("first_of_two", 46, 30);
      second = mixed_case("second_of_two", 47, 30);
      install(first);
      install(second);
      cache.new_page();
      memory.new_page();
      faults.delete();
      tracker.busy_cycles = 0;
      tracker.busy_early = 0;
      tracker.releases = 0;
      tracker.requests.push_back(first.page);
      tracker.requests.push_back(second.page);
      start = vif.cycle;
      while (tracker.releases == 0 && vif.cycle < start + RELEASE_LIMIT) begin
        @(negedge vif.clk);
        if (vif.block_valid) begin
          log.check(GROUP_RELEASE, !vif.ovf_ready,
                    "second overflow could be accepted while blocked");
        end
      end
      log.check(GROUP_RELEASE,
                tracker.releases == 1 && (tracker.requests.size() == 1
                || tracker.accept_cycle >= tracker.release_cycle),
                "second overflow taken before the first page was released");
      check_page_partial(first);
      log.check(GROUP_COUNTER, cache.ctr_writes == BEATS_PER_LINE, $sformatf(
                "%s: %0d counter-block word writes", first.name, cache.ctr_writes));
      cache.ctr_writes = 0;
      while (tracker.releases < 2 && vif.cycle < start + 2 * RELEASE_LIMIT) @(posedge vif.clk);
      log.check(GROUP_RELEASE, tracker.releases == 2, "second page not released");
      log.check(GROUP_RELEASE, tracker.accepted_pages[$] == second.page, "wrong second page");
      wait_idle();
      check_page(second);
    endtask

    // Contents of the first of two pages, before the second finishes
    function void check_page_partial(page_case pc);
      foreach (pc.kinds[j]) begin
        line_t fresh_cipher;
        line_addr_t line_addr;
        line_addr = pc.line_addr(j);
        fresh_cipher = encrypt_line(enc_key, line_addr, pc.major + 1'b1, '0, pc.plain[j]);
        log.check(GROUP_CIPHERTEXT, memory.lines[line_addr] == fresh_cipher, $sformatf(
                  "%s: line %0d holds the wrong ciphertext", pc.name, j));
      end
    endfunction

    // Installs a page and asks for it with no tracker users to wait for
    task start_quiet_page(page_case pc);
      install(pc);
      cache.new_page();
      memory.new_page();
      tracker.busy_cycles = 0;
      tracker.busy_early = 0;
      tracker.releases = 0;
      tracker.requests.push_back(pc.page);
    endtask

    // Zeroize in mid-page, then a full page on fresh keys
    task test_zeroize();
      page_case pc;
      int unsigned start;
      pc = mixed_case("zeroized", 48, 20);
      start_quiet_page(pc);
      start = vif.cycle;
      // Zeroize inside a W burst, which must still complete
      while (memory.b_count < 10 && vif.cycle < start + RELEASE_LIMIT) @(posedge vif.clk);
      #2;
      while (!(vif.w_valid && !vif.w.last) && vif.cycle < start + RELEASE_LIMIT) begin
        @(posedge vif.clk);
        #2;
      end
      log.check(GROUP_ZEROIZE, vif.w_valid, "no W burst to zeroize in");
      vif.zeroize = 1'b1;
      vif.engine_zeroize = 1'b1;
      @(posedge vif.clk);
      #2;
      vif.zeroize = 1'b0;
      vif.engine_zeroize = 1'b0;
      log.check(GROUP_ZEROIZE, !vif.block_valid, "page still blocked after zeroize");
      zeroize_cycle = vif.cycle;
      after_zeroize = 1;
      late_requests = 0;
      repeat (8) @(posedge vif.clk);
      #2;
      log.check(GROUP_ZEROIZE, !vif.busy, "sequencer busy after zeroize");
      while (!memory.idle()) @(posedge vif.clk);
      after_zeroize = 0;
      log.check(GROUP_ZEROIZE, late_requests == 0, $sformatf(
                "%0d requests after zeroize", late_requests));
      load_keys();
      pc = mixed_case("after_zeroize", 49, 30);
      do_page(pc);
    endtask

    // Zeroize in a cycle in which an AW is on offer. An AW that the memory port takes in that
    // cycle still gets its four W beats and its B, and one that it leaves is withdrawn.
    task test_zeroize_at_aw(bit taken);
      page_case pc;
      int unsigned start;
      int unsigned writes_before;
      int unsigned writes_after;
      line_addr_t line;
      pc = mixed_case(taken ? "zeroized_aw_taken" : "zeroized_aw_left", taken ? 52 : 53, 20);
      start_quiet_page(pc);
      start = vif.cycle;
      while (memory.b_count < 4 && vif.cycle < start + RELEASE_LIMIT) @(posedge vif.clk);
      #2;
      while (!vif.aw_valid && vif.cycle < start + RELEASE_LIMIT) begin
        @(posedge vif.clk);
        #2;
      end
      log.check(GROUP_ZEROIZE, vif.aw_valid, "no AW to zeroize at");
      line = vif.aw.line_addr;
      writes_before = memory.write_count.exists(line) ? memory.write_count[line] : 0;
      vif.aw_ready = taken;
      vif.zeroize = 1'b1;
      vif.engine_zeroize = 1'b1;
      @(posedge vif.clk);
      #2;
      vif.zeroize = 1'b0;
      vif.engine_zeroize = 1'b0;
      zeroize_cycle = vif.cycle;
      after_zeroize = 1;
      late_requests = 0;
      writes_after = memory.write_count.exists(line) ? memory.write_count[line] : 0;
      log.check(GROUP_ZEROIZE, writes_after == writes_before + int'(taken),
                "AW not taken as offered in the zeroize cycle");
      while (!memory.idle() && vif.cycle < zeroize_cycle + 2000) @(posedge vif.clk);
      log.check(GROUP_ZEROIZE, memory.idle(),
                "write of the zeroize cycle left without its W beats or B");
      repeat (8) @(posedge vif.clk);
      #2;
      log.check(GROUP_ZEROIZE, !vif.busy, "sequencer busy after the zeroized write");
      after_zeroize = 0;
      log.check(GROUP_ZEROIZE, late_requests == 0, $sformatf(
                "%0d requests after zeroize", late_requests));
      load_keys();
      pc = mixed_case(taken ? "after_aw_taken" : "after_aw_left", taken ? 54 : 55, 30);
      do_page(pc);
    endtask

    // Reset in mid-page, then a full page
    task test_reset();
      page_case pc;
      int unsigned start;
      pc = mixed_case("reset", 50, 20);
      start_quiet_page(pc);
      start = vif.cycle;
      while (memory.b_count < 20 && vif.cycle < start + RELEASE_LIMIT) @(posedge vif.clk);
      repeat ($urandom_range(5)) @(posedge vif.clk);
      reset();
      load_keys();
      pc = mixed_case("after_reset", 51, 30);
      do_page(pc);
    endtask

    task run();
      vif.rst_n = 1'b0;
      reset();
      log.check(GROUP_MODEL, model_self_test() == 0, "libcrypto model failed its self test");
      fork
        cycle_loop();
      join_none
      load_keys();

      test_mixed();
      test_major_nonzero();
      test_errors();
      test_counter_error();
      test_major_wrap();
      test_busy();
      test_backpressure();
      test_random();
      test_second_overflow();
      test_zeroize();
      test_zeroize_at_aw(1'b1);
      test_zeroize_at_aw(1'b0);
      test_reset();

      log.check(GROUP_TRAFFIC, all_slots_seen, "never more than three line slots at work at once");
      log.report();
    endtask
  endclass

endpackage
