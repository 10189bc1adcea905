// Memory macro shapes

package pxo_mem_pkg;

  // Arrays above this size go to macros, smaller ones stay in flops
  localparam int unsigned MACRO_BITS_MAX = 4096;

  // Shape numbers, one-port RAMs first
  localparam int unsigned RAM_2048X39 = 0;
  localparam int unsigned RAM_256X256 = 1;
  localparam int unsigned RAM_256X128 = 2;
  localparam int unsigned RAM_256X64 = 3;
  localparam int unsigned RAM_256X34 = 4;
  localparam int unsigned RAM_256X32 = 5;
  localparam int unsigned RAM_128X64 = 6;
  localparam int unsigned RAM_64X256 = 7;
  localparam int unsigned RAM_512X8 = 8;
  localparam int unsigned RAM_32X46 = 9;
  localparam int unsigned RAM_64X28 = 10;
  localparam int unsigned RAM_64X25 = 11;
  localparam int unsigned RAM_64X22 = 12;
  localparam int unsigned RAM_64X21 = 13;
  localparam int unsigned RAM_64X20 = 14;
  localparam int unsigned RF_128X64 = 15;
  localparam int unsigned RF_64X64 = 16;
  localparam int unsigned RF_32X46 = 17;

  localparam int unsigned RAM_FIRST = RAM_2048X39;
  localparam int unsigned RAM_LAST = RAM_64X20;
  localparam int unsigned RF_FIRST = RF_128X64;
  localparam int unsigned RF_LAST = RF_32X46;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned cost;
  } shape_t;

  // Cost each macro by its footprint with the 2 um placement halo, plus 100 um2
  // for pin access, so that a few large macros win over many small ones.
  function automatic shape_t shape_info(input int unsigned shape);
    case (shape)
      RAM_2048X39: return '{depth: 2048, width: 39, cost: 4251};
      RAM_256X256: return '{depth: 256, width: 256, cost: 3378};
      RAM_256X128: return '{depth: 256, width: 128, cost: 1923};
      RAM_256X64:  return '{depth: 256, width: 64, cost: 1053};
      RAM_256X34:  return '{depth: 256, width: 34, cost: 695};
      RAM_256X32:  return '{depth: 256, width: 32, cost: 669};
      RAM_128X64:  return '{depth: 128, width: 64, cost: 630};
      RAM_64X256:  return '{depth: 64, width: 256, cost: 1992};
      RAM_512X8:   return '{depth: 512, width: 8, cost: 476};
      RAM_32X46:   return '{depth: 32, width: 46, cost: 253};
      RAM_64X28:   return '{depth: 64, width: 28, cost: 286};
      RAM_64X25:   return '{depth: 64, width: 25, cost: 271};
      RAM_64X22:   return '{depth: 64, width: 22, cost: 250};
      RAM_64X21:   return '{depth: 64, width: 21, cost: 245};
      RAM_64X20:   return '{depth: 64, width: 20, cost: 242};
      RF_128X64:   return '{depth: 128, width: 64, cost: 565};
      RF_64X64:    return '{depth: 64, width: 64, cost: 496};
      RF_32X46:    return '{depth: 32, width: 46, cost: 310};
      default:     return '{depth: 1, width: 1, cost: 0};
    endcase
  endfunction

  function automatic int unsigned ceil_div(input int unsigned value, input int unsigned step);
    return (value + step - 1) / step;
  endfunction

  // Pick the cheapest tiling among shapes first to last
  function automatic int unsigned pick_shape(input int unsigned depth, input int unsigned width,
                                             input int unsigned first, input int unsigned last);
    int unsigned best;
    longint unsigned best_cost;
    longint unsigned cost;
    shape_t info;
    best = first;
    best_cost = '1;
    for (int unsigned shape = first; shape <= last; shape++) begin
      info = shape_info(shape);
      cost = 64'(ceil_div(depth, info.depth)) * 64'(ceil_div(width, info.width)) * 64'(info.cost);
      if (cost < best_cost) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic int unsigned pick_ram(input int unsigned depth, input int unsigned width);
    return pick_shape(depth, width, RAM_FIRST, RAM_LAST);
  endfunction

  function automatic int unsigned pick_rf(input int unsigned depth, input int unsigned width);
    return pick_shape(depth, width, RF_FIRST, RF_LAST);
  endfunction

endpackage
