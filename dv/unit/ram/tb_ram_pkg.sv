// RAM wrapper testbench package

package tb_ram_pkg;

  localparam int unsigned FlopLimitBits = 4096;
  localparam int unsigned MessageLimit = 3;

  // Kinds of checked words
  typedef enum int unsigned {
    CHECK_READ,
    CHECK_COLLISION,
    CHECK_HELD_COLLISION,
    CHECK_HELD_IDLE,
    CHECK_HELD_WRITE,
    CHECK_HELD_SAME,
    CHECK_FIFO_HEAD,
    CHECK_FIFO_STATE
  } check_e;

  localparam int unsigned NumChecks = 8;

  typedef int unsigned check_count_t[NumChecks];

  function automatic string check_name(check_e kind);
    case (kind)
      CHECK_READ:           return "first cycle after a read";
      CHECK_COLLISION:      return "first cycle after a same-address read and write";
      CHECK_HELD_COLLISION: return "held after a same-address read and write";
      CHECK_HELD_IDLE:      return "held through idle cycles";
      CHECK_HELD_WRITE:     return "held through writes to other addresses";
      CHECK_HELD_SAME:      return "held through a write to the read address";
      CHECK_FIFO_HEAD:      return "fifo head";
      default:              return "fifo level and flags";
    endcase
  endfunction

  // Stimulus modes
  typedef enum int unsigned {
    MODE_MIXED,
    MODE_STREAM,
    MODE_HOLD,
    MODE_IDLE,
    MODE_COLLIDE,
    MODE_AFTER_WRITE
  } mode_e;

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic int unsigned ceil_div(int unsigned value, int unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // Macro tiling of a shape
  function automatic int unsigned macro_depth(bit dual_port, int unsigned depth);
    if (dual_port) begin
      return (depth <= 32) ? 32 : (depth <= 64) ? 64 : 128;
    end
    return (depth <= 1023) ? 256 : 2048;
  endfunction

  function automatic int unsigned macro_width(bit dual_port, int unsigned depth);
    if (dual_port) begin
      return (depth <= 32) ? 46 : 64;
    end
    return (depth <= 1023) ? 32 : 39;
  endfunction

  function automatic bit uses_flops(int unsigned width, int unsigned depth);
    return (width * depth <= FlopLimitBits);
  endfunction

  function automatic string count_of(int unsigned count, string noun);
    if (count == 1) begin
      return $sformatf("1 %s", noun);
    end
    return $sformatf("%0d %ss", count, noun);
  endfunction

  function automatic string shape_name(bit dual_port, int unsigned width, int unsigned depth);
    int unsigned rows;
    int unsigned columns;
    int unsigned padding;
    string       macro;
    string       name;
    name = $sformatf("1rw %0dx%0d", depth, width);
    if (dual_port) begin
      name = $sformatf("1r1w %0dx%0d", depth, width);
    end
    if (uses_flops(width, depth)) begin
      return {name, " (flops)"};
    end
    rows = ceil_div(depth, macro_depth(dual_port, depth));
    columns = ceil_div(width, macro_width(dual_port, depth));
    padding = columns * macro_width(dual_port, depth) - width;
    macro = "fakeram7";
    if (dual_port) begin
      macro = "fakeregfile";
    end
    return $sformatf(
      "%s (%s_%0dx%0d, %s of %s, %0d padding bits)",
      name,
      macro,
      macro_depth(
        dual_port, depth
      ),
      macro_width(
        dual_port, depth
      ),
      count_of(
        rows, "row"
      ),
      count_of(
        columns, "column"
      ),
      padding
    );
  endfunction

endpackage
