// Host-side shared definitions

package lpc_host_pkg;

  import lpc_pkg::*;

  localparam int unsigned WayShiftW = 3;
  localparam int unsigned MaxChunkShift = 12;
  localparam int unsigned ShiftW = 4;

  // Lines in the smallest granule, log2 (256 B of 64 B lines)
  localparam int unsigned MinGranLinesShift = 2;

  // Committed decoder, addresses in lines
  typedef struct packed {
    logic [HpaLineW-1:0]            hpa_base;
    logic [HpaLineW:0]              hpa_limit;
    logic [LocalLineW-1:0]          dpa_base;
    logic [LocalLineW:0]            dpa_limit;
    logic [HpaLineW-1:0]            add_const;
    gran_e                          gran;
    logic [WayShiftW-1:0]           way_shift;
    logic                           mod3;
    logic [MaxWays-1:0]             used;
    logic [MaxWays-1:0][MediaW-1:0] targets;
    logic [MaxMedia-1:0]            port_mask;
  } dec_entry_t;

  // Power-of-two factor of the way count
  function automatic logic [WayShiftW-1:0] ways_shift(ways_e code);
    case (code)
      WAYS_2, WAYS_6:  return WayShiftW'(1);
      WAYS_4, WAYS_12: return WayShiftW'(2);
      WAYS_8:          return WayShiftW'(3);
      WAYS_16:         return WayShiftW'(4);
      default:         return '0;
    endcase
  endfunction

  // Lines per granule, log2
  function automatic logic [ShiftW-1:0] gran_lines_shift(gran_e code);
    return ShiftW'(code) + ShiftW'(MinGranLinesShift);
  endfunction

  // Way counts with a factor of three
  function automatic logic ways_mod3(ways_e code);
    return (code == WAYS_3) || (code == WAYS_6) || (code == WAYS_12);
  endfunction

  function automatic logic ways_legal(ways_e code);
    case (code)
      WAYS_1, WAYS_2, WAYS_4, WAYS_8, WAYS_16, WAYS_3, WAYS_6, WAYS_12: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic gran_legal(gran_e code);
    return code <= GRAN_16K;
  endfunction

endpackage
