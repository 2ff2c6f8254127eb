// Test-plan cover points seen inside the request tracker, bound into bm_req_tracker
module bm_tracker_cover
  import bm_pkg::*;
  import bm_trk_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               rd_alloc_valid,
    input trk_req_t                           rd_alloc_req,
    input trk_dep_t                           rd_alloc_dep,
    input logic                               wr_alloc_valid,
    input logic       [     WRITE_SLOT_W-1:0] wr_alloc_slot,
    input trk_req_t                           wr_alloc_req,
    input trk_dep_t                           wr_alloc_dep,
    input logic       [MAX_READ_TRACKERS-1:0] rd_pending,
    input line_addr_t [MAX_READ_TRACKERS-1:0] rd_active_line,
    input logic                               trk_ctr_valid_o,
    input ctr_req_t                           trk_ctr_req_o,
    input logic                               ctr_trk_ready_i,
    input logic                               ctr_trk_valid_i,
    input ctr_rsp_t                           ctr_trk_rsp_i,
    input logic                               seq_trk_block_valid_i,
    input page_addr_t                         seq_trk_block_page_i
);

  localparam int unsigned PAGE_LINE_W = PAGE_OFFSET_W - LINE_OFFSET_W;

  // Same-line sequences

  logic rd_protected;
  logic wr_protected;
  logic rd_after_write;
  logic rd_beside_read;
  logic rd_same_cycle_write;
  logic wr_after_read;
  logic wr_after_write;
  logic [MAX_READ_TRACKERS-1:0] rd_same_line;

  assign rd_protected = rd_alloc_valid && rd_alloc_req.kind == TRK_PROTECTED;
  assign wr_protected = wr_alloc_valid && wr_alloc_req.kind == TRK_PROTECTED;

  for (genvar s = 0; s < MAX_READ_TRACKERS; s++) begin : g_rd_line
    assign rd_same_line[s] = rd_pending[s] &&
        rd_active_line[s] == rd_alloc_req.addr[AXI_ADDR_W-1:LINE_OFFSET_W];
  end

  assign rd_after_write = rd_protected && rd_alloc_dep[DEP_W-1:DEP_WRITE_BASE] != '0;
  assign rd_beside_read = rd_protected && rd_same_line != '0;
  assign rd_same_cycle_write = rd_protected && wr_protected &&
      rd_alloc_dep[DEP_WRITE_BASE+int'(wr_alloc_slot)];
  assign wr_after_read = wr_protected && wr_alloc_dep[DEP_WRITE_BASE-1:0] != '0;
  assign wr_after_write = wr_protected && wr_alloc_dep[DEP_W-1:DEP_WRITE_BASE] != '0;

  covergroup same_line_cg @(posedge clk_i);
    option.per_instance = 1;
    read_after_write: coverpoint rd_after_write iff (rst_ni) {bins hit = {1'b1};}
    read_beside_read: coverpoint rd_beside_read iff (rst_ni) {bins hit = {1'b1};}
    write_then_read_same_cycle: coverpoint rd_same_cycle_write iff (rst_ni) {bins hit = {1'b1};}
    write_after_read: coverpoint wr_after_read iff (rst_ni) {bins hit = {1'b1};}
    write_after_write: coverpoint wr_after_write iff (rst_ni) {bins hit = {1'b1};}
    write_after_read_and_write: coverpoint wr_after_read && wr_after_write iff (rst_ni) {
      bins hit = {1'b1};
    }
  endgroup

  // Refused requests

  covergroup refused_cg @(posedge clk_i);
    option.per_instance = 1;
    read_refused: coverpoint rd_alloc_valid && rd_alloc_req.kind == TRK_REFUSED iff (rst_ni) {
      bins hit = {1'b1};
    }
    write_refused: coverpoint wr_alloc_valid && wr_alloc_req.kind == TRK_REFUSED iff (rst_ni) {
      bins hit = {1'b1};
    }
  endgroup

  // Overflows against reads and re-encryption in flight

  page_addr_t incr_page_q[2**CHK_SLOT_W];
  page_addr_t ovf_page;
  logic ovf_answer;
  logic ovf_reads_in_flight;
  logic ovf_during_reenc_same_page;
  logic ovf_during_reenc_other_page;
  logic [MAX_READ_TRACKERS-1:0] rd_on_ovf_page;

  // The overflow answer carries only the slot, so we keep the page of every increment sent.
  always_ff @(posedge clk_i) begin
    if (trk_ctr_valid_o && ctr_trk_ready_i && trk_ctr_req_o.op == CTR_OP_INCREMENT) begin
      incr_page_q[trk_ctr_req_o.slot] <= trk_ctr_req_o.line_addr[LINE_ADDR_W-1:PAGE_LINE_W];
    end
  end

  assign ovf_answer = ctr_trk_valid_i && ctr_trk_rsp_i.overflow;
  assign ovf_page   = incr_page_q[ctr_trk_rsp_i.slot];

  for (genvar s = 0; s < MAX_READ_TRACKERS; s++) begin : g_rd_page
    assign rd_on_ovf_page[s] = rd_pending[s] &&
        rd_active_line[s][LINE_ADDR_W-1:PAGE_LINE_W] == ovf_page;
  end

  assign ovf_reads_in_flight = ovf_answer && rd_on_ovf_page != '0;
  assign ovf_during_reenc_same_page = ovf_answer && seq_trk_block_valid_i &&
      ovf_page == seq_trk_block_page_i;
  assign ovf_during_reenc_other_page = ovf_answer && seq_trk_block_valid_i &&
      ovf_page != seq_trk_block_page_i;

  covergroup overflow_cg @(posedge clk_i);
    option.per_instance = 1;
    reads_in_flight: coverpoint ovf_reads_in_flight iff (rst_ni) {bins hit = {1'b1};}
    second_same_page: coverpoint ovf_during_reenc_same_page iff (rst_ni) {bins hit = {1'b1};}
    second_other_page: coverpoint ovf_during_reenc_other_page iff (rst_ni) {bins hit = {1'b1};}
  endgroup

  same_line_cg same_line_cover = new();
  refused_cg   refused_cover = new();
  overflow_cg  overflow_cover = new();

endmodule
