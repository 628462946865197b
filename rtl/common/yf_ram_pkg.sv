// =============================================================================
// yf_ram_pkg.sv : RAM macro shapes of the layout platform
// =============================================================================

package yf_ram_pkg;

  // ===========================================================================
  // Shapes
  // ===========================================================================
  // RAM_AUTO lets the wrapper choose. RAM_REGISTERS is chosen only for arrays
  // of at most REGISTER_BITS_MAX bits.
  typedef enum int unsigned {
    RAM_AUTO,
    RAM_REGISTERS,
    FAKERAM7_64X21,
    FAKERAM7_64X25,
    FAKERAM7_64X28,
    FAKERAM7_64X256,
    FAKERAM7_128X64,
    FAKERAM7_256X32,
    FAKERAM7_256X34,
    FAKERAM7_256X256,
    FAKERAM7_2048X39,
    FAKERAM_32X46,
    FAKERAM_64X20,
    FAKERAM_64X22,
    FAKERAM_256X64,
    FAKERAM_256X128,
    FAKERAM_512X8,
    FAKEREGFILE_32X46,
    FAKEREGFILE_64X64,
    FAKEREGFILE_128X64
  } ram_shape_e;

  localparam int unsigned REGISTER_BITS_MAX = 4096;

  // Macro outlines are in nm. The halo is the placement halo of the layout
  // on each side, so that a choice by area also counts the space between
  // macros.
  localparam longint unsigned MACRO_HALO_NM = 2000;

  typedef struct packed {
    logic            one_port;
    int unsigned     words;
    int unsigned     bits;
    longint unsigned width_nm;
    longint unsigned height_nm;
  } shape_info_t;

  // ===========================================================================
  // Shape table
  // ===========================================================================
  function automatic shape_info_t shape_info(ram_shape_e shape);
    case (shape)
      FAKERAM7_64X21:     return '{1'b1, 64, 21, 5510, 11200};
      FAKERAM7_64X25:     return '{1'b1, 64, 25, 13110, 6000};
      FAKERAM7_64X28:     return '{1'b1, 64, 28, 14630, 6000};
      FAKERAM7_64X256:    return '{1'b1, 64, 256, 33250, 46800};
      FAKERAM7_128X64:    return '{1'b1, 128, 64, 16720, 21600};
      FAKERAM7_256X32:    return '{1'b1, 256, 32, 8360, 42000};
      FAKERAM7_256X34:    return '{1'b1, 256, 34, 8930, 42000};
      FAKERAM7_256X256:   return '{1'b1, 256, 256, 33250, 84000};
      FAKERAM7_2048X39:   return '{1'b1, 2048, 39, 20330, 166600};
      FAKERAM_32X46:      return '{1'b1, 32, 46, 6080, 11200};
      FAKERAM_64X20:      return '{1'b1, 64, 20, 5320, 11200};
      FAKERAM_64X22:      return '{1'b1, 64, 22, 5890, 11200};
      FAKERAM_256X64:     return '{1'b1, 256, 64, 16720, 42000};
      FAKERAM_256X128:    return '{1'b1, 256, 128, 16720, 84000};
      FAKERAM_512X8:      return '{1'b1, 512, 8, 4180, 42000};
      FAKEREGFILE_32X46:  return '{1'b0, 32, 46, 6080, 16800};
      FAKEREGFILE_64X64:  return '{1'b0, 64, 64, 8360, 28000};
      FAKEREGFILE_128X64: return '{1'b0, 128, 64, 8360, 33600};
      default:            return '0;
    endcase
  endfunction

  function automatic int unsigned shape_words(ram_shape_e shape);
    return shape_info(shape).words;
  endfunction

  function automatic int unsigned shape_bits(ram_shape_e shape);
    return shape_info(shape).bits;
  endfunction

  function automatic int unsigned shape_rows(ram_shape_e shape, int unsigned depth);
    return (depth + shape_words(shape) - 1) / shape_words(shape);
  endfunction

  function automatic int unsigned shape_columns(ram_shape_e shape, int unsigned width);
    return (width + shape_bits(shape) - 1) / shape_bits(shape);
  endfunction

  // ===========================================================================
  // Choice
  // ===========================================================================
  // Placed area of the tiles of one shape, halo included, in nm2.
  function automatic longint unsigned shape_cost(ram_shape_e shape, int unsigned width,
                                                 int unsigned depth);
    longint unsigned tiles;
    longint unsigned width_nm;
    longint unsigned height_nm;
    tiles     = longint'(shape_rows(shape, depth)) * longint'(shape_columns(shape, width));
    width_nm  = shape_info(shape).width_nm + 2 * MACRO_HALO_NM;
    height_nm = shape_info(shape).height_nm + 2 * MACRO_HALO_NM;
    return tiles * width_nm * height_nm;
  endfunction

  // Smallest placed area among the macros of the port kind, or registers for
  // an array of at most REGISTER_BITS_MAX bits.
  function automatic ram_shape_e choose_shape(bit one_port, int unsigned width, int unsigned depth);
    ram_shape_e best;
    longint unsigned best_cost;
    best      = RAM_REGISTERS;
    best_cost = '1;
    if (width * depth <= REGISTER_BITS_MAX) return RAM_REGISTERS;
    for (int shape = int'(FAKERAM7_64X21); shape <= int'(FAKEREGFILE_128X64); shape++) begin
      if (shape_info(
              ram_shape_e'(shape)
          ).one_port == one_port && shape_cost(
              ram_shape_e'(shape), width, depth
          ) < best_cost) begin
        best      = ram_shape_e'(shape);
        best_cost = shape_cost(best, width, depth);
      end
    end
    return best;
  endfunction

endpackage
