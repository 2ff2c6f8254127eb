// AXI memory model: random ready, random latency, same-ID order, no read interleaving
module mem_port_axi_mem
  import bm_pkg::*;
  import mem_port_tb_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  int unsigned                  ready_percent,
    input  int unsigned                  valid_percent,
    input  int unsigned                  latency_min,
    input  int unsigned                  latency_max,
    input  logic                         m_axi_awvalid,
    output logic                         m_axi_awready,
    input  logic        [    M_ID_W-1:0] m_axi_awid,
    input  logic        [AXI_ADDR_W-1:0] m_axi_awaddr,
    input  logic        [ AXI_LEN_W-1:0] m_axi_awlen,
    input  logic                         m_axi_wvalid,
    output logic                         m_axi_wready,
    input  logic        [AXI_DATA_W-1:0] m_axi_wdata,
    input  logic        [AXI_STRB_W-1:0] m_axi_wstrb,
    input  logic                         m_axi_wlast,
    output logic                         m_axi_bvalid,
    input  logic                         m_axi_bready,
    output logic        [    M_ID_W-1:0] m_axi_bid,
    output logic        [           1:0] m_axi_bresp,
    input  logic                         m_axi_arvalid,
    output logic                         m_axi_arready,
    input  logic        [    M_ID_W-1:0] m_axi_arid,
    input  logic        [AXI_ADDR_W-1:0] m_axi_araddr,
    input  logic        [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic                         m_axi_rvalid,
    input  logic                         m_axi_rready,
    output logic        [    M_ID_W-1:0] m_axi_rid,
    output logic        [AXI_DATA_W-1:0] m_axi_rdata,
    output logic        [           1:0] m_axi_rresp,
    output logic                         m_axi_rlast
);

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } w_beat_t;

  longint cycle;
  mem_cmd_t read_pending[$];
  mem_cmd_t write_addr_queue[$];
  mem_cmd_t write_pending[$];
  w_beat_t w_beats[$];
  int unsigned w_lasts;
  mem_cmd_t read_current;
  bit read_active;
  int unsigned read_beat;
  mem_cmd_t write_current;
  bit write_active;

  int unsigned w_errors;
  int unsigned w_bursts_checked;
  int unsigned r_bursts;
  int unsigned b_count;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic longint due_time();
    return cycle + longint'($urandom_range(latency_max, latency_min));
  endfunction

  // Index of the first command whose time has come and that has no older one of its ID
  function automatic int eligible(ref mem_cmd_t queue[$]);
    for (int i = 0; i < queue.size(); i++) begin
      bit blocked;
      blocked = 0;
      for (int j = 0; j < i; j++) begin
        if (queue[j].id == queue[i].id) begin
          blocked = 1;
        end
      end
      if (!blocked && queue[i].due <= cycle) begin
        return i;
      end
    end
    return -1;
  endfunction

  task automatic match_write_bursts();
    while (write_addr_queue.size() > 0 && w_lasts > 0) begin
      mem_cmd_t cmd;
      int unsigned beats;
      cmd   = write_addr_queue.pop_front();
      beats = 0;
      forever begin
        w_beat_t beat;
        beat = w_beats.pop_front();
        if (beat.data !== write_data(
                cmd.addr, cmd.id, beats
            ) || beat.strb !== write_strb(
                cmd.addr, cmd.id, beats
            )) begin
          w_errors++;
          $error("memory: W beat %0d of AW id %02h addr %h carries wrong data or strobes", beats,
                 cmd.id, cmd.addr);
        end
        beats++;
        if (beat.last) begin
          break;
        end
      end
      w_lasts--;
      if (beats != int'(cmd.len) + 1) begin
        w_errors++;
        $error("memory: AW id %02h addr %h len %0d got a W burst of %0d beats", cmd.id, cmd.addr,
               cmd.len, beats);
      end
      w_bursts_checked++;
      cmd.due = due_time();
      write_pending.push_back(cmd);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      read_pending.delete();
      write_addr_queue.delete();
      write_pending.delete();
      w_beats.delete();
      w_lasts = 0;
      read_active = 0;
      write_active = 0;
      m_axi_arready <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      cycle++;

      // Requests
      if (m_axi_arvalid && m_axi_arready) begin
        read_pending.push_back('{id: m_axi_arid, addr: m_axi_araddr, len: m_axi_arlen,
                               due: due_time()});
      end
      if (m_axi_awvalid && m_axi_awready) begin
        write_addr_queue.push_back('{id: m_axi_awid, addr: m_axi_awaddr, len: m_axi_awlen,
                                   due: 0});
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_beats.push_back('{data: m_axi_wdata, strb: m_axi_wstrb, last: m_axi_wlast});
        if (m_axi_wlast) begin
          w_lasts++;
        end
      end
      match_write_bursts();

      m_axi_arready <= chance(ready_percent);
      m_axi_awready <= chance(ready_percent);
      m_axi_wready  <= chance(ready_percent);

      // Read data, one burst at a time
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rlast) begin
          read_active = 0;
          r_bursts++;
        end else begin
          read_beat++;
        end
      end
      if (!(m_axi_rvalid && !m_axi_rready)) begin
        if (!read_active) begin
          int index;
          index = eligible(read_pending);
          if (index >= 0) begin
            read_current = read_pending[index];
            read_pending.delete(index);
            read_active = 1;
            read_beat   = 0;
          end
        end
        if (read_active && chance(valid_percent)) begin
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= read_current.id;
          m_axi_rdata <= read_data(read_current.addr, read_current.id, read_beat);
          m_axi_rresp <= read_resp(read_current.addr, read_beat);
          m_axi_rlast <= (read_beat == int'(read_current.len));
        end else begin
          m_axi_rvalid <= 1'b0;
          m_axi_rid <= 'x;
          m_axi_rdata <= 'x;
          m_axi_rlast <= 1'bx;
        end
      end

      // Write responses
      if (m_axi_bvalid && m_axi_bready) begin
        write_active = 0;
        b_count++;
      end
      if (!(m_axi_bvalid && !m_axi_bready)) begin
        if (!write_active) begin
          int index;
          index = eligible(write_pending);
          if (index >= 0) begin
            write_current = write_pending[index];
            write_pending.delete(index);
            write_active = 1;
          end
        end
        if (write_active && chance(valid_percent)) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= write_current.id;
          m_axi_bresp <= write_resp(write_current.addr);
        end else begin
          m_axi_bvalid <= 1'b0;
          m_axi_bid <= 'x;
        end
      end
    end
  end

  function automatic bit idle();
    return read_pending.size() == 0 && write_addr_queue.size() == 0 && write_pending.size() == 0
        && w_beats.size() == 0 && !read_active && !write_active;
  endfunction

endmodule
