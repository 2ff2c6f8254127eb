// Metadata cache tag table and data path. The decision stage of bm_meta_cache looks the table up
// and updates it in one cycle. Tags sit in a two-port RAM that is read as a request enters the
// decision stage, while valid, dirty, owner, class and LRU bits sit in flops. Hits then run
// through two stages here: S2 accesses the hit way's data RAM, S3 takes the read data, finishes a
// read-modify-write and loads the response. Fill and take-back writes and victim copies share each
// way's single RAM port with S2, and S2 waits whenever one of them holds its way.
module bm_meta_lookup
  import bm_pkg::*;
#(
    parameter  int unsigned CACHE_KB   = 16,
    localparam int unsigned SETS       = CACHE_KB * 1024 / (LINE_BYTES * META_WAYS),
    localparam int unsigned SET_W      = $clog2(SETS),
    localparam int unsigned LINE_TAG_W = LINE_ADDR_W - SET_W,
    localparam int unsigned ROW_W      = SET_W + BEAT_W,
    localparam int unsigned WAY_W      = $clog2(META_WAYS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Set of the request entering the decision stage, whose tags are read
    input logic             load_valid_i,
    input logic [SET_W-1:0] load_set_i,

    // Decision stage lookup
    input  line_addr_t                                    query_line_i,
    output logic        [META_WAYS-1:0]                   query_valid_o,
    output logic        [META_WAYS-1:0]                   query_dirty_o,
    output logic        [META_WAYS-1:0][  LINE_TAG_W-1:0] query_tag_o,
    output logic        [META_WAYS-1:0][TREE_LEVEL_W-1:0] query_level_o,
    output meta_class_e                                   query_cls_o    [META_WAYS],
    output logic                                          query_hit_o,
    output logic        [    WAY_W-1:0]                   query_hit_way_o,
    output logic                                          victim_found_o,
    output logic        [    WAY_W-1:0]                   victim_way_o,
    output logic                                          victim_dirty_o,
    output logic                                          node_found_o,
    output logic        [    WAY_W-1:0]                   node_way_o,

    // Way held by a node insert at the decision stage's set
    input logic             reserve_valid_i,
    input logic [WAY_W-1:0] reserve_way_i,

    // Ways of the decision stage's set pinned by walks
    input logic [META_WAYS-1:0] pinned_i,

    // An eviction entry is free for a dirty victim
    input logic dirty_room_i,

    // Table update at the decision stage's set
    input logic                           update_valid_i,
    input logic        [       WAY_W-1:0] update_way_i,
    input logic                           update_line_valid_i,
    input logic                           update_dirty_i,
    input logic                           update_owned_i,
    input logic                           update_tag_i,
    input meta_class_e                    update_cls_i,
    input logic        [TREE_LEVEL_W-1:0] update_level_i,
    input logic                           update_touch_i,

    // S2 intake
    input  logic                                s2_load_i,
    input  logic [$clog2(NUM_META_CLIENTS)-1:0] s2_client_i,
    input  logic [              META_TAG_W-1:0] s2_tag_i,
    input  logic                                s2_write_i,
    input  logic [                  BEAT_W-1:0] s2_word_i,
    input  logic [                         1:0] s2_wmask_i,
    input  logic [              AXI_DATA_W-1:0] s2_wdata_i,
    input  logic [                   WAY_W-1:0] s2_way_i,
    input  logic                                s2_err_i,
    input  logic                                s2_miss_i,
    input  logic                                s2_quiet_i,
    input  logic                                s2_outstanding_i,
    output logic                                s2_ready_o,

    // Rows with accesses still to come, for victim copies and fills
    output logic             s2_valid_o,
    output logic [WAY_W-1:0] s2_way_o,
    output logic [SET_W-1:0] s2_set_o,
    output logic             s3_valid_o,
    output logic [WAY_W-1:0] s3_way_o,
    output logic [SET_W-1:0] s3_set_o,

    // Fill beats, never refused
    input logic                  fill_valid_i,
    input logic [     WAY_W-1:0] fill_way_i,
    input logic [     ROW_W-1:0] fill_row_i,
    input logic [AXI_DATA_W-1:0] fill_data_i,

    // Take-back rows
    input  logic                  move_valid_i,
    input  logic [     WAY_W-1:0] move_way_i,
    input  logic [     ROW_W-1:0] move_row_i,
    input  logic [AXI_DATA_W-1:0] move_data_i,
    output logic                  move_grant_o,

    // Victim copies
    input  logic                                 copy_valid_i,
    input  logic [    WAY_W-1:0]                 copy_way_i,
    input  logic [    ROW_W-1:0]                 copy_row_i,
    output logic                                 copy_grant_o,
    output logic [META_WAYS-1:0][AXI_DATA_W-1:0] ram_rdata_o,

    // Responses
    output logic      [NUM_META_CLIENTS-1:0] cache_cli_rsp_valid_o,
    output meta_rsp_t                        cache_cli_rsp_o      [NUM_META_CLIENTS],

    output logic busy_o
);

  localparam int unsigned CLIENT_W = $clog2(NUM_META_CLIENTS);
  localparam int unsigned PLRU_W = META_WAYS - 1;

  // Tag table

  logic [SETS-1:0][META_WAYS-1:0] valid_q;
  logic [SETS-1:0][META_WAYS-1:0] dirty_q;
  logic [SETS-1:0][META_WAYS-1:0] owned_q;
  meta_class_e [SETS-1:0][META_WAYS-1:0] cls_q;
  logic [SETS-1:0][PLRU_W-1:0] plru_q;

  logic [SET_W-1:0] query_set;
  logic [LINE_TAG_W-1:0] query_tag;
  logic [META_WAYS-1:0] query_match;
  logic [PLRU_W-1:0] query_plru;
  logic [WAY_W-1:0] plru_way;
  logic [META_WAYS-1:0] usable;
  logic [META_WAYS-1:0] choosable;
  logic [META_WAYS-1:0] usable_free;
  logic [PLRU_W-1:0] touched_plru;

  assign query_set  = query_line_i[SET_W-1:0];
  assign query_tag  = query_line_i[LINE_ADDR_W-1:SET_W];
  assign query_plru = plru_q[query_set];

  // Tag RAM, with the tree level of a node beside its tag. The decision stage writes one way of
  // its own set, and a request loaded in the same cycle with that set would read the old row, so
  // the written way is forwarded to it. The write and the set compare are registered apart and
  // combined in the request's first cycle in the stage, which keeps the decision off the
  // load-enabled forward flags.
  localparam int unsigned TAG_FIELD_W = TREE_LEVEL_W + LINE_TAG_W;

  logic [META_WAYS-1:0][TAG_FIELD_W-1:0] tag_row;
  logic [META_WAYS-1:0][TAG_FIELD_W-1:0] tag_rdata;
  logic [META_WAYS-1:0][TAG_FIELD_W-1:0] tag_wdata;
  logic tag_write;
  logic written_q;
  logic [WAY_W-1:0] written_way_q;
  logic [TAG_FIELD_W-1:0] written_tag_q;
  logic loaded_q;
  logic same_set_q;
  logic [META_WAYS-1:0] forward_way;
  logic [TAG_FIELD_W-1:0] forward_tag;
  logic [META_WAYS-1:0] forward_way_q;
  logic [TAG_FIELD_W-1:0] forward_tag_q;

  assign tag_write = update_valid_i && update_tag_i;

  bm_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(META_WAYS * TAG_FIELD_W)
  ) u_tags (
      .clk_i         (clk_i),
      .read_enable_i (load_valid_i),
      .read_addr_i   (load_set_i),
      .rdata_o       (tag_rdata),
      .write_enable_i(tag_write),
      .write_addr_i  (query_set),
      .wdata_i       (tag_wdata)
  );

  // Tag write of the last cycle, and whether the request loaded then shares its set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
      loaded_q  <= 1'b0;
    end else begin
      if (tag_write || written_q) begin
        written_q <= tag_write;
      end
      if (load_valid_i || loaded_q) begin
        loaded_q <= load_valid_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_write) begin
      written_way_q <= update_way_i;
      written_tag_q <= {update_level_i, query_tag};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_set_q <= 1'b0;
    end else if (load_valid_i) begin
      same_set_q <= (load_set_i == query_set);
    end
  end

  // Forward in the first cycle from the write, and hold it while the request stays
  assign forward_way = !loaded_q ? forward_way_q
      : (written_q && same_set_q) ? (META_WAYS'(1) << written_way_q) : '0;
  assign forward_tag = loaded_q ? written_tag_q : forward_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_way_q <= '0;
    end else if (loaded_q) begin
      forward_way_q <= forward_way;
    end
  end

  always_ff @(posedge clk_i) begin
    if (loaded_q) begin
      forward_tag_q <= forward_tag;
    end
  end

  for (genvar w = 0; w < META_WAYS; w++) begin : g_query
    assign tag_row[w] = forward_way[w] ? forward_tag : tag_rdata[w];
    assign tag_wdata[w] = (update_way_i == WAY_W'(w)) ? {update_level_i, query_tag} : tag_row[w];
    assign query_valid_o[w] = valid_q[query_set][w];
    assign query_dirty_o[w] = dirty_q[query_set][w];
    assign query_tag_o[w] = tag_row[w][LINE_TAG_W-1:0];
    assign query_level_o[w] = tag_row[w][TAG_FIELD_W-1:LINE_TAG_W];
    assign query_cls_o[w] = cls_q[query_set][w];
    assign query_match[w] = valid_q[query_set][w] && (query_tag_o[w] == query_tag);
  end

  // A way held by a miss register or by a node insert is neither a hit nor a victim until it is
  // released. A pinned way still hits but is never chosen.
  logic [META_WAYS-1:0] reserved;

  assign reserved = reserve_valid_i ? (META_WAYS'(1) << reserve_way_i) : '0;
  assign usable = ~owned_q[query_set] & ~reserved;
  assign choosable = usable & ~pinned_i;
  assign usable_free = choosable & ~query_valid_o;

  function automatic logic [WAY_W-1:0] lowest_way(logic [META_WAYS-1:0] ways);
    lowest_way = '0;
    for (int w = META_WAYS - 1; w >= 0; w--) begin
      if (ways[w]) begin
        lowest_way = WAY_W'(w);
      end
    end
  endfunction

  assign query_hit_o = |(query_match & usable);
  assign query_hit_way_o = lowest_way(query_match & usable);

  // Victim: a free way first. A counter block is passed over while the set holds a usable MAC
  // line, because evicting it costs a tree walk and refetching it costs another, and a clean MAC
  // line goes before a dirty one. Without a MAC line a dirty pseudo-LRU way is kept while a
  // spare way (clean, not the most recently used) can go instead, because every dirty eviction
  // holds an eviction entry and a walk slot for hundreds of cycles while a clean line leaves at
  // once. With no eviction entry free, any clean line goes before a dirty choice.
  logic [META_WAYS-1:0] usable_mac;
  logic [META_WAYS-1:0] usable_clean;
  logic [META_WAYS-1:0] usable_clean_mac;
  logic [WAY_W-1:0] mru_way;
  logic [WAY_W-1:0] sibling_way;
  logic [WAY_W-1:0] other_way;
  logic spare_found;
  logic [WAY_W-1:0] spare_way;
  logic [WAY_W-1:0] first_way;
  logic first_dirty;

  for (genvar w = 0; w < META_WAYS; w++) begin : g_usable_mac
    assign usable_mac[w] = choosable[w] && (query_cls_o[w] == META_CLASS_MAC);
  end

  assign usable_clean = choosable & query_valid_o & ~query_dirty_o;
  assign usable_clean_mac = usable_mac & usable_clean;

  assign plru_way = query_plru[0] ? {1'b1, query_plru[2]} : {1'b0, query_plru[1]};
  assign mru_way = query_plru[0] ? {1'b0, !query_plru[1]} : {1'b1, !query_plru[2]};
  assign sibling_way = {plru_way[1], !plru_way[0]};
  assign other_way = {mru_way[1], !mru_way[0]};

  // Spare way, nearest the pseudo-LRU end first
  always_comb begin
    spare_found = 1'b1;
    spare_way   = plru_way;
    if (usable_clean[plru_way]) begin
      spare_way = plru_way;
    end else if (usable_clean[sibling_way]) begin
      spare_way = sibling_way;
    end else if (usable_clean[other_way]) begin
      spare_way = other_way;
    end else begin
      spare_found = 1'b0;
    end
  end

  always_comb begin
    first_way = plru_way;
    if (|usable_free) begin
      first_way = lowest_way(usable_free);
    end else if (|usable_clean_mac) begin
      if (!usable_clean_mac[plru_way]) begin
        first_way = lowest_way(usable_clean_mac);
      end
    end else if (|usable_mac) begin
      if (!usable_mac[plru_way]) begin
        first_way = lowest_way(usable_mac);
      end
    end else if (spare_found) begin
      first_way = spare_way;
    end else if (!choosable[plru_way] && (|choosable)) begin
      first_way = lowest_way(choosable);
    end
  end

  assign first_dirty = query_valid_o[first_way] && query_dirty_o[first_way];

  always_comb begin
    victim_found_o = |choosable;
    victim_way_o   = first_way;
    if (first_dirty && !dirty_room_i && (|usable_clean)) begin
      victim_way_o = spare_found ? spare_way : lowest_way(usable_clean);
    end
  end

  assign victim_dirty_o = query_valid_o[victim_way_o] && query_dirty_o[victim_way_o];

  // Node insert: a free way, or else a spare way. Taking any clean way pushed out hot counter
  // blocks and MAC lines, and a dirty line is never evicted for a node, so otherwise the insert
  // is dropped.
  assign node_found_o = (|usable_free) || spare_found;
  assign node_way_o = (|usable_free) ? lowest_way(usable_free) : spare_way;

  // Tree bits point away from the way just used
  always_comb begin
    touched_plru = query_plru;
    touched_plru[0] = !update_way_i[1];
    if (update_way_i[1]) begin
      touched_plru[2] = !update_way_i[0];
    end else begin
      touched_plru[1] = !update_way_i[0];
    end
  end

  for (genvar s = 0; s < SETS; s++) begin : g_set
    logic update_here;
    assign update_here = update_valid_i && (query_set == SET_W'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        plru_q[s] <= '0;
      end else if (flush_i) begin
        plru_q[s] <= '0;
      end else if (update_here && update_touch_i) begin
        plru_q[s] <= touched_plru;
      end
    end

    for (genvar w = 0; w < META_WAYS; w++) begin : g_way
      logic update_way;
      assign update_way = update_here && (update_way_i == WAY_W'(w));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q[s][w] <= 1'b0;
          dirty_q[s][w] <= 1'b0;
          owned_q[s][w] <= 1'b0;
        end else if (flush_i) begin
          valid_q[s][w] <= 1'b0;
          dirty_q[s][w] <= 1'b0;
          owned_q[s][w] <= 1'b0;
        end else if (update_way) begin
          valid_q[s][w] <= update_line_valid_i;
          dirty_q[s][w] <= update_dirty_i;
          owned_q[s][w] <= update_owned_i;
        end
      end

      always_ff @(posedge clk_i) begin
        if (update_way && update_tag_i) begin
          cls_q[s][w] <= update_cls_i;
        end
      end
    end
  end

  // Pipeline registers

  logic s2_valid_q;
  logic [CLIENT_W-1:0] s2_client_q;
  logic [META_TAG_W-1:0] s2_tag_q;
  logic s2_write_q;
  logic [1:0] s2_wmask_q;
  logic [AXI_DATA_W-1:0] s2_wdata_q;
  logic [WAY_W-1:0] s2_way_q;
  logic [ROW_W-1:0] s2_row_q;
  logic s2_err_q;
  logic s2_miss_q;
  logic s2_quiet_q;
  logic s2_outstanding_q;

  logic s3_valid_q;
  logic [CLIENT_W-1:0] s3_client_q;
  logic [META_TAG_W-1:0] s3_tag_q;
  logic s3_write_q;
  logic s3_merge_q;
  logic [1:0] s3_wmask_q;
  logic [AXI_DATA_W-1:0] s3_wdata_q;
  logic [WAY_W-1:0] s3_way_q;
  logic [ROW_W-1:0] s3_row_q;
  logic s3_err_q;
  logic s3_miss_q;
  logic s3_quiet_q;
  logic s3_outstanding_q;

  // RAM port arbitration: fill, S3 write, take-back, victim copy, S2

  logic [META_WAYS-1:0] fill_here;
  logic [META_WAYS-1:0] s3_wants;
  logic [META_WAYS-1:0] move_here;
  logic [META_WAYS-1:0] copy_here;
  logic [META_WAYS-1:0] s2_here;
  logic s2_full_write;
  logic s2_needs_port;
  logic s2_port;
  logic s2_advance;
  logic s3_write_grant;
  logic s3_done;
  logic s3_free;

  for (genvar w = 0; w < META_WAYS; w++) begin : g_port
    assign fill_here[w] = fill_valid_i && (fill_way_i == WAY_W'(w));
    assign s3_wants[w]  = s3_valid_q && s3_merge_q && (s3_way_q == WAY_W'(w));
  end

  assign s3_write_grant = !fill_here[s3_way_q];
  assign s3_done = s3_valid_q && (!s3_merge_q || s3_write_grant);
  assign s3_free = !s3_valid_q || s3_done;

  assign move_grant_o = move_valid_i && !fill_here[move_way_i] && !s3_wants[move_way_i];

  // A copy must not read a row before an access that was decided ahead of its eviction
  assign copy_grant_o = copy_valid_i && !fill_here[copy_way_i] && !s3_wants[copy_way_i]
      && !(move_grant_o && move_way_i == copy_way_i)
      && !(s2_valid_q && s2_way_q == copy_way_i && s2_row_q[ROW_W-1:BEAT_W] == copy_row_i[ROW_W-1:BEAT_W]);

  for (genvar w = 0; w < META_WAYS; w++) begin : g_taken
    assign move_here[w] = move_grant_o && (move_way_i == WAY_W'(w));
    assign copy_here[w] = copy_grant_o && (copy_way_i == WAY_W'(w));
  end

  assign s2_full_write = s2_write_q && (s2_wmask_q == 2'b11);
  assign s2_needs_port = !s2_err_q && !s2_miss_q && !s2_quiet_q;
  assign s2_port = !fill_here[s2_way_q] && !s3_wants[s2_way_q] && !move_here[s2_way_q]
      && !copy_here[s2_way_q];

  // S2 touches the RAM only when it moves on, so a stalled S3 keeps its read data
  assign s2_advance = s2_valid_q && s3_free && (!s2_needs_port || s2_port);
  assign s2_ready_o = !s2_valid_q || s2_advance;

  for (genvar w = 0; w < META_WAYS; w++) begin : g_s2_here
    assign s2_here[w] = s2_advance && s2_needs_port && (s2_way_q == WAY_W'(w));
  end

  // S2 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (s2_load_i || s2_advance) begin
      s2_valid_q <= s2_load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_load_i) begin
      s2_client_q <= s2_client_i;
      s2_tag_q <= s2_tag_i;
      s2_write_q <= s2_write_i;
      s2_wmask_q <= s2_wmask_i;
      s2_wdata_q <= s2_wdata_i;
      s2_way_q <= s2_way_i;
      s2_row_q <= {query_set, s2_word_i};
      s2_err_q <= s2_err_i;
      s2_miss_q <= s2_miss_i;
      s2_quiet_q <= s2_quiet_i;
      s2_outstanding_q <= s2_outstanding_i;
    end
  end

  // S3 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (s2_advance || s3_done) begin
      s3_valid_q <= s2_advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_advance) begin
      s3_client_q <= s2_client_q;
      s3_tag_q <= s2_tag_q;
      s3_write_q <= s2_write_q;
      s3_merge_q <= s2_write_q && !s2_full_write && s2_needs_port;
      s3_wmask_q <= s2_wmask_q;
      s3_wdata_q <= s2_wdata_q;
      s3_way_q <= s2_way_q;
      s3_row_q <= s2_row_q;
      s3_err_q <= s2_err_q;
      s3_miss_q <= s2_miss_q;
      s3_quiet_q <= s2_quiet_q;
      s3_outstanding_q <= s2_outstanding_q;
    end
  end

  // Data RAMs, one per way, only the addressed way enabled

  logic [AXI_DATA_W-1:0] s3_rdata;
  logic [AXI_DATA_W-1:0] s3_merged;

  assign s3_rdata = ram_rdata_o[s3_way_q];
  assign s3_merged = {
    s3_wmask_q[1] ? s3_wdata_q[AXI_DATA_W-1:TAG_W] : s3_rdata[AXI_DATA_W-1:TAG_W],
    s3_wmask_q[0] ? s3_wdata_q[TAG_W-1:0] : s3_rdata[TAG_W-1:0]
  };

  for (genvar w = 0; w < META_WAYS; w++) begin : g_ram
    logic ram_enable;
    logic ram_write;
    logic [ROW_W-1:0] ram_addr;
    logic [AXI_DATA_W-1:0] ram_wdata;
    logic s3_here;

    assign s3_here = s3_wants[w] && s3_write_grant;

    always_comb begin
      ram_enable = 1'b1;
      ram_write  = 1'b1;
      ram_addr   = s2_row_q;
      ram_wdata  = s2_wdata_q;
      if (fill_here[w]) begin
        ram_addr  = fill_row_i;
        ram_wdata = fill_data_i;
      end else if (s3_here) begin
        ram_addr  = s3_row_q;
        ram_wdata = s3_merged;
      end else if (move_here[w]) begin
        ram_addr  = move_row_i;
        ram_wdata = move_data_i;
      end else if (copy_here[w]) begin
        ram_write = 1'b0;
        ram_addr  = copy_row_i;
      end else if (s2_here[w]) begin
        ram_write = s2_full_write;
      end else begin
        ram_enable = 1'b0;
        ram_write  = 1'b0;
      end
    end

    bm_ram_1rw #(
        .DEPTH(SETS * BEATS_PER_LINE),
        .WIDTH(AXI_DATA_W)
    ) u_data (
        .clk_i   (clk_i),
        .enable_i(ram_enable),
        .write_i (ram_write),
        .addr_i  (ram_addr),
        .wdata_i (ram_wdata),
        .rdata_o (ram_rdata_o[w])
    );
  end

  // Responses

  logic [NUM_META_CLIENTS-1:0] rsp_valid_q;
  meta_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
    end else if (s3_done || (|rsp_valid_q)) begin
      for (int c = 0; c < NUM_META_CLIENTS; c++) begin
        rsp_valid_q[c] <= s3_done && (s3_client_q == CLIENT_W'(c));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_done) begin
      rsp_q.rdata <= (s3_write_q || s3_err_q || s3_miss_q || s3_quiet_q) ? '0 : s3_rdata;
      rsp_q.tag <= s3_tag_q;
      rsp_q.err <= s3_err_q;
      rsp_q.miss <= s3_miss_q;
      rsp_q.outstanding <= s3_outstanding_q;
    end
  end

  assign cache_cli_rsp_valid_o = rsp_valid_q;
  for (genvar c = 0; c < NUM_META_CLIENTS; c++) begin : g_rsp
    assign cache_cli_rsp_o[c] = rsp_q;
  end

  assign s2_valid_o = s2_valid_q;
  assign s2_way_o = s2_way_q;
  assign s2_set_o = s2_row_q[ROW_W-1:BEAT_W];
  assign s3_valid_o = s3_valid_q;
  assign s3_way_o = s3_way_q;
  assign s3_set_o = s3_row_q[ROW_W-1:BEAT_W];

  assign busy_o = s2_valid_q || s3_valid_q || (|rsp_valid_q);

endmodule
