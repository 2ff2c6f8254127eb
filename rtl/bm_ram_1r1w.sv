// Two-port RAM wrapper with one read and one write port on the same clock. Simulation uses a
// behavioural array with a registered read, and a read of the address being written returns
// the old word. In synthesis, arrays over FLOP_MAX_BITS are tiled from the ASAP7 fakeregfile
// macros with the least area, banked on the upper address bits with only the addressed bank
// enabled on each port.
module bm_ram_1r1w #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 128
) (
    input  logic                     clk_i,
    input  logic                     read_enable_i,
    input  logic [$clog2(DEPTH)-1:0] read_addr_i,
    output logic [        WIDTH-1:0] rdata_o,
    input  logic                     write_enable_i,
    input  logic [$clog2(DEPTH)-1:0] write_addr_i,
    input  logic [        WIDTH-1:0] wdata_i
);

`ifdef SYNTHESIS
  import bm_ram_pkg::*;

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned SHAPE = best_shape(PORTS_1R1W, DEPTH, WIDTH);
  localparam macro_shape_t MACRO = macro_shape(PORTS_1R1W, SHAPE);
  localparam int unsigned MACRO_DEPTH = MACRO.depth;
  localparam int unsigned MACRO_WIDTH = MACRO.width;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = ceil_div(DEPTH, MACRO_DEPTH);
  localparam int unsigned COLUMNS = ceil_div(WIDTH, MACRO_WIDTH);
  localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

  localparam bit USE_MACROS = use_macros(DEPTH, WIDTH);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
`ifdef SYNTHESIS

    logic [MACRO_ADDR_W-1:0] macro_read_addr;
    logic [MACRO_ADDR_W-1:0] macro_write_addr;
    logic [BANK_W-1:0] read_bank;
    logic [BANK_W-1:0] write_bank;
    logic [BANK_W-1:0] read_bank_q;
    logic [BANKS-1:0] bank_read_enable;
    logic [BANKS-1:0] bank_write_enable;
    logic [PADDED_W-1:0] wdata_padded;
    logic [2**BANK_W-1:0][PADDED_W-1:0] bank_rdata;

    // Bank decode
    if (BANKS > 1) begin : g_banked
      assign macro_read_addr = read_addr_i[MACRO_ADDR_W-1:0];
      assign macro_write_addr = write_addr_i[MACRO_ADDR_W-1:0];
      assign read_bank = read_addr_i[ADDR_W-1:MACRO_ADDR_W];
      assign write_bank = write_addr_i[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single
      assign macro_read_addr = MACRO_ADDR_W'(read_addr_i);
      assign macro_write_addr = MACRO_ADDR_W'(write_addr_i);
      assign read_bank = '0;
      assign write_bank = '0;
    end

    for (genvar index = 0; index < BANKS; index++) begin : g_bank_enable
      assign bank_read_enable[index]  = read_enable_i && (read_bank == BANK_W'(index));
      assign bank_write_enable[index] = write_enable_i && (write_bank == BANK_W'(index));
    end

    assign wdata_padded = PADDED_W'(wdata_i);

    // Read bank select
    always_ff @(posedge clk_i) begin
      if (read_enable_i) begin
        read_bank_q <= read_bank;
      end
    end

    assign rdata_o = bank_rdata[read_bank_q][WIDTH-1:0];

    // Bank slots past the last bank read as zero, so the mux never indexes past its end
    for (genvar index = BANKS; index < 2 ** BANK_W; index++) begin : g_unused_bank
      assign bank_rdata[index] = '0;
    end

    // Macro array
    for (genvar row = 0; row < BANKS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (SHAPE == SHAPE_RF_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (bank_read_enable[row]),
              .raddr_in (macro_read_addr),
              .rdata_out(bank_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk_i),
              .wen_in   (bank_write_enable[row]),
              .waddr_in (macro_write_addr),
              .wdata_in (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (bank_read_enable[row]),
              .raddr_in (macro_read_addr),
              .rdata_out(bank_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk_i),
              .wen_in   (bank_write_enable[row]),
              .waddr_in (macro_write_addr),
              .wdata_in (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (write_enable_i) begin
        memory_q[write_addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_enable_i) begin
        rdata_q <= memory_q[read_addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
