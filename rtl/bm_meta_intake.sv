// Intake of the metadata cache: the client queues and the decision stage register. Each cycle the
// stage takes an install first, then a replay, then a client head, round robin over the clients.
// A client head that had to wait goes back to sleep in its queue until something frees. A patch
// is loaded with the line of its slot's pin, so the decision stage acts on the pinned node.
module bm_meta_intake
  import bm_pkg::*;
#(
    parameter  int unsigned SET_W    = 6,
    parameter  int unsigned POOL_W   = 4,
    localparam int unsigned MSHR_W   = $clog2(NUM_MSHRS),
    localparam int unsigned CLIENT_W = $clog2(NUM_META_CLIENTS),
    localparam int unsigned SLOT_W   = $clog2(META_PIN_SLOTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Clients
    input  logic      [NUM_META_CLIENTS-1:0] cli_cache_req_valid_i,
    input  meta_req_t                        cli_cache_req_i      [NUM_META_CLIENTS],
    output logic      [NUM_META_CLIENTS-1:0] cache_cli_req_ready_o,

    // Installs and replays waiting for the stage
    input logic       [NUM_MSHRS-1:0] mshr_done_i,
    input line_addr_t [NUM_MSHRS-1:0] mshr_line_i,
    input logic                       replay_found_i,
    input logic       [   POOL_W-1:0] replay_index_i,
    input logic       [ CLIENT_W-1:0] replay_client_i,
    input logic       [   MSHR_W-1:0] replay_mshr_i,
    input meta_req_t                  replay_req_i,

    // Pins, and the pin the stage sets this cycle
    input line_addr_t [META_PIN_SLOTS-1:0] pin_line_i,
    input logic                            pin_set_valid_i,
    input logic       [        SLOT_W-1:0] pin_set_slot_i,

    // Decision outcome
    input logic leave_i,
    input logic bounce_i,
    input logic wake_i,

    // Decision stage register
    output logic                      s1_valid_o,
    output meta_kind_e                s1_kind_o,
    output logic       [CLIENT_W-1:0] s1_client_o,
    output logic       [  POOL_W-1:0] s1_pool_o,
    output logic       [  MSHR_W-1:0] s1_mshr_o,
    output meta_req_t                 s1_req_o,

    // Tag RAM read for a client request
    output logic             load_client_o,
    output logic [SET_W-1:0] load_set_o,

    output logic busy_o
);

  localparam int unsigned REQ_W = $bits(meta_req_t);

  // Client queues

  logic [NUM_META_CLIENTS-1:0] head_valid;
  meta_req_t head_req[NUM_META_CLIENTS];
  logic [NUM_META_CLIENTS-1:0] head_pop;

  for (genvar c = 0; c < NUM_META_CLIENTS; c++) begin : g_client
    logic [REQ_W-1:0] head_bits;
    logic [1:0] count;

    bm_fifo #(
        .WIDTH(REQ_W),
        .DEPTH(2)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(cli_cache_req_valid_i[c]),
        .push_data_i (cli_cache_req_i[c]),
        .push_ready_o(cache_cli_req_ready_o[c]),
        .pop_valid_o (head_valid[c]),
        .pop_data_o  (head_bits),
        .pop_ready_i (head_pop[c]),
        .count_o     (count)
    );

    assign head_req[c] = meta_req_t'(head_bits);

    logic unused_count;
    assign unused_count = ^count;
  end

  // Stage register

  logic s1_valid_q;
  meta_kind_e s1_kind_q;
  logic [CLIENT_W-1:0] s1_client_q;
  logic [POOL_W-1:0] s1_pool_q;
  logic [MSHR_W-1:0] s1_mshr_q;
  meta_req_t s1_req_q;

  for (genvar c = 0; c < NUM_META_CLIENTS; c++) begin : g_pop
    assign head_pop[c] = leave_i && (s1_kind_q == META_KIND_REQUEST) && !bounce_i
        && (s1_client_q == CLIENT_W'(c));
  end

  // Candidates

  logic [NUM_MSHRS-1:0] install_candidates;
  logic [NUM_META_CLIENTS-1:0] client_candidates;
  logic [NUM_META_CLIENTS-1:0] sleep_q;
  logic install_found;
  logic [MSHR_W-1:0] install_index;
  logic [NUM_META_CLIENTS-1:0] client_grant;
  logic client_found;
  logic [CLIENT_W-1:0] client_index;
  logic s1_open;
  logic take_install;
  logic take_replay;
  logic take_client;
  logic s1_load;

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_install_candidate
    assign install_candidates[m] = mshr_done_i[m]
        && !(s1_valid_q && s1_kind_q == META_KIND_INSTALL && s1_mshr_q == MSHR_W'(m));
  end

  for (genvar c = 0; c < NUM_META_CLIENTS; c++) begin : g_client_candidate
    assign client_candidates[c] = head_valid[c] && !sleep_q[c]
        && !(s1_valid_q && s1_kind_q == META_KIND_REQUEST && s1_client_q == CLIENT_W'(c));
  end

  always_comb begin
    install_found = 1'b0;
    install_index = '0;
    for (int m = NUM_MSHRS - 1; m >= 0; m--) begin
      if (install_candidates[m]) begin
        install_found = 1'b1;
        install_index = MSHR_W'(m);
      end
    end
  end

  bm_rr_arb #(
      .NUM_REQS(NUM_META_CLIENTS)
  ) u_client_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (client_candidates),
      .advance_i    (take_client),
      .grant_o      (client_grant),
      .grant_index_o(client_index),
      .grant_valid_o(client_found)
  );

  // An empty stage opens only for a candidate, so its valid flop is not loaded while idle
  assign s1_open = leave_i || (!s1_valid_q && (install_found || replay_found_i || client_found));
  assign take_install = s1_open && install_found;
  assign take_replay = s1_open && !install_found && replay_found_i;
  assign take_client = s1_open && !install_found && !replay_found_i && client_found;
  assign s1_load = take_install || take_replay || take_client;

  // Patch line from the pin, forwarded when the stage pins that slot in the same cycle
  meta_req_t client_req;
  logic [SLOT_W-1:0] client_slot;

  always_comb begin
    client_req  = head_req[client_index];
    client_slot = client_req.tag[SLOT_W-1:0];
    if (client_req.op == META_OP_PATCH) begin
      client_req.line_addr = (pin_set_valid_i && pin_set_slot_i == client_slot)
          ? s1_req_q.line_addr : pin_line_i[client_slot];
    end
  end

  assign load_client_o = take_client;
  assign load_set_o = client_req.line_addr[SET_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
    end else if (s1_open) begin
      s1_valid_q <= s1_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_load) begin
      if (take_install) begin
        s1_kind_q <= META_KIND_INSTALL;
        s1_mshr_q <= install_index;
        s1_req_q <= '{
            op: META_OP_READ,
            cls: META_CLASS_MAC,
            line_addr: mshr_line_i[install_index],
            word: '0,
            wmask: '0,
            wdata: '0,
            tag: '0
        };
      end else if (take_replay) begin
        s1_kind_q <= META_KIND_REPLAY;
        s1_pool_q <= replay_index_i;
        s1_client_q <= replay_client_i;
        s1_mshr_q <= replay_mshr_i;
        s1_req_q <= replay_req_i;
      end else begin
        s1_kind_q <= META_KIND_REQUEST;
        s1_client_q <= client_index;
        s1_req_q <= client_req;
      end
    end
  end

  // Sleeping heads wake on any event that frees what they wait for
  for (genvar c = 0; c < NUM_META_CLIENTS; c++) begin : g_sleep
    logic bounce_here;
    assign bounce_here = leave_i && bounce_i && (s1_client_q == CLIENT_W'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sleep_q[c] <= 1'b0;
      end else if (flush_i || wake_i) begin
        sleep_q[c] <= 1'b0;
      end else if (bounce_here) begin
        sleep_q[c] <= 1'b1;
      end
    end
  end

  assign s1_valid_o = s1_valid_q;
  assign s1_kind_o = s1_kind_q;
  assign s1_client_o = s1_client_q;
  assign s1_pool_o = s1_pool_q;
  assign s1_mshr_o = s1_mshr_q;
  assign s1_req_o = s1_req_q;
  assign busy_o = |head_valid;

  logic unused_client_grant;
  assign unused_client_grant = ^client_grant;

endmodule
