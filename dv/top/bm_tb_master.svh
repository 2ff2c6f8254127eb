// AXI4 master on s_axi

class bm_tb_master;
  virtual bm_tb_axi_if vif;
  bm_tb_txn ar_q[$];
  bm_tb_txn aw_q[$];
  bm_tb_txn w_q[$];
  bm_tb_txn ar_cur;
  bm_tb_txn aw_cur;
  int w_beat;
  int unsigned ready_percent = 100;
  int unsigned valid_percent = 100;
  bit w_early;

  // BREADY stays low while set
  bit hold_bready;
  longint cycle;
  bit ar_fire;
  bit aw_fire;
  bit w_fire;

  function new(virtual bm_tb_axi_if bus);
    vif = bus;
  endfunction

  function void send(bm_tb_txn t);
    if (t.write) begin
      if (t.wdata.size() != int'(t.len) + 1) t.fill();
      aw_q.push_back(t);
      w_q.push_back(t);
    end else ar_q.push_back(t);
  endfunction

  // Both valids rise in the same cycle
  function void send_pair(bm_tb_txn wr, bm_tb_txn rd);
    wr.pair = 1;
    rd.pair = 1;
    send(wr);
    send(rd);
  endfunction

  function bit idle();
    return ar_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && ar_cur == null && aw_cur == null;
  endfunction

  function int unsigned pending();
    return ar_q.size() + aw_q.size() + (ar_cur != null) + (aw_cur != null);
  endfunction

  function void reset();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    ar_cur = null;
    aw_cur = null;
    w_beat = 0;
    vif.arvalid = 0;
    vif.awvalid = 0;
    vif.wvalid = 0;
    vif.rready = 0;
    vif.bready = 0;
  endfunction

  function void sample (longint now);
    cycle   = now;
    ar_fire = vif.arvalid && vif.arready;
    aw_fire = vif.awvalid && vif.awready;
    w_fire  = vif.wvalid && vif.wready;
  endfunction

  function bit draw(int unsigned percent);
    return percent >= 100 || $urandom_range(99) < percent;
  endfunction

  function void put_ar(bm_tb_txn t);
    ar_cur = t;
    vif.arvalid = 1;
    vif.arid = {2'b00, t.id};
    vif.araddr = t.addr;
    vif.arlen = t.len;
    vif.arsize = t.size;
    vif.arburst = t.burst;
    vif.arlock = t.lock;
    vif.arcache = t.cache;
    vif.arprot = t.prot;
    vif.arqos = t.qos;
  endfunction

  function void put_aw(bm_tb_txn t);
    aw_cur = t;
    vif.awvalid = 1;
    vif.awid = {2'b00, t.id};
    vif.awaddr = t.addr;
    vif.awlen = t.len;
    vif.awsize = t.size;
    vif.awburst = t.burst;
    vif.awlock = t.lock;
    vif.awcache = t.cache;
    vif.awprot = t.prot;
    vif.awqos = t.qos;
  endfunction

  function void drive();
    bit ar_free, aw_free;

    // Address channels
    if (ar_fire) begin
      ar_cur.ar_done = 1;
      ar_cur.ar_cycle = cycle;
      ar_cur = null;
      vif.arvalid = 0;
    end
    if (aw_fire) begin
      aw_cur.aw_done = 1;
      aw_cur.aw_cycle = cycle;
      aw_cur = null;
      vif.awvalid = 0;
    end
    ar_free = ar_cur == null && ar_q.size() > 0;
    aw_free = aw_cur == null && aw_q.size() > 0;
    if (ar_free && ar_q[0].gap > 0) begin
      ar_q[0].gap--;
      ar_free = 0;
    end
    if (aw_free && aw_q[0].gap > 0) begin
      aw_q[0].gap--;
      aw_free = 0;
    end
    if (ar_free && ar_q[0].pair) ar_free = aw_free && aw_q[0].pair;
    if (aw_free && aw_q[0].pair) aw_free = ar_free && ar_q[0].pair;
    if (ar_free) put_ar(ar_q.pop_front());
    if (aw_free) put_aw(aw_q.pop_front());

    // Write data in AW order
    if (w_fire) begin
      w_beat++;
      if (w_beat > int'(w_q[0].len)) begin
        void'(w_q.pop_front());
        w_beat = 0;
      end
    end
    if (!(vif.wvalid && !w_fire)) begin
      vif.wvalid = 0;
      if (w_q.size() > 0 && draw(valid_percent)) begin
        bm_tb_txn t = w_q[0];
        bit may_go = w_early;
        if (t.aw_done) may_go = cycle >= t.aw_cycle + longint'(t.w_delay);
        if (may_go) begin
          vif.wvalid = 1;
          vif.wdata  = t.wdata[w_beat];
          vif.wstrb  = t.wstrb[w_beat];
          vif.wlast  = w_beat == int'(t.len);
        end
      end
    end

    // Response channels
    vif.rready = draw(ready_percent);
    vif.bready = !hold_bready && draw(ready_percent);
  endfunction
endclass
