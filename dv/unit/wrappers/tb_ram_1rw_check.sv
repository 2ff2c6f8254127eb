// Random traffic and scoreboard for one bm_ram_1rw instance
module tb_ram_1rw_check #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 128,
    parameter int unsigned CYCLES = 2000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic enable;
  logic write;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  bm_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i   (clk_i),
      .enable_i(enable),
      .write_i (write),
      .addr_i  (addr),
      .wdata_i (wdata),
      .rdata_o (rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  int reads_checked;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word = '0;
    for (int unsigned filled = 0; filled < WIDTH; filled += 32) begin
      word = (word << 32) | (WIDTH + 32)'($urandom);
    end
    return word[WIDTH-1:0];
  endfunction

  // Half the accesses go to the ends and bank edges so reads meet recent writes
  function automatic logic [ADDR_W-1:0] random_addr();
    case ($urandom_range(
        0, 5
    ))
      0: return '0;
      1: return ADDR_W'(DEPTH - 1);
      2: return ADDR_W'(DEPTH / 2);
      default: return ADDR_W'($urandom_range(0, DEPTH - 1));
    endcase
  endfunction

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    reads_checked = 0;
    expected_known = 1'b0;
    enable = 1'b0;
    write = 1'b0;
    addr = '0;
    wdata = '0;

    // Fill a few words so early reads are known
    for (int unsigned index = 0; index < 8 && index < DEPTH; index++) begin
      @(negedge clk_i);
      enable = 1'b1;
      write  = 1'b1;
      addr   = ADDR_W'(index);
      wdata  = random_word();
      @(posedge clk_i);
      model[index]   = wdata;
      written[index] = 1'b1;
    end

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      if (expected_known) begin
        reads_checked++;
        if (rdata !== expected) begin
          errors_o++;
          if (errors_o <= 5) begin
            $display("ram_1rw %0dx%0d: cycle %0d read data %h, expected %h", DEPTH, WIDTH, cycle,
                     rdata, expected);
          end
        end
      end

      enable = $urandom_range(0, 3) != 0;
      write  = $urandom_range(0, 1) == 1;
      addr   = random_addr();
      wdata  = random_word();

      @(posedge clk_i);
      if (enable && write) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (enable) begin
        expected = model[addr];
        expected_known = written[addr];
      end
    end

    @(negedge clk_i);
    enable = 1'b0;
    if (reads_checked < CYCLES / 4) begin
      errors_o++;
      $display("ram_1rw %0dx%0d: only %0d reads checked", DEPTH, WIDTH, reads_checked);
    end
    done_o = 1'b1;
  end

endmodule
