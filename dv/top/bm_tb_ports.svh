// APB4 master and key manager

class bm_tb_apb;
  virtual bm_tb_apb_if vif;
  int unsigned timeout = 1000;
  int unsigned errors;

  function new(virtual bm_tb_apb_if bus);
    vif = bus;
  endfunction

  function void reset();
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = 0;
    vif.pwdata = 0;
    vif.pstrb = 0;
    vif.pprot = 0;
  endfunction

  task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
               output bit [31:0] rdata, output bit slverr);
    int unsigned waited = 0;
    @(posedge vif.clk);
    #1;
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    vif.pstrb = write ? strb : 4'b0;
    @(posedge vif.clk);
    #1;
    vif.penable = 1;
    forever begin
      @(negedge vif.clk);
      if (vif.pready || !vif.rst_n) break;
      if (++waited > timeout) begin
        errors++;
        $error("APB access to %h never completed", addr);
        break;
      end
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    @(posedge vif.clk);
    #1;
    reset();
  endtask

  task write(bit [11:0] addr, bit [31:0] data, output bit slverr, input bit [3:0] strb = 4'hf);
    bit [31:0] unused;
    access (1, addr, data, strb, unused, slverr);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
    access (0, addr, 0, 0, data, slverr);
  endtask

  // Checked forms for the common case
  task write_ok(bit [11:0] addr, bit [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (slverr) begin
      errors++;
      $error("APB write of %h to %h answered PSLVERR", data, addr);
    end
  endtask

  task read_ok(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    read(addr, data, slverr);
    if (slverr) begin
      errors++;
      $error("APB read of %h answered PSLVERR", addr);
    end
  endtask
endclass

class bm_tb_keys;
  virtual bm_tb_key_if vif;
  bit used[bit [255:0]];
  bit [127:0] enc;
  bit [127:0] mac;
  int unsigned timeout = 200;

  function new(virtual bm_tb_key_if bus);
    vif = bus;
  endfunction

  function void reset();
    vif.key_valid = 0;
    vif.key_enc   = 0;
    vif.key_mac   = 0;
  endfunction

  // A fresh pair every time, because a pair loaded twice would restart its seeds
  function void draw_fresh();
    do begin
      for (int w = 0; w < 4; w++) begin
        enc[32*w+:32] = $urandom();
        mac[32*w+:32] = $urandom();
      end
    end while (used.exists(
        {enc, mac}
    ));
    used[{enc, mac}] = 1;
  endfunction

  // Returns 1 when the pair was acknowledged
  task load(output bit acked);
    int unsigned waited = 0;
    draw_fresh();
    acked = 0;
    @(posedge vif.clk);
    #1;
    vif.key_valid = 1;
    vif.key_enc   = enc;
    vif.key_mac   = mac;
    forever begin
      @(negedge vif.clk);
      if (vif.key_ack) begin
        acked = 1;
        break;
      end
      if (++waited > timeout || !vif.rst_n) break;
    end
    @(posedge vif.clk);
    #1;
    reset();
  endtask
endclass
