// Formal harness of the tracker intake with abstract read and write sides
module bm_req_tracker_props
  import bm_pkg::*;
  import bm_trk_pkg::*;
#(
    parameter int unsigned NUM_READ_TRACKERS = 8
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          s_axi_awvalid_i,
    input logic [            S_ID_W-1:0] s_axi_awid_i,
    input logic [        AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input logic [         AXI_LEN_W-1:0] s_axi_awlen_i,
    input logic [        AXI_SIZE_W-1:0] s_axi_awsize_i,
    input logic [                   1:0] s_axi_awburst_i,
    input logic                          s_axi_arvalid_i,
    input logic [            S_ID_W-1:0] s_axi_arid_i,
    input logic [        AXI_ADDR_W-1:0] s_axi_araddr_i,
    input logic [         AXI_LEN_W-1:0] s_axi_arlen_i,
    input logic [        AXI_SIZE_W-1:0] s_axi_arsize_i,
    input logic [                   1:0] s_axi_arburst_i,
    input cfg_t                          cfg_i,
    input logic                          ctrl_trk_accept_i,
    // events of the abstract sides, chosen freely each cycle
    input logic [ NUM_READ_TRACKERS-1:0] rd_release_pick,
    input logic [ NUM_READ_TRACKERS-1:0] rd_finish_pick,
    input logic [ NUM_READ_TRACKERS-1:0] rd_free_pick,
    input logic [NUM_WRITE_TRACKERS-1:0] wr_done_pick,
    input logic [NUM_WRITE_TRACKERS-1:0] wr_free_pick
);

  localparam int unsigned N = NUM_READ_TRACKERS;

  logic s_axi_arready;
  logic s_axi_awready;
  logic rd_alloc_valid;
  logic [READ_SLOT_W-1:0] rd_alloc_slot;
  trk_req_t rd_alloc_req;
  trk_dep_t rd_alloc_dep;
  logic rd_alloc_pred_valid;
  logic [READ_SLOT_W-1:0] rd_alloc_pred_slot;
  logic wr_alloc_valid;
  logic [WRITE_SLOT_W-1:0] wr_alloc_slot;
  trk_req_t wr_alloc_req;
  trk_dep_t wr_alloc_dep;
  logic intake_load;

  // Abstract read side: allocated, pending until released, finished upstream in ID order, freed
  logic [N-1:0] rd_valid_q;
  logic [N-1:0] rd_pending_q;
  logic [N-1:0] rd_finished_q;
  line_addr_t rd_line_q[N];
  logic [S_ID_W-1:0] rd_id_q[N];
  logic [N-1:0] rd_older_q[N];
  logic [N-1:0] rd_release;
  logic [N-1:0] rd_finish;
  logic [N-1:0] rd_free_now;

  // Abstract write side: allocated, pending until done, freed
  logic [NUM_WRITE_TRACKERS-1:0] wr_valid_q;
  logic [NUM_WRITE_TRACKERS-1:0] wr_pending_q;
  line_addr_t [NUM_WRITE_TRACKERS-1:0] wr_line_q;
  logic [NUM_WRITE_TRACKERS-1:0] wr_done;
  logic [NUM_WRITE_TRACKERS-1:0] wr_free_now;

  logic [MAX_READ_TRACKERS-1:0] rd_free_port;
  logic [MAX_READ_TRACKERS-1:0] rd_pending_port;
  logic [MAX_READ_TRACKERS-1:0] rd_release_port;
  line_addr_t [MAX_READ_TRACKERS-1:0] rd_line_port;
  logic rd_done_valid;
  logic [READ_SLOT_W-1:0] rd_done_slot;
  logic [S_ID_W-1:0] rd_done_id;

  for (genvar s = 0; s < N; s++) begin : g_rd
    // a read finishes only once every older read of its ID has
    assign rd_release[s] = rd_release_pick[s] && rd_pending_q[s];
    assign rd_finish[s] = rd_finish_pick[s] && rd_valid_q[s] && !rd_finished_q[s]
        && ((rd_older_q[s] & rd_valid_q & ~rd_finished_q) == '0) && ((rd_finish_pick & ((N'(1) << s) - 1'b1)) == '0);
    assign rd_free_now[s] = rd_free_pick[s] && rd_finished_q[s] && !rd_pending_q[s];
  end

  for (genvar s = 0; s < MAX_READ_TRACKERS; s++) begin : g_rd_port
    if (s < N) begin : g_built
      assign rd_free_port[s] = !rd_valid_q[s];
      assign rd_pending_port[s] = rd_pending_q[s];
      assign rd_release_port[s] = rd_release[s];
      assign rd_line_port[s] = rd_line_q[s];
    end else begin : g_absent
      assign rd_free_port[s] = 1'b0;
      assign rd_pending_port[s] = 1'b0;
      assign rd_release_port[s] = 1'b0;
      assign rd_line_port[s] = '0;
    end
  end

  always_comb begin
    rd_done_valid = |rd_finish;
    rd_done_slot  = '0;
    rd_done_id    = '0;
    for (int s = N - 1; s >= 0; s--) begin
      if (rd_finish[s]) begin
        rd_done_slot = READ_SLOT_W'(s);
        rd_done_id   = rd_id_q[s];
      end
    end
  end

  for (genvar w = 0; w < NUM_WRITE_TRACKERS; w++) begin : g_wr
    assign wr_done[w] = wr_done_pick[w] && wr_pending_q[w];
    assign wr_free_now[w] = wr_free_pick[w] && wr_valid_q[w] && !wr_pending_q[w];
  end

  trk_cfg_t trk_cfg;

  bm_trk_cfg u_cfg (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cfg_i    (cfg_i),
      .trk_cfg_o(trk_cfg)
  );

  bm_trk_intake #(
      .NUM_READ_TRACKERS(N)
  ) u_intake (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .s_axi_awvalid_i      (s_axi_awvalid_i),
      .s_axi_awready_o      (s_axi_awready),
      .s_axi_awid_i         (s_axi_awid_i),
      .s_axi_awaddr_i       (s_axi_awaddr_i),
      .s_axi_awlen_i        (s_axi_awlen_i),
      .s_axi_awsize_i       (s_axi_awsize_i),
      .s_axi_awburst_i      (s_axi_awburst_i),
      .s_axi_awlock_i       (1'b0),
      .s_axi_awcache_i      (4'h0),
      .s_axi_awprot_i       (3'h0),
      .s_axi_awqos_i        (4'h0),
      .s_axi_arvalid_i      (s_axi_arvalid_i),
      .s_axi_arready_o      (s_axi_arready),
      .s_axi_arid_i         (s_axi_arid_i),
      .s_axi_araddr_i       (s_axi_araddr_i),
      .s_axi_arlen_i        (s_axi_arlen_i),
      .s_axi_arsize_i       (s_axi_arsize_i),
      .s_axi_arburst_i      (s_axi_arburst_i),
      .s_axi_arlock_i       (1'b0),
      .s_axi_arcache_i      (4'h0),
      .s_axi_arprot_i       (3'h0),
      .s_axi_arqos_i        (4'h0),
      .cfg_i                (trk_cfg),
      .ctrl_trk_accept_i    (ctrl_trk_accept_i),
      .rd_free_i            (rd_free_port),
      .rd_active_line_i     (rd_line_port),
      .rd_pending_i         (rd_pending_port),
      .wr_free_i            (~wr_valid_q),
      .wr_active_line_i     (wr_line_q),
      .wr_pending_i         (wr_pending_q),
      .rd_release_i         (rd_release_port),
      .wr_done_i            (wr_done),
      .rd_done_valid_i      (rd_done_valid),
      .rd_done_slot_i       (rd_done_slot),
      .rd_done_id_i         (rd_done_id),
      .rd_alloc_valid_o     (rd_alloc_valid),
      .rd_alloc_slot_o      (rd_alloc_slot),
      .rd_alloc_req_o       (rd_alloc_req),
      .rd_alloc_dep_o       (rd_alloc_dep),
      .rd_alloc_pred_valid_o(rd_alloc_pred_valid),
      .rd_alloc_pred_slot_o (rd_alloc_pred_slot),
      .wr_alloc_valid_o     (wr_alloc_valid),
      .wr_alloc_slot_o      (wr_alloc_slot),
      .wr_alloc_req_o       (wr_alloc_req),
      .wr_alloc_dep_o       (wr_alloc_dep),
      .intake_load_o        (intake_load)
  );

  // The unit clock gate may close whenever no intake register loads, so the ready outputs must
  // hold in the cycle after such a cycle. Reset counts as a load.
  logic intake_load_q;
  logic arready_q;
  logic awready_q;

  always_ff @(posedge clk_i) begin
    intake_load_q <= intake_load || !rst_ni;
    arready_q <= s_axi_arready;
    awready_q <= s_axi_awready;
  end

  logic [  2:0] rd_alloc_index;
  logic [N-1:0] same_id_open;
  assign rd_alloc_index = rd_alloc_slot[2:0];

  always_comb begin
    for (int s = 0; s < N; s++) begin
      same_id_open[s] = rd_valid_q[s] && !rd_finished_q[s] && !rd_finish[s]
          && rd_id_q[s] == s_axi_arid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      rd_pending_q <= '0;
      rd_finished_q <= '0;
      for (int t = 0; t < N; t++) rd_older_q[t] <= '0;
      wr_valid_q   <= '0;
      wr_pending_q <= '0;
    end else begin
      rd_valid_q <= rd_valid_q & ~rd_free_now;
      rd_pending_q <= rd_pending_q & ~rd_release;
      rd_finished_q <= rd_finished_q | rd_finish;
      wr_valid_q <= wr_valid_q & ~wr_free_now;
      wr_pending_q <= wr_pending_q & ~wr_done;
      // a reused slot is younger than every read still open
      if (rd_alloc_valid) begin
        for (int t = 0; t < N; t++) rd_older_q[t][rd_alloc_index] <= 1'b0;
        rd_older_q[rd_alloc_index] <= same_id_open;
        rd_valid_q[rd_alloc_index] <= 1'b1;
        rd_pending_q[rd_alloc_index] <= rd_alloc_req.kind == TRK_PROTECTED;
        rd_finished_q[rd_alloc_index] <= 1'b0;
      end
      if (wr_alloc_valid) begin
        wr_valid_q[wr_alloc_slot]   <= 1'b1;
        wr_pending_q[wr_alloc_slot] <= wr_alloc_req.kind == TRK_PROTECTED;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_alloc_valid) begin
      rd_line_q[rd_alloc_index] <= rd_alloc_req.addr[AXI_ADDR_W-1:LINE_OFFSET_W];
      rd_id_q[rd_alloc_index]   <= rd_alloc_req.id;
    end
    if (wr_alloc_valid) begin
      wr_line_q[wr_alloc_slot] <= wr_alloc_req.addr[AXI_ADDR_W-1:LINE_OFFSET_W];
    end
  end

  // Environment: a configuration held still, two IDs and lines that collide often
  // The proof starts in reset
  logic past_valid_q;
  initial past_valid_q = 1'b0;
  always_ff @(posedge clk_i) past_valid_q <= 1'b1;

  always_comb begin
    assume (rst_ni == past_valid_q);
    assume (cfg_i.region_log2 == 6'd26);
    assume (cfg_i.region_base == 40'h00_4000_0000);
    assume (cfg_i.meta_base == 40'h00_8000_0000);
    assume (cfg_i.tree_depth == 4'd5);
    assume (!cfg_i.fail);
    assume (s_axi_arid_i < 6'd2);
    assume (s_axi_awid_i < 6'd2);
    assume (s_axi_araddr_i[AXI_ADDR_W-1:LINE_OFFSET_W+1] == 33'h0_8000_0000
            || s_axi_araddr_i[AXI_ADDR_W-1:LINE_OFFSET_W+1] == 33'h1_0000_0000);
    assume (s_axi_awaddr_i[AXI_ADDR_W-1:LINE_OFFSET_W+1] == 33'h0_8000_0000
            || s_axi_awaddr_i[AXI_ADDR_W-1:LINE_OFFSET_W+1] == 33'h1_0000_0000);
  end

  cfg_t cfg_q;
  always_ff @(posedge clk_i) cfg_q <= cfg_i;

  always_comb begin
    if (past_valid_q) assume (cfg_i == cfg_q);
  end

  // Open reads and the youngest one of IDs 0 and 1
  logic [N-1:0] open_of_id[2];
  logic [READ_SLOT_W-1:0] youngest_of_id[2];

  always_comb begin
    for (int id = 0; id < 2; id++) begin
      for (int s = 0; s < N; s++) begin
        open_of_id[id][s] = rd_valid_q[s] && !rd_finished_q[s] && rd_id_q[s] == S_ID_W'(id);
      end
      youngest_of_id[id] = '0;
      for (int s = 0; s < N; s++) begin
        logic younger_exists;
        younger_exists = 1'b0;
        for (int t = 0; t < N; t++) begin
          if (open_of_id[id][t] && rd_older_q[t][s]) younger_exists = 1'b1;
        end
        if (open_of_id[id][s] && !younger_exists) youngest_of_id[id] = READ_SLOT_W'(s);
      end
    end
  end

  // Expected dependencies
  logic [NUM_WRITE_TRACKERS-1:0] older_writes_of_read;
  logic [NUM_WRITE_TRACKERS-1:0] older_writes_of_write;
  logic [N-1:0] older_reads_of_write;
  logic youngest_found;
  logic [READ_SLOT_W-1:0] youngest_slot;

  always_comb begin
    for (int w = 0; w < NUM_WRITE_TRACKERS; w++) begin
      older_writes_of_read[w] = wr_pending_q[w] && !wr_done[w]
          && wr_line_q[w] == s_axi_araddr_i[AXI_ADDR_W-1:LINE_OFFSET_W];
      older_writes_of_write[w] = wr_pending_q[w] && !wr_done[w]
          && wr_line_q[w] == s_axi_awaddr_i[AXI_ADDR_W-1:LINE_OFFSET_W];
    end
    if (wr_alloc_valid && wr_alloc_req.kind == TRK_PROTECTED
        && s_axi_awaddr_i[AXI_ADDR_W-1:LINE_OFFSET_W] == s_axi_araddr_i[AXI_ADDR_W-1:LINE_OFFSET_W])
    begin
      older_writes_of_read[wr_alloc_slot] = 1'b1;
    end
    for (int s = 0; s < N; s++) begin
      older_reads_of_write[s] = rd_pending_q[s] && !rd_release[s]
          && rd_line_q[s] == s_axi_awaddr_i[AXI_ADDR_W-1:LINE_OFFSET_W];
    end
    // the youngest open read of the ID is older than no other open one
    youngest_found = 1'b0;
    youngest_slot  = '0;
    for (int s = 0; s < N; s++) begin
      logic younger_exists;
      younger_exists = 1'b0;
      for (int t = 0; t < N; t++) begin
        if (same_id_open[t] && rd_older_q[t][s]) younger_exists = 1'b1;
      end
      if (same_id_open[s] && !younger_exists) begin
        youngest_found = 1'b1;
        youngest_slot  = READ_SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // exactly one tracker per accepted request, and only a free one
      assert (rd_alloc_valid == (s_axi_arvalid_i && s_axi_arready));
      assert (wr_alloc_valid == (s_axi_awvalid_i && s_axi_awready));
      assert (!rd_alloc_valid || (rd_alloc_slot < READ_SLOT_W'(N)) && !rd_valid_q[rd_alloc_index]);
      assert (!wr_alloc_valid || !wr_valid_q[wr_alloc_slot]);

      // ready held while the gate may be closed
      if (past_valid_q && !intake_load_q) begin
        assert (s_axi_arready == arready_q);
        assert (s_axi_awready == awready_q);
      end

      // same-line order
      if (rd_alloc_valid) begin
        assert (rd_alloc_dep[DEP_WRITE_BASE-1:0] == '0);
        assert (rd_alloc_req.kind != TRK_PROTECTED
                || rd_alloc_dep[DEP_WRITE_BASE+:NUM_WRITE_TRACKERS] == older_writes_of_read);
      end
      if (wr_alloc_valid && wr_alloc_req.kind == TRK_PROTECTED) begin
        assert (wr_alloc_dep[N-1:0] == older_reads_of_write);
        assert (wr_alloc_dep[DEP_WRITE_BASE+:NUM_WRITE_TRACKERS] == older_writes_of_write);
      end

`ifdef CHECK_ID_ORDER
      // the abstract read side orders the open reads of an ID totally
      for (int s = 0; s < N; s++) begin
        if (rd_valid_q[s] && !rd_finished_q[s]) assert (rd_id_q[s] < S_ID_W'(2));
        for (int t = 0; t < N; t++) begin
          if (rd_valid_q[s] && !rd_finished_q[s] && rd_valid_q[t] && !rd_finished_q[t]
              && rd_id_q[s] == rd_id_q[t]) begin
            assert ((s == t) ? !rd_older_q[s][t] : (rd_older_q[s][t] != rd_older_q[t][s]));
          end
        end
      end

      // the intake's youngest read of each ID matches the abstract read side
      for (int id = 0; id < 2; id++) begin
        assert (u_intake.tail_valid_q[id] == (|open_of_id[id]));
        assert (!(|open_of_id[id]) || u_intake.tail_slot_q[id] == youngest_of_id[id]);
      end

      // response order within an ID
      if (rd_alloc_valid) begin
        assert (rd_alloc_pred_valid == youngest_found);
        assert (!youngest_found || rd_alloc_pred_slot == youngest_slot);
      end
`endif
    end
  end

endmodule
