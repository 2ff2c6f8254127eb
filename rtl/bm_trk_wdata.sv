// Data path of the write trackers. Upstream W beats are taken in AW order into the write buffer,
// a row of 16 bytes with its strobes per line beat, or are streamed to the memory port for
// pass-through writes. A cipher job reads the write buffer, the old line and its pads and the new
// pads of one tracker, merges and encrypts the line beat by beat, and sends each ciphertext beat
// both to tag generation and into the ciphertext buffer, from which the downstream W beats leave.
module bm_trk_wdata
  import bm_pkg::*;
  import bm_trk_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   cfg_fail_i,
    input  logic                                   wipe_valid_i,
    input  logic          [        WIPE_ROW_W-1:0] wipe_row_i,
    // allocation, in AW order
    input  logic                                   wr_alloc_valid_i,
    input  logic          [      WRITE_SLOT_W-1:0] wr_alloc_slot_i,
    input  trk_req_t                               wr_alloc_req_i,
    // upstream W
    input  logic                                   s_axi_wvalid_i,
    output logic                                   s_axi_wready_o,
    input  logic          [        AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic          [        AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                                   s_axi_wlast_i,
    // line status per tracker
    output logic          [NUM_WRITE_TRACKERS-1:0] w_done_o,
    output beat_mask_t    [NUM_WRITE_TRACKERS-1:0] row_full_o,
    // old line beats and pads
    input  logic                                   mem_data_r_valid_i,
    input  dn_r_t                                  mem_data_r_i,
    input  logic                                   pad_wr_valid_i,
    input  pad_rsp_t                               pad_wr_rsp_i,
    // cipher jobs
    input  logic                                   job_valid_i,
    input  logic          [      WRITE_SLOT_W-1:0] job_slot_i,
    input  line_addr_t                             job_line_i,
    input  line_ctr_t                              job_ctr_i,
    input  logic                                   job_zero_i,
    output logic                                   job_ready_o,
    output logic                                   job_done_valid_o,
    output logic          [      WRITE_SLOT_W-1:0] job_done_slot_o,
    // tag generation
    output logic                                   wr_mac_gen_valid_o,
    output mac_gen_beat_t                          wr_mac_gen_beat_o,
    input  logic                                   mac_wr_gen_ready_i,
    // downstream AW (observed) and W
    input  logic                                   trk_mem_aw_valid_i,
    input  dn_aw_t                                 trk_mem_aw_i,
    input  logic                                   mem_trk_aw_ready_i,
    output logic                                   trk_mem_w_valid_o,
    output dn_w_t                                  trk_mem_w_o,
    input  logic                                   mem_trk_w_ready_i
);

  localparam int unsigned ROW_W = WRITE_SLOT_W + BEAT_W;
  localparam int unsigned ROWS = NUM_WRITE_TRACKERS * BEATS_PER_LINE;
  localparam int unsigned MAX_BURST_BEATS = 2 ** AXI_LEN_W;
  localparam int unsigned CREDIT_W = $clog2(NUM_WRITE_TRACKERS * MAX_BURST_BEATS + 1);
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);
  localparam int unsigned ORDER_COUNT_W = $clog2(NUM_WRITE_TRACKERS + 1);
  localparam int unsigned LANE_W = $clog2(AXI_STRB_W);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_LINE - 1);

  typedef struct packed {
    logic [WRITE_SLOT_W-1:0] slot;
    trk_kind_e kind;
    logic [LINE_OFFSET_W-1:0] offset;
    logic [AXI_LEN_W-1:0] len;
    logic [AXI_SIZE_W-1:0] size;
    axi_burst_e burst;
    logic revisit;
  } burst_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } w_beat_t;

  typedef struct packed {
    logic [WRITE_SLOT_W-1:0] slot;
    logic pass;
  } w_owner_t;

  function automatic logic in_write_range(chk_slot_t slot);
    return (slot >= CHK_SLOT_W'(CHK_SLOT_WRITE_BASE)) && (slot < CHK_SLOT_W'(CHK_SLOT_REENC_BASE));
  endfunction

  // Bytes of one beat taken from a where its strobe is set, else from b
  function automatic logic [AXI_DATA_W-1:0] lane_merge(
      logic [AXI_DATA_W-1:0] a, logic [AXI_DATA_W-1:0] b, logic [AXI_STRB_W-1:0] strb);
    logic [AXI_DATA_W-1:0] merged;
    for (int k = 0; k < AXI_STRB_W; k++) begin
      merged[8*k+:8] = strb[k] ? a[8*k+:8] : b[8*k+:8];
    end
    return merged;
  endfunction

  // AW order of the W channel

  burst_t alloc_burst;
  logic [12:0] alloc_bytes;
  logic burst_head_valid;
  burst_t burst_head;
  logic burst_pop;
  logic [ORDER_COUNT_W-1:0] unused_burst_count;
  logic unused_burst_push_ready;

  assign alloc_bytes = burst_bytes(wr_alloc_req_i.len, wr_alloc_req_i.size);

  // A WRAP burst that starts inside a line beat comes back to that beat at its end, so the
  // first run of bytes is held aside and written together with the last one.
  assign alloc_burst = '{
          slot: wr_alloc_slot_i,
          kind: wr_alloc_req_i.kind,
          offset: wr_alloc_req_i.addr[LINE_OFFSET_W-1:0],
          len: wr_alloc_req_i.len,
          size: wr_alloc_req_i.size,
          burst: wr_alloc_req_i.burst,
          revisit:
          (
          wr_alloc_req_i.burst == AXI_BURST_WRAP
          ) && (
          alloc_bytes > 13'(AXI_STRB_W)
          ) && (
          wr_alloc_req_i.addr[LANE_W-1:0] != '0
          )
      };

  bm_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(NUM_WRITE_TRACKERS)
  ) u_burst_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wr_alloc_valid_i),
      .push_data_i (alloc_burst),
      .push_ready_o(unused_burst_push_ready),
      .pop_valid_o (burst_head_valid),
      .pop_data_o  (burst_head),
      .pop_ready_i (burst_pop),
      .count_o     (unused_burst_count)
  );

  // Upstream W beats

  logic w_push;
  logic skid_valid;
  w_beat_t skid_head;
  logic skid_pop;
  logic [SKID_COUNT_W-1:0] skid_count;
  logic [SKID_COUNT_W-1:0] skid_count_next;
  logic unused_skid_push_ready;
  logic [CREDIT_W-1:0] credit_q;
  logic [CREDIT_W-1:0] credit_next;
  logic wready_q;
  logic wready_next;

  assign w_push = s_axi_wvalid_i && wready_q;

  bm_fifo #(
      .WIDTH($bits(w_beat_t)),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(w_push),
      .push_data_i (w_beat_t'{data: s_axi_wdata_i, strb: s_axi_wstrb_i}),
      .push_ready_o(unused_skid_push_ready),
      .pop_valid_o (skid_valid),
      .pop_data_o  (skid_head),
      .pop_ready_i (skid_pop),
      .count_o     (skid_count)
  );

  // Beats still owed by accepted AWs; WREADY stays low without one so no beat runs ahead of its AW
  assign credit_next = credit_q
      + (wr_alloc_valid_i ? CREDIT_W'(wr_alloc_req_i.len) + CREDIT_W'(1) : '0)
      - CREDIT_W'(w_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else if (wr_alloc_valid_i || w_push) begin
      credit_q <= credit_next;
    end
  end

  assign skid_count_next = skid_count + SKID_COUNT_W'(w_push) - SKID_COUNT_W'(skid_pop);
  assign wready_next = (skid_count_next < SKID_COUNT_W'(SKID_DEPTH)) && (credit_next != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wready_q <= 1'b0;
    end else if (wready_next != wready_q) begin
      wready_q <= wready_next;
    end
  end

  assign s_axi_wready_o = wready_q;

  // Beat address within the line

  logic beat_valid;
  logic beat_last;
  logic beat_take;
  logic [AXI_LEN_W-1:0] beat_count_q;
  logic [LINE_OFFSET_W-1:0] offset_q;
  logic [LINE_OFFSET_W-1:0] beat_offset;
  logic [LINE_OFFSET_W:0] size_bytes;
  logic [LINE_OFFSET_W-1:0] size_mask;
  logic [LINE_OFFSET_W-1:0] wrap_mask;
  logic [LINE_OFFSET_W-1:0] aligned_offset;
  logic [LINE_OFFSET_W-1:0] next_offset;
  logic [LANE_W-1:0] lane_low;
  logic [LANE_W-1:0] lane_high;
  logic [AXI_STRB_W-1:0] lane_mask;
  logic [BEAT_W-1:0] row_beat;
  logic run_end;
  logic pass_take;

  assign beat_valid = skid_valid && burst_head_valid;
  assign beat_last = (beat_count_q == burst_head.len);
  assign beat_offset = (beat_count_q == '0) ? burst_head.offset : offset_q;

  assign size_bytes = (LINE_OFFSET_W + 1)'(1) << burst_head.size;
  assign size_mask = LINE_OFFSET_W'(size_bytes - 1'b1);
  assign wrap_mask = LINE_OFFSET_W'(burst_bytes(burst_head.len, burst_head.size) - 13'd1);
  assign aligned_offset = beat_offset & ~size_mask;

  always_comb begin
    case (burst_head.burst)
      AXI_BURST_INCR: next_offset = aligned_offset + LINE_OFFSET_W'(size_bytes);
      AXI_BURST_WRAP:
      next_offset = (beat_offset & ~wrap_mask)
          | ((beat_offset + LINE_OFFSET_W'(size_bytes)) & wrap_mask);
      default: next_offset = beat_offset;
    endcase
  end

  assign lane_low = beat_offset[LANE_W-1:0];
  assign lane_high = aligned_offset[LANE_W-1:0] | size_mask[LANE_W-1:0];

  assign lane_mask = ({AXI_STRB_W{1'b1}} << lane_low)
      & ({AXI_STRB_W{1'b1}} >> (LANE_W'(AXI_STRB_W - 1) - lane_high));

  assign row_beat = beat_offset[LINE_OFFSET_W-1:LANE_W];
  assign run_end = beat_last || (next_offset[LINE_OFFSET_W-1:LANE_W] != row_beat);

  // Protected and refused beats never wait; pass-through beats wait for the downstream W channel
  assign beat_take = beat_valid && ((burst_head.kind != TRK_PASS) || pass_take);
  assign skid_pop = beat_take;
  assign burst_pop = beat_take && beat_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_count_q <= '0;
    end else if (beat_take) begin
      beat_count_q <= beat_last ? '0 : beat_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      offset_q <= next_offset;
    end
  end

  // Row gathering

  logic protected_take;
  logic [AXI_STRB_W-1:0] beat_strb;
  logic gather_live_q;
  logic [AXI_DATA_W-1:0] gather_data_q;
  logic [AXI_STRB_W-1:0] gather_strb_q;
  logic [AXI_DATA_W-1:0] gather_data;
  logic [AXI_STRB_W-1:0] gather_strb;
  logic first_run_q;
  logic in_first_run;
  logic hold_first;
  logic [AXI_DATA_W-1:0] first_data_q;
  logic [AXI_STRB_W-1:0] first_strb_q;
  logic row_write;
  logic [ROW_W-1:0] row_addr;
  logic [AXI_DATA_W-1:0] row_data;
  logic [AXI_STRB_W-1:0] row_strb;

  assign protected_take = beat_take && (burst_head.kind == TRK_PROTECTED);
  assign beat_strb = skid_head.strb & lane_mask;

  assign gather_strb = (gather_live_q ? gather_strb_q : '0) | beat_strb;
  assign gather_data = lane_merge(skid_head.data, gather_data_q, beat_strb);

  assign in_first_run = (beat_count_q == '0) || first_run_q;
  assign hold_first = burst_head.revisit && in_first_run && !beat_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_live_q <= 1'b0;
      first_run_q   <= 1'b0;
    end else if (protected_take) begin
      gather_live_q <= !run_end;
      first_run_q   <= in_first_run && !run_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (protected_take && !run_end) begin
      gather_data_q <= gather_data;
      gather_strb_q <= gather_strb;
    end
  end

  always_ff @(posedge clk_i) begin
    if (protected_take && run_end && hold_first) begin
      first_data_q <= gather_data;
      first_strb_q <= gather_strb;
    end
  end

  assign row_write = protected_take && run_end && !hold_first;
  assign row_addr  = {burst_head.slot, row_beat};

  always_comb begin
    row_data = gather_data;
    row_strb = gather_strb;
    if (burst_head.revisit && beat_last) begin
      row_data = lane_merge(gather_data, first_data_q, gather_strb);
      row_strb = gather_strb | first_strb_q;
    end
  end

  // Per-tracker line status
  logic [NUM_WRITE_TRACKERS-1:0] w_done_q;
  beat_mask_t [NUM_WRITE_TRACKERS-1:0] row_valid_q;
  beat_mask_t [NUM_WRITE_TRACKERS-1:0] row_full_q;

  for (genvar s = 0; s < NUM_WRITE_TRACKERS; s++) begin : g_status
    logic alloc_here;
    logic row_here;
    logic last_here;

    assign alloc_here = wr_alloc_valid_i && (wr_alloc_slot_i == WRITE_SLOT_W'(s));
    assign row_here   = row_write && (burst_head.slot == WRITE_SLOT_W'(s));
    assign last_here  = beat_take && beat_last && (burst_head.slot == WRITE_SLOT_W'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        w_done_q[s] <= 1'b0;
      end else if (alloc_here || last_here) begin
        w_done_q[s] <= !alloc_here;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_valid_q[s] <= '0;
        row_full_q[s]  <= '0;
      end else if (alloc_here) begin
        row_valid_q[s] <= '0;
        row_full_q[s]  <= '0;
      end else if (row_here) begin
        row_valid_q[s][row_beat] <= 1'b1;
        row_full_q[s][row_beat]  <= &row_strb;
      end
    end
  end

  assign w_done_o   = w_done_q;
  assign row_full_o = row_full_q;

  // Buffers

  logic cipher_issue;
  logic [ROW_W-1:0] cipher_read_addr;
  logic [AXI_DATA_W-1:0] write_data;
  logic [AXI_STRB_W-1:0] write_strb;
  logic [AXI_DATA_W-1:0] old_data;
  logic [AXI_DATA_W-1:0] old_pad;
  logic [AXI_DATA_W-1:0] new_pad;
  logic old_write;
  logic pad_write;
  logic [ROW_W-1:0] old_addr;
  logic [ROW_W-1:0] pad_addr;
  logic cipher_write;
  logic [ROW_W-1:0] cipher_write_addr;
  logic [AXI_DATA_W-1:0] cipher;
  logic w_read;
  logic [ROW_W-1:0] w_read_addr;
  logic [AXI_DATA_W-1:0] w_read_data;

  // A wipe writes zeros over every buffer. It runs only while no request is in flight, so it
  // meets no other write.
  logic wipe_write;
  logic [ROW_W-1:0] wipe_addr;

  assign wipe_write = wipe_valid_i && (wipe_row_i < WIPE_ROW_W'(ROWS));
  assign wipe_addr  = ROW_W'(wipe_row_i);

  bm_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(AXI_DATA_W)
  ) u_write_data (
      .clk_i         (clk_i),
      .read_enable_i (cipher_issue),
      .read_addr_i   (cipher_read_addr),
      .rdata_o       (write_data),
      .write_enable_i(row_write || wipe_write),
      .write_addr_i  (wipe_valid_i ? wipe_addr : row_addr),
      .wdata_i       (wipe_valid_i ? '0 : row_data)
  );

  bm_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(AXI_STRB_W)
  ) u_write_strb (
      .clk_i         (clk_i),
      .read_enable_i (cipher_issue),
      .read_addr_i   (cipher_read_addr),
      .rdata_o       (write_strb),
      .write_enable_i(row_write || wipe_write),
      .write_addr_i  (wipe_valid_i ? wipe_addr : row_addr),
      .wdata_i       (wipe_valid_i ? '0 : row_strb)
  );

  // Old line, straight from the downstream R channel
  assign old_write = mem_data_r_valid_i && !mem_data_r_i.pass && in_write_range(mem_data_r_i.slot);
  assign old_addr  = {mem_data_r_i.slot[WRITE_SLOT_W-1:0], mem_data_r_i.beat};

  bm_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(AXI_DATA_W)
  ) u_old_line (
      .clk_i         (clk_i),
      .read_enable_i (cipher_issue),
      .read_addr_i   (cipher_read_addr),
      .rdata_o       (old_data),
      .write_enable_i(old_write || wipe_write),
      .write_addr_i  (wipe_valid_i ? wipe_addr : old_addr),
      .wdata_i       (wipe_valid_i ? '0 : mem_data_r_i.data)
  );

  // Pads under the old counter and under the new one, kept apart because a merge needs both
  assign pad_write = pad_wr_valid_i && in_write_range(pad_wr_rsp_i.dest.slot);
  assign pad_addr  = {pad_wr_rsp_i.dest.slot[WRITE_SLOT_W-1:0], pad_wr_rsp_i.dest.beat};

  bm_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(BLOCK_W)
  ) u_old_pad (
      .clk_i         (clk_i),
      .read_enable_i (cipher_issue),
      .read_addr_i   (cipher_read_addr),
      .rdata_o       (old_pad),
      .write_enable_i(pad_write && pad_wr_rsp_i.dest.old_ctr || wipe_write),
      .write_addr_i  (wipe_valid_i ? wipe_addr : pad_addr),
      .wdata_i       (wipe_valid_i ? '0 : pad_wr_rsp_i.pad)
  );

  bm_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(BLOCK_W)
  ) u_new_pad (
      .clk_i         (clk_i),
      .read_enable_i (cipher_issue),
      .read_addr_i   (cipher_read_addr),
      .rdata_o       (new_pad),
      .write_enable_i(pad_write && !pad_wr_rsp_i.dest.old_ctr || wipe_write),
      .write_addr_i  (wipe_valid_i ? wipe_addr : pad_addr),
      .wdata_i       (wipe_valid_i ? '0 : pad_wr_rsp_i.pad)
  );

  bm_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(AXI_DATA_W)
  ) u_cipher (
      .clk_i         (clk_i),
      .read_enable_i (w_read),
      .read_addr_i   (w_read_addr),
      .rdata_o       (w_read_data),
      .write_enable_i(cipher_write || wipe_write),
      .write_addr_i  (wipe_valid_i ? wipe_addr : cipher_write_addr),
      .wdata_i       (wipe_valid_i ? '0 : cipher)
  );

  // Cipher jobs

  logic [BEAT_W-1:0] issue_beat_q;
  logic cipher_valid_q;
  logic [BEAT_W-1:0] cipher_beat_q;
  logic [WRITE_SLOT_W-1:0] cipher_slot_q;
  line_addr_t cipher_line_q;
  line_ctr_t cipher_ctr_q;
  logic cipher_zero_q;
  logic cipher_accept;
  logic [AXI_STRB_W-1:0] keep_new;
  logic [AXI_DATA_W-1:0] old_plain;
  logic [AXI_DATA_W-1:0] plain;

  // In the fail state the MAC engine takes nothing, so beats are dropped and the job still ends
  assign cipher_accept = cipher_valid_q && (mac_wr_gen_ready_i || cfg_fail_i);
  assign cipher_issue = job_valid_i && (!cipher_valid_q || cipher_accept);
  assign cipher_read_addr = {job_slot_i, issue_beat_q};
  assign job_ready_o = cipher_issue && (issue_beat_q == LAST_BEAT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_beat_q <= '0;
    end else if (cipher_issue) begin
      issue_beat_q <= issue_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cipher_valid_q <= 1'b0;
    end else if (cipher_issue || cipher_accept) begin
      cipher_valid_q <= cipher_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cipher_issue) begin
      cipher_beat_q <= issue_beat_q;
      cipher_slot_q <= job_slot_i;
      cipher_line_q <= job_line_i;
      cipher_ctr_q  <= job_ctr_i;
      cipher_zero_q <= job_zero_i;
    end
  end

  // Rows the burst never wrote carry no strobes, whatever the buffer holds
  assign keep_new = row_valid_q[cipher_slot_q][cipher_beat_q] ? write_strb : '0;
  assign old_plain = cipher_zero_q ? '0 : old_data ^ old_pad;
  assign plain = lane_merge(write_data, old_plain, keep_new);
  assign cipher = plain ^ new_pad;

  assign wr_mac_gen_valid_o = cipher_valid_q && !cfg_fail_i;
  assign wr_mac_gen_beat_o = '{
          data: cipher,
          beat: cipher_beat_q,
          kind: MAC_KIND_DATA,
          line_addr: cipher_line_q,
          major: cipher_ctr_q.major,
          minor: cipher_ctr_q.minor,
          level: '0,
          dest: CHK_SLOT_W'(CHK_SLOT_WRITE_BASE) + CHK_SLOT_W'(cipher_slot_q)
      };

  assign cipher_write = cipher_accept;
  assign cipher_write_addr = {cipher_slot_q, cipher_beat_q};

  assign job_done_valid_o = cipher_accept && (cipher_beat_q == LAST_BEAT);
  assign job_done_slot_o = cipher_slot_q;

  // Downstream W, in the order of the downstream AWs

  logic aw_fire;
  logic owner_valid;
  w_owner_t owner;
  logic owner_pop;
  logic [ORDER_COUNT_W-1:0] unused_owner_count;
  logic unused_owner_push_ready;
  logic [BEAT_W-1:0] w_beat_q;
  logic out_valid_q;
  logic out_last_q;
  logic out_take;
  logic pass_offer;

  assign aw_fire = trk_mem_aw_valid_i && mem_trk_aw_ready_i;

  bm_fifo #(
      .WIDTH($bits(w_owner_t)),
      .DEPTH(NUM_WRITE_TRACKERS)
  ) u_w_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(aw_fire),
      .push_data_i (w_owner_t'{slot: trk_mem_aw_i.slot, pass: trk_mem_aw_i.pass}),
      .push_ready_o(unused_owner_push_ready),
      .pop_valid_o (owner_valid),
      .pop_data_o  (owner),
      .pop_ready_i (owner_pop),
      .count_o     (unused_owner_count)
  );

  // Ciphertext rows are read one beat ahead into the RAM output, which holds them until taken
  assign out_take = out_valid_q && mem_trk_w_ready_i;
  assign w_read = owner_valid && !owner.pass && (!out_valid_q || out_take);
  assign w_read_addr = {owner.slot, w_beat_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_read) begin
      w_beat_q <= w_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else if (w_read || out_take) begin
      out_valid_q <= w_read;
      out_last_q  <= (w_beat_q == LAST_BEAT);
    end
  end

  // A pass-through beat goes out once its write owns the W channel and no ciphertext beat waits
  assign pass_offer = !out_valid_q && owner_valid && owner.pass && beat_valid
      && (burst_head.kind == TRK_PASS) && (burst_head.slot == owner.slot);
  assign pass_take = pass_offer && mem_trk_w_ready_i;
  assign owner_pop = (w_read && (w_beat_q == LAST_BEAT)) || (pass_take && beat_last);

  assign trk_mem_w_valid_o = out_valid_q || pass_offer;

  always_comb begin
    if (out_valid_q) begin
      trk_mem_w_o = '{data: w_read_data, strb: '1, last: out_last_q};
    end else begin
      trk_mem_w_o = '{data: skid_head.data, strb: skid_head.strb, last: beat_last};
    end
  end

  // The burst length, not WLAST, ends a burst
  logic unused_wdata_signals;
  assign unused_wdata_signals = ^{
    s_axi_wlast_i,
    wr_alloc_req_i,
    mem_data_r_i,
    unused_burst_count,
    unused_burst_push_ready,
    unused_skid_push_ready,
    unused_owner_count,
    unused_owner_push_ready,
    trk_mem_aw_i
  };

endmodule
