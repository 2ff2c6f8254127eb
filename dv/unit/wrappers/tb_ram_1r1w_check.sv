// Random traffic and scoreboard for one bm_ram_1r1w instance
module tb_ram_1r1w_check #(
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned WIDTH  = 128,
    parameter int unsigned CYCLES = 2000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic read_enable;
  logic [ADDR_W-1:0] read_addr;
  logic [WIDTH-1:0] rdata;
  logic write_enable;
  logic [ADDR_W-1:0] write_addr;
  logic [WIDTH-1:0] wdata;

  bm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i         (clk_i),
      .read_enable_i (read_enable),
      .read_addr_i   (read_addr),
      .rdata_o       (rdata),
      .write_enable_i(write_enable),
      .write_addr_i  (write_addr),
      .wdata_i       (wdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  int reads_checked;
  int collisions;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word = '0;
    for (int unsigned filled = 0; filled < WIDTH; filled += 32) begin
      word = (word << 32) | (WIDTH + 32)'($urandom);
    end
    return word[WIDTH-1:0];
  endfunction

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
    collisions = 0;
    expected_known = 1'b0;
    read_enable = 1'b0;
    read_addr = '0;
    write_enable = 1'b0;
    write_addr = '0;
    wdata = '0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      if (expected_known) begin
        reads_checked++;
        if (rdata !== expected) begin
          errors_o++;
          if (errors_o <= 5) begin
            $display("ram_1r1w %0dx%0d: cycle %0d read data %h, expected %h", DEPTH, WIDTH, cycle,
                     rdata, expected);
          end
        end
      end

      read_enable = $urandom_range(0, 2) != 0;
      write_enable = $urandom_range(0, 1) == 1;
      read_addr = random_addr();
      write_addr = $urandom_range(0, 3) == 0 ? read_addr : random_addr();
      wdata = random_word();

      // Read first: a read of the word being written returns the old word
      @(posedge clk_i);
      if (read_enable) begin
        expected = model[read_addr];
        expected_known = written[read_addr];
        if (write_enable && write_addr == read_addr && written[read_addr]) begin
          collisions++;
        end
      end
      if (write_enable) begin
        model[write_addr]   = wdata;
        written[write_addr] = 1'b1;
      end
    end

    @(negedge clk_i);
    read_enable  = 1'b0;
    write_enable = 1'b0;
    if (reads_checked < CYCLES / 4 || collisions < 10) begin
      errors_o++;
      $display("ram_1r1w %0dx%0d: only %0d reads and %0d collisions checked", DEPTH, WIDTH,
               reads_checked, collisions);
    end
    done_o = 1'b1;
  end

endmodule
