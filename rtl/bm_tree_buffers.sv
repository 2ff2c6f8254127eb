// Node buffers of the tree engine. Each buffer holds one line of a walk: it is read from memory
// (or streamed in from the eviction buffer), the parent entry of the walk's child is picked out
// as the beats arrive, and the full line is hashed on the generation port as soon as it is in.
// One line reader serves the hashes, the verified fills, the node inserts into the cache and the
// writes of rebuilt nodes, and can present a line as all zero and put the buffer's own entry in
// place of the one it was read with. Node writes borrow one of eight write IDs until their B.
module bm_tree_buffers
  import bm_pkg::*;
  import bm_tree_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic abort_i,

    // Buffer setup and release
    input  logic                                             define_valid_i,
    input  node_index_t                                      define_index_i,
    input  line_addr_t                                       define_line_i,
    input  logic        [ ENTRY_POS_W-1:0]                   define_entry_pos_i,
    input  logic                                             define_read_i,
    output logic                                             define_ready_o,
    input  logic        [  WALK_SLOTS-1:0]                   release_i,
    // New entries of rebuilt levels
    input  logic        [  WALK_SLOTS-1:0]                   entry_write_i,
    input  logic        [  WALK_SLOTS-1:0][WALK_LEVEL_W-1:0] entry_write_level_i,
    input  tree_entry_t [  WALK_SLOTS-1:0]                   entry_write_value_i,
    // Line streamed in from the eviction buffer
    input  logic                                             stream_define_i,
    input  line_addr_t                                       stream_line_i,
    input  logic                                             line_valid_i,
    input  node_index_t                                      line_index_i,
    input  logic        [  AXI_DATA_W-1:0]                   line_data_i,
    // Buffer status
    output logic        [NODE_BUFFERS-1:0]                   arrived_o,
    output logic        [NODE_BUFFERS-1:0]                   err_o,
    output logic        [NODE_BUFFERS-1:0]                   tag_valid_o,
    output tag_t        [NODE_BUFFERS-1:0]                   tag_o,
    output tree_entry_t [NODE_BUFFERS-1:0]                   entry_o,
    output line_addr_t  [NODE_BUFFERS-1:0]                   line_o,
    // Line jobs
    input  logic                                             job_valid_i,
    input  line_job_t                                        job_i,
    output logic                                             job_ready_o,
    output logic                                             write_room_o,
    output logic                                             job_done_o,
    output logic        [ WALK_SLOT_W-1:0]                   job_done_slot_o,
    // Insert beats towards the cache
    output logic                                             insert_valid_o,
    output node_index_t                                      insert_index_o,
    output line_addr_t                                       insert_line_o,
    output logic        [      BEAT_W-1:0]                   insert_word_o,
    output logic        [  AXI_DATA_W-1:0]                   insert_data_o,
    input  logic                                             insert_ready_i,
    output logic                                             insert_active_o,
    output logic                                             insert_update_o,
    output logic                                             insert_push_o,
    // Write responses
    output logic                                             b_valid_o,
    output node_index_t                                      b_index_o,
    output logic                                             b_err_o,

    // Verified fills into the cache
    output logic   tree_cache_fill_valid_o,
    output eng_r_t tree_cache_fill_o,
    input  logic   cache_tree_fill_ready_i,

    // Generation port
    output logic          tree_mac_gen_valid_o,
    output mac_gen_beat_t tree_mac_gen_beat_o,
    input  logic          mac_tree_gen_ready_i,
    input  logic          mac_tree_gen_valid_i,
    input  mac_gen_rsp_t  mac_tree_gen_rsp_i,

    // Memory port
    output logic     tree_mem_ar_valid_o,
    output eng_cmd_t tree_mem_ar_o,
    input  logic     mem_tree_ar_ready_i,
    input  logic     mem_tree_r_valid_i,
    input  eng_r_t   mem_tree_r_i,
    output logic     tree_mem_aw_valid_o,
    output eng_cmd_t tree_mem_aw_o,
    input  logic     mem_tree_aw_ready_i,
    output logic     tree_mem_w_valid_o,
    output eng_w_t   tree_mem_w_o,
    input  logic     mem_tree_w_ready_i,
    input  logic     mem_tree_b_valid_i,
    input  eng_b_t   mem_tree_b_i,

    output logic busy_o,
    output logic stream_busy_o
);

  localparam int unsigned INDEX_W = $bits(node_index_t);
  localparam int unsigned STORE_DEPTH = NODE_BUFFERS * BEATS_PER_LINE;
  localparam int unsigned STORE_W = INDEX_W + BEAT_W;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_LINE - 1);
  localparam int unsigned WRITES_W = $clog2(NODE_BUFFERS + 1);

  line_addr_t [NODE_BUFFERS-1:0] line_q;
  logic [NODE_BUFFERS-1:0][ENTRY_POS_W-1:0] entry_pos_q;
  tree_entry_t [NODE_BUFFERS-1:0] entry_q;
  tag_t [NODE_BUFFERS-1:0] tag_q;
  logic [NODE_BUFFERS-1:0] arrived_q;
  logic [NODE_BUFFERS-1:0] reading_q;
  logic [NODE_BUFFERS-1:0] err_q;
  logic [NODE_BUFFERS-1:0] tag_valid_q;
  logic write_id_found;
  logic [WRITE_ID_W-1:0] write_id_q;

  // Line store, one row per beat

  logic store_read;
  logic [STORE_W-1:0] store_read_addr;
  logic [AXI_DATA_W-1:0] store_rdata;
  logic store_write;
  logic [STORE_W-1:0] store_write_addr;
  logic [AXI_DATA_W-1:0] store_wdata;

  bm_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_store (
      .clk_i         (clk_i),
      .read_enable_i (store_read),
      .read_addr_i   (store_read_addr),
      .rdata_o       (store_rdata),
      .write_enable_i(store_write),
      .write_addr_i  (store_write_addr),
      .wdata_i       (store_wdata)
  );

  // Node reads

  logic ar_valid_q;
  eng_cmd_t ar_q;
  logic ar_fire;
  logic define_fire;
  logic read_id_found;
  logic [ENG_INDEX_W-1:0] read_id_free;

  assign ar_fire = ar_valid_q && mem_tree_ar_ready_i;
  assign define_ready_o = (!ar_valid_q || mem_tree_ar_ready_i) && (read_id_found || !define_read_i);
  assign define_fire = define_valid_i && define_ready_o;

  // Read IDs. The memory index is narrower than the buffer number, so every node read borrows
  // one of the 16 IDs until its last beat, and the beats find their buffer through it.

  logic [READ_IDS-1:0] read_id_busy_q;
  node_index_t [READ_IDS-1:0] read_id_buffer_q;
  logic read_id_take;

  assign read_id_take = define_fire && define_read_i;

  always_comb begin
    read_id_found = 1'b0;
    read_id_free  = '0;
    for (int i = READ_IDS - 1; i >= 0; i--) begin
      if (!read_id_busy_q[i]) begin
        read_id_found = 1'b1;
        read_id_free  = ENG_INDEX_W'(i);
      end
    end
  end

  for (genvar i = 0; i < READ_IDS; i++) begin : g_read_id
    logic take_here;
    logic free_here;

    assign take_here = read_id_take && (read_id_free == ENG_INDEX_W'(i));
    assign free_here = mem_tree_r_valid_i && mem_tree_r_i.last
        && (mem_tree_r_i.index == ENG_INDEX_W'(i));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_id_busy_q[i] <= 1'b0;
      end else if (flush_i) begin
        read_id_busy_q[i] <= 1'b0;
      end else if (take_here || free_here) begin
        read_id_busy_q[i] <= take_here;
      end
    end

    always_ff @(posedge clk_i) begin
      if (take_here) begin
        read_id_buffer_q[i] <= define_index_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (flush_i) begin
      ar_valid_q <= 1'b0;
    end else if (define_fire || ar_fire) begin
      ar_valid_q <= define_fire && define_read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_id_take) begin
      ar_q.index <= read_id_free;
      ar_q.line_addr <= define_line_i;
    end
  end

  assign tree_mem_ar_valid_o = ar_valid_q;
  assign tree_mem_ar_o = ar_q;

  // Arriving beats

  node_index_t r_index;
  logic r_last;
  logic [BEAT_W-1:0] line_beat_q;
  logic line_last;
  logic [NODE_BUFFERS-1:0] arrive;

  assign r_index = read_id_buffer_q[mem_tree_r_i.index];
  assign r_last  = mem_tree_r_valid_i && mem_tree_r_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_beat_q <= '0;
    end else if (flush_i) begin
      line_beat_q <= '0;
    end else if (line_valid_i) begin
      line_beat_q <= line_beat_q + 1'b1;
    end
  end

  // Streamed rows and memory beats share the store's write port, and memory beats cannot wait.
  // A streamed row therefore queues for a cycle without a memory beat. The launcher accepts no
  // update while rows of the previous one wait, so four places are enough.
  logic stream_valid_q;
  logic stream_room;
  node_index_t stream_index_q;
  logic [BEAT_W-1:0] stream_beat_q;
  logic [AXI_DATA_W-1:0] stream_data_q;
  logic stream_write;
  logic [$clog2(BEATS_PER_LINE+1)-1:0] stream_count_q;

  assign stream_write = stream_valid_q && !mem_tree_r_valid_i;
  assign line_last = stream_write && (stream_beat_q == LAST_BEAT);

  bm_fifo #(
      .WIDTH(INDEX_W + BEAT_W + AXI_DATA_W),
      .DEPTH(BEATS_PER_LINE)
  ) u_stream (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(line_valid_i && !flush_i),
      .push_data_i ({line_index_i, line_beat_q, line_data_i}),
      .push_ready_o(stream_room),
      .pop_valid_o (stream_valid_q),
      .pop_data_o  ({stream_index_q, stream_beat_q, stream_data_q}),
      .pop_ready_i (stream_write),
      .count_o     (stream_count_q)
  );

  always_comb begin
    store_write = mem_tree_r_valid_i || stream_write;
    store_write_addr = {stream_index_q, stream_beat_q};
    store_wdata = stream_data_q;
    if (mem_tree_r_valid_i) begin
      store_write_addr = {r_index, mem_tree_r_i.beat};
      store_wdata = mem_tree_r_i.data;
    end
  end

  for (genvar n = 0; n < NODE_BUFFERS; n++) begin : g_arrive
    assign arrive[n] = (r_last && r_index == INDEX_W'(n))
        || (line_last && stream_index_q == INDEX_W'(n));
  end

  // Hash queue, one place per buffer

  logic hash_push;
  node_index_t hash_push_index;
  logic hash_valid;
  logic [INDEX_W-1:0] hash_index;
  logic hash_pop;
  logic hash_ready;
  logic [$clog2(NODE_BUFFERS+1)-1:0] hash_count;

  assign hash_push = r_last || line_last;
  assign hash_push_index = r_last ? r_index : stream_index_q;

  bm_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(NODE_BUFFERS)
  ) u_hash_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(hash_push && !flush_i),
      .push_data_i (hash_push_index),
      .push_ready_o(hash_ready),
      .pop_valid_o (hash_valid),
      .pop_data_o  (hash_index),
      .pop_ready_i (hash_pop),
      .count_o     (hash_count)
  );

  // Line reader

  logic job_active_q;
  line_job_t job_q;
  logic [BEAT_W-1:0] read_beat_q;
  logic reads_done_q;
  logic out_valid_q;
  logic [BEAT_W-1:0] out_beat_q;
  logic out_last_q;
  logic aw_valid_q;
  logic job_start;
  logic job_take;
  line_job_t job_next;
  logic out_ready;
  logic out_fire;
  logic read_beat;
  logic job_finish;

  assign job_ready_o = !job_active_q && (job_i.kind != JOB_WRITE || write_id_found);
  // A write waits for a free write ID, and a hash may start meanwhile
  assign job_take = job_valid_i && job_ready_o;
  assign job_start = !job_active_q && (job_take || hash_valid);
  assign hash_pop = !job_active_q && !job_take && hash_valid;

  always_comb begin
    job_next = job_i;
    if (!job_take) begin
      job_next = '{
          kind: JOB_HASH,
          index: node_index_t'(hash_index),
          zero: 1'b0,
          replace: 1'b0,
          push: 1'b0,
          fail: 1'b0,
          mshr: '0
      };
    end
  end

  always_comb begin
    unique case (job_q.kind)
      JOB_FILL: out_ready = cache_tree_fill_ready_i;
      JOB_WRITE: out_ready = mem_tree_w_ready_i && !aw_valid_q;
      JOB_INSERT: out_ready = insert_ready_i;
      default: out_ready = mac_tree_gen_ready_i || abort_i;
    endcase
  end

  assign out_fire   = out_valid_q && out_ready;
  assign read_beat  = job_active_q && !reads_done_q && !aw_valid_q && (!out_valid_q || out_fire);
  assign job_finish = out_fire && out_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q <= 1'b0;
      reads_done_q <= 1'b0;
      out_valid_q  <= 1'b0;
      aw_valid_q   <= 1'b0;
    end else if (flush_i) begin
      job_active_q <= 1'b0;
      reads_done_q <= 1'b0;
      out_valid_q  <= 1'b0;
      aw_valid_q   <= 1'b0;
    end else begin
      if (job_start || job_finish) begin
        job_active_q <= job_start;
      end
      if (job_start || (read_beat && read_beat_q == LAST_BEAT)) begin
        reads_done_q <= !job_start;
      end
      if (read_beat || out_fire) begin
        out_valid_q <= read_beat;
      end
      if ((job_start && job_next.kind == JOB_WRITE) || (aw_valid_q && mem_tree_aw_ready_i)) begin
        aw_valid_q <= job_start;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_beat_q <= '0;
    end else if (job_start || read_beat) begin
      read_beat_q <= job_start ? '0 : read_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_start) begin
      job_q <= job_next;
    end
    if (read_beat) begin
      out_beat_q <= read_beat_q;
      out_last_q <= (read_beat_q == LAST_BEAT);
    end
  end

  assign store_read = read_beat;
  assign store_read_addr = {job_q.index, read_beat_q};

  // Beat as the job presents it
  logic [AXI_DATA_W-1:0] out_data;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      if (job_q.replace && entry_pos_q[job_q.index] == {out_beat_q, 1'(half)}) begin
        out_data[TAG_W*half+:TAG_W] = entry_q[job_q.index];
      end else if (job_q.zero) begin
        out_data[TAG_W*half+:TAG_W] = '0;
      end else begin
        out_data[TAG_W*half+:TAG_W] = store_rdata[TAG_W*half+:TAG_W];
      end
    end
  end

  // The MAC engine takes no line once its key is zeroized, so an aborted walk drops its hashes
  assign tree_mac_gen_valid_o = out_valid_q && (job_q.kind == JOB_HASH) && !abort_i;
  assign tree_mac_gen_beat_o = '{
          data: out_data,
          beat: out_beat_q,
          kind: MAC_KIND_NODE,
          line_addr: line_q[job_q.index],
          major: '0,
          minor: '0,
          level: TREE_LEVEL_W'(job_q.index[WALK_LEVEL_W-1:0]),
          dest: CHK_SLOT_W'(job_q.index)
      };

  assign tree_cache_fill_valid_o = out_valid_q && (job_q.kind == JOB_FILL);
  assign tree_cache_fill_o = '{
          index: ENG_INDEX_W'(job_q.mshr),
          data: job_q.fail ? '0 : out_data,
          resp: job_q.fail ? AXI_RESP_SLVERR : AXI_RESP_OKAY,
          last: out_last_q,
          beat: out_beat_q
      };

  assign insert_valid_o = out_valid_q && (job_q.kind == JOB_INSERT);
  assign insert_index_o = job_q.index;
  assign insert_line_o = line_q[job_q.index];
  assign insert_word_o = out_beat_q;
  assign insert_data_o = out_data;
  assign insert_active_o = job_active_q && (job_q.kind == JOB_INSERT);
  assign insert_update_o = job_q.replace;
  assign insert_push_o = job_q.push;

  assign tree_mem_w_valid_o = out_valid_q && (job_q.kind == JOB_WRITE);
  assign tree_mem_w_o = '{data: out_data, last: out_last_q};

  assign tree_mem_aw_valid_o = aw_valid_q;
  assign tree_mem_aw_o = '{index: ENG_INDEX_W'(write_id_q), line_addr: line_q[job_q.index]};

  assign job_done_o = job_finish;
  assign job_done_slot_o = job_q.index[INDEX_W-1-:WALK_SLOT_W];

  // Write IDs. A node write borrows a free ID until its B, and the B finds its buffer through it.
  logic [WRITES_W-1:0] writes_q;
  logic write_issue;
  logic b_fire;
  logic [WRITE_IDS-1:0] write_id_busy_q;
  node_index_t [WRITE_IDS-1:0] write_id_buffer_q;
  logic [WRITE_ID_W-1:0] write_id_free;
  logic [WRITE_ID_W-1:0] b_id;

  assign write_issue = job_start && (job_next.kind == JOB_WRITE);

  always_comb begin
    write_id_found = 1'b0;
    write_id_free  = '0;
    for (int i = WRITE_IDS - 1; i >= 0; i--) begin
      if (!write_id_busy_q[i]) begin
        write_id_found = 1'b1;
        write_id_free  = WRITE_ID_W'(i);
      end
    end
  end

  assign write_room_o = write_id_found;
  assign b_fire = mem_tree_b_valid_i;
  assign b_id = WRITE_ID_W'(mem_tree_b_i.index);
  assign b_valid_o = b_fire;
  assign b_index_o = write_id_buffer_q[b_id];
  assign b_err_o = (mem_tree_b_i.resp != AXI_RESP_OKAY);

  for (genvar i = 0; i < WRITE_IDS; i++) begin : g_write_id
    logic take_here;
    logic free_here;

    assign take_here = write_issue && (write_id_free == WRITE_ID_W'(i));
    assign free_here = b_fire && (b_id == WRITE_ID_W'(i));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_id_busy_q[i] <= 1'b0;
      end else if (flush_i) begin
        write_id_busy_q[i] <= 1'b0;
      end else if (take_here || free_here) begin
        write_id_busy_q[i] <= take_here;
      end
    end

    always_ff @(posedge clk_i) begin
      if (take_here) begin
        write_id_buffer_q[i] <= job_next.index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_issue) begin
      write_id_q <= write_id_free;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
    end else if (flush_i) begin
      writes_q <= '0;
    end else if (write_issue || b_fire) begin
      writes_q <= writes_q + WRITES_W'(write_issue) - WRITES_W'(b_fire);
    end
  end

  // Buffers

  node_index_t gen_index;
  assign gen_index = node_index_t'(mac_tree_gen_rsp_i.dest);

  for (genvar n = 0; n < NODE_BUFFERS; n++) begin : g_buffer
    logic define_here;
    logic release_here;
    logic beat_here;
    logic entry_here;
    logic own_entry_here;
    logic stream_here;
    logic hash_start_here;
    logic tag_here;

    assign define_here = define_fire && (define_index_i == INDEX_W'(n));
    assign release_here = release_i[n/WALK_LEVELS];
    assign beat_here = mem_tree_r_valid_i && (r_index == INDEX_W'(n));
    assign entry_here = beat_here && (mem_tree_r_i.beat == entry_pos_q[n][ENTRY_POS_W-1:1]);
    assign own_entry_here = entry_write_i[n/WALK_LEVELS]
        && (entry_write_level_i[n/WALK_LEVELS] == WALK_LEVEL_W'(n % WALK_LEVELS));
    assign stream_here = stream_define_i && (line_index_i == INDEX_W'(n));
    assign hash_start_here = job_start && (job_next.kind == JOB_HASH)
        && (job_next.index == INDEX_W'(n));
    assign tag_here = mac_tree_gen_valid_i && (gen_index == INDEX_W'(n));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        arrived_q[n] <= 1'b0;
        reading_q[n] <= 1'b0;
        err_q[n] <= 1'b0;
        tag_valid_q[n] <= 1'b0;
      end else if (flush_i || release_here || (define_here && define_read_i)) begin
        arrived_q[n] <= 1'b0;
        reading_q[n] <= define_here && define_read_i;
        err_q[n] <= 1'b0;
        tag_valid_q[n] <= 1'b0;
      end else begin
        if (arrive[n]) begin
          arrived_q[n] <= 1'b1;
        end
        if (arrive[n]) begin
          reading_q[n] <= 1'b0;
        end
        if (beat_here && mem_tree_r_i.resp != AXI_RESP_OKAY) begin
          err_q[n] <= 1'b1;
        end
        if (hash_start_here || tag_here) begin
          tag_valid_q[n] <= tag_here;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (define_here) begin
        line_q[n] <= define_line_i;
        entry_pos_q[n] <= define_entry_pos_i;
      end else if (stream_here) begin
        line_q[n] <= stream_line_i;
      end
      if (entry_here) begin
        entry_q[n] <= entry_pos_q[n][0] ? mem_tree_r_i.data[AXI_DATA_W-1:TAG_W]
            : mem_tree_r_i.data[TAG_W-1:0];
      end else if (own_entry_here) begin
        entry_q[n] <= entry_write_value_i[n/WALK_LEVELS];
      end
      if (tag_here) begin
        tag_q[n] <= mac_tree_gen_rsp_i.tag;
      end
    end
  end

  assign arrived_o = arrived_q;
  assign err_o = err_q;
  assign tag_valid_o = tag_valid_q;
  assign tag_o = tag_q;
  assign entry_o = entry_q;
  assign line_o = line_q;

  assign busy_o = ar_valid_q || (|reading_q) || hash_valid || job_active_q || (writes_q != '0)
      || stream_valid_q;
  assign stream_busy_o = stream_valid_q || line_valid_i;

  logic unused_hash;
  assign unused_hash = hash_ready ^ (^hash_count) ^ stream_room ^ (^stream_count_q);

endmodule
