// Response-time assertions of the request tracker, bound into bm_req_tracker
module bm_req_tracker_progress_checker
  import bm_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              s_axi_arvalid_i,
    input logic              s_axi_arready_o,
    input logic [S_ID_W-1:0] s_axi_arid_i,
    input logic              s_axi_rvalid_o,
    input logic              s_axi_rready_i,
    input logic [S_ID_W-1:0] s_axi_rid_o,
    input logic              s_axi_rlast_o,
    input logic              s_axi_awvalid_i,
    input logic              s_axi_awready_o,
    input logic [S_ID_W-1:0] s_axi_awid_i,
    input logic              s_axi_bvalid_o,
    input logic              s_axi_bready_i,
    input logic [S_ID_W-1:0] s_axi_bid_o
);

  localparam int unsigned IDS = 2 ** S_ID_W;
  localparam int unsigned READS = MAX_READ_TRACKERS;
  localparam int unsigned WRITES = NUM_WRITE_TRACKERS;
  localparam int unsigned READ_PTR_W = $clog2(READS);
  localparam int unsigned WRITE_PTR_W = $clog2(WRITES);

  // Acceptance time of every open request, oldest first per ID
  logic [31:0] time_q;
  logic [31:0] read_time_q[IDS][READS];
  logic [31:0] write_time_q[IDS][WRITES];
  logic [IDS-1:0][READ_PTR_W-1:0] read_head_q;
  logic [IDS-1:0][READ_PTR_W:0] read_count_q;
  logic [IDS-1:0][WRITE_PTR_W-1:0] write_head_q;
  logic [IDS-1:0][WRITE_PTR_W:0] write_count_q;

  logic ar_fire;
  logic aw_fire;
  logic r_last_fire;
  logic b_fire;
  logic read_late;
  logic write_late;

  assign ar_fire = s_axi_arvalid_i && s_axi_arready_o;
  assign aw_fire = s_axi_awvalid_i && s_axi_awready_o;
  assign r_last_fire = s_axi_rvalid_o && s_axi_rready_i && s_axi_rlast_o;
  assign b_fire = s_axi_bvalid_o && s_axi_bready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
      read_head_q <= '0;
      read_count_q <= '0;
      write_head_q <= '0;
      write_count_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
      for (int id = 0; id < IDS; id++) begin
        logic read_push;
        logic read_pop;
        logic write_push;
        logic write_pop;
        read_push  = ar_fire && s_axi_arid_i == S_ID_W'(id);
        read_pop   = r_last_fire && s_axi_rid_o == S_ID_W'(id) && read_count_q[id] != '0;
        write_push = aw_fire && s_axi_awid_i == S_ID_W'(id);
        write_pop  = b_fire && s_axi_bid_o == S_ID_W'(id) && write_count_q[id] != '0;
        if (read_push) begin
          read_time_q[id][READ_PTR_W'(read_head_q[id]+read_count_q[id])] <= time_q;
        end
        if (read_pop) read_head_q[id] <= read_head_q[id] + 1'b1;
        read_count_q[id] <= read_count_q[id] + read_push - read_pop;
        if (write_push) begin
          write_time_q[id][WRITE_PTR_W'(write_head_q[id]+write_count_q[id])] <= time_q;
        end
        if (write_pop) write_head_q[id] <= write_head_q[id] + 1'b1;
        write_count_q[id] <= write_count_q[id] + write_push - write_pop;
      end
    end
  end

  // The running test sets the bound from the specification's walk bounds and its own memory
  // holds
  int unsigned bound;
  assign bound = bm_tb_limit_pkg::progress_limit;

  // Reads of one ID answer in order and writes of one ID too, so each oldest is checked
  always_comb begin
    read_late  = 1'b0;
    write_late = 1'b0;
    for (int id = 0; id < IDS; id++) begin
      if (read_count_q[id] != '0 && time_q - read_time_q[id][read_head_q[id]] >= bound) begin
        read_late = 1'b1;
      end
      if (write_count_q[id] != '0
          && time_q - write_time_q[id][write_head_q[id]] >= bound) begin
        write_late = 1'b1;
      end
    end
  end

  read_answered_in_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_late)
  else $error("a read has waited %0d cycles for its last R beat", bound);

  write_answered_in_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_late)
  else $error("a write has waited %0d cycles for its B", bound);

endmodule
