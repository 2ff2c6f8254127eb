// Data and response patterns shared by the memory port testbench and its memory model
package mem_port_tb_pkg;
  import bm_pkg::*;

  typedef struct {
    logic [M_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    longint due;
  } mem_cmd_t;

  // Every beat carries its address, ID and beat number, so a beat routed to the wrong slot or
  // taken from the wrong burst shows up as a data mismatch.
  function automatic logic [AXI_DATA_W-1:0] read_data(logic [AXI_ADDR_W-1:0] addr,
                                                      logic [M_ID_W-1:0] id, int unsigned beat);
    return {addr, id, 8'(beat), 8'h5A, ~addr, addr[23:0] ^ {id, 8'(beat), 8'hC3}};
  endfunction

  function automatic logic [1:0] read_resp(logic [AXI_ADDR_W-1:0] addr, int unsigned beat);
    return (addr[9:6] == 4'hF && beat == 0) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] write_data(logic [AXI_ADDR_W-1:0] addr,
                                                       logic [M_ID_W-1:0] id, int unsigned beat);
    return {~addr, id, 8'(beat), 8'hA6, addr, addr[31:8] ^ {8'(beat), id, 8'h3C}};
  endfunction

  function automatic logic [AXI_STRB_W-1:0] write_strb(logic [AXI_ADDR_W-1:0] addr,
                                                       logic [M_ID_W-1:0] id, int unsigned beat);
    if (id[M_ID_W-1]) begin
      return '1;
    end
    return {addr[13:6] ^ 8'(beat), ~addr[13:6] ^ id};
  endfunction

  function automatic logic [1:0] write_resp(logic [AXI_ADDR_W-1:0] addr);
    return (addr[10:6] == 5'h1F) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  endfunction

endpackage
