// Macro shapes and tiling choice of the RAM wrappers
package bm_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  typedef enum bit {
    PORTS_1RW,
    PORTS_1R1W
  } ram_ports_e;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } macro_shape_t;

  // Single-port fakeram shapes
  localparam int unsigned NUM_1RW_SHAPES = 5;
  localparam int unsigned SHAPE_RAM_256X128 = 0;
  localparam int unsigned SHAPE_RAM_256X64 = 1;
  localparam int unsigned SHAPE_RAM_128X64 = 2;
  localparam int unsigned SHAPE_RAM_64X256 = 3;
  localparam int unsigned SHAPE_RAM_256X256 = 4;

  // Two-port fakeregfile shapes. We leave fakeregfile_128x64 out, because its M4 power straps
  // start 0.024 um from the ends of its pins and touch many of them, and the router cannot reach
  // those pins without a spacing violation. Two fakeregfile_64x64 take its place and route clean.
  localparam int unsigned NUM_1R1W_SHAPES = 2;
  localparam int unsigned SHAPE_RF_64X64 = 0;
  localparam int unsigned SHAPE_RF_32X46 = 1;

  // Areas are the LEF footprints in units of 0.01 um^2
  function automatic macro_shape_t macro_shape(ram_ports_e ports, int unsigned shape);
    if (ports == PORTS_1RW) begin
      case (shape)
        SHAPE_RAM_256X128: return '{depth: 256, width: 128, area: 140448};
        SHAPE_RAM_256X64: return '{depth: 256, width: 64, area: 70224};
        SHAPE_RAM_128X64: return '{depth: 128, width: 64, area: 36115};
        SHAPE_RAM_64X256: return '{depth: 64, width: 256, area: 155610};
        SHAPE_RAM_256X256: return '{depth: 256, width: 256, area: 279300};
        default: return '0;
      endcase
    end
    case (shape)
      SHAPE_RF_64X64: return '{depth: 64, width: 64, area: 23408};
      SHAPE_RF_32X46: return '{depth: 32, width: 46, area: 10214};
      default: return '0;
    endcase
  endfunction

  function automatic int unsigned ceil_div(int unsigned value, int unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic bit use_macros(int unsigned depth, int unsigned width);
    return depth * width > FLOP_MAX_BITS;
  endfunction

  function automatic int unsigned tile_count(int unsigned depth, int unsigned width,
                                             int unsigned macro_depth, int unsigned macro_width);
    return ceil_div(depth, macro_depth) * ceil_div(width, macro_width);
  endfunction

  // Least total area wins, and on a tie the fewer macros
  function automatic int unsigned best_shape(ram_ports_e ports, int unsigned depth,
                                             int unsigned width);
    int unsigned  num_shapes = ports == PORTS_1RW ? NUM_1RW_SHAPES : NUM_1R1W_SHAPES;
    int unsigned  best = 0;
    macro_shape_t macro = macro_shape(ports, 0);
    int unsigned  best_count = tile_count(depth, width, macro.depth, macro.width);
    int unsigned  best_area = best_count * macro.area;
    for (int unsigned shape = 1; shape < num_shapes; shape++) begin
      int unsigned count;
      int unsigned area;
      macro = macro_shape(ports, shape);
      count = tile_count(depth, width, macro.depth, macro.width);
      area  = count * macro.area;
      if (area < best_area || (area == best_area && count < best_count)) begin
        best = shape;
        best_count = count;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
