// Single-port RAM wrapper. Simulation uses a behavioural array with a registered read. In
// synthesis, arrays over FLOP_MAX_BITS are tiled from the ASAP7 fakeram macros with the least
// area, banked on the upper address bits with only the addressed bank enabled. Read data holds
// until the next read because the macros drive rd_out only on a read and the output mux
// follows the bank of the last read.
module bm_ram_1rw #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 128
) (
    input  logic                     clk_i,
    input  logic                     enable_i,
    input  logic                     write_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

`ifdef SYNTHESIS
  import bm_ram_pkg::*;

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned SHAPE = best_shape(PORTS_1RW, DEPTH, WIDTH);
  localparam macro_shape_t MACRO = macro_shape(PORTS_1RW, SHAPE);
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

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [BANK_W-1:0] bank;
    logic [BANK_W-1:0] read_bank_q;
    logic [BANKS-1:0] bank_enable;
    logic [PADDED_W-1:0] wdata_padded;
    logic [2**BANK_W-1:0][PADDED_W-1:0] bank_rdata;

    // Bank decode
    if (BANKS > 1) begin : g_banked
      assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
      assign bank = addr_i[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single
      assign macro_addr = MACRO_ADDR_W'(addr_i);
      assign bank = '0;
    end

    for (genvar index = 0; index < BANKS; index++) begin : g_bank_enable
      assign bank_enable[index] = enable_i && (bank == BANK_W'(index));
    end

    assign wdata_padded = PADDED_W'(wdata_i);

    // Read bank select
    always_ff @(posedge clk_i) begin
      if (enable_i && !write_i) begin
        read_bank_q <= bank;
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
        if (SHAPE == SHAPE_RAM_256X128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk   (clk_i),
              .ce_in (bank_enable[row]),
              .we_in (write_i),
              .addr_in(macro_addr),
              .wd_in (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(bank_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == SHAPE_RAM_256X64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk   (clk_i),
              .ce_in (bank_enable[row]),
              .we_in (write_i),
              .addr_in(macro_addr),
              .wd_in (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(bank_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == SHAPE_RAM_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk   (clk_i),
              .ce_in (bank_enable[row]),
              .we_in (write_i),
              .addr_in(macro_addr),
              .wd_in (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(bank_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (SHAPE == SHAPE_RAM_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk   (clk_i),
              .ce_in (bank_enable[row]),
              .we_in (write_i),
              .addr_in(macro_addr),
              .wd_in (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(bank_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk   (clk_i),
              .ce_in (bank_enable[row]),
              .we_in (write_i),
              .addr_in(macro_addr),
              .wd_in (wdata_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(bank_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (enable_i && write_i) begin
        memory_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (enable_i && !write_i) begin
        rdata_q <= memory_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
