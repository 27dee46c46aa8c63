// ============================================================================
// tb_range_pkg.sv : range unit testbench model
// ============================================================================

package tb_range_pkg;

  // --------------------------------------------------------------------------
  // Constants of the specification
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam longint PATH_SCALE   = 1_598_893 << 8;
  localparam int     TRIG_FRAC    = 18;
  localparam int     SINE_SHIFT   = 25;
  localparam int     ROUND_SHIFT  = 8 + TRIG_FRAC;
  localparam longint SIN_LIMIT    = (longint'(1) << TRIG_FRAC) - 1;
  localparam longint DEPTH_LIMIT  = 65_535;
  localparam longint HORIZ_LIMIT  = 32_767;
  localparam longint DELAY_LIMIT  = 65_535;
  localparam int     MISS_LIMIT   = 255;
  localparam int     TAG_MASK     = 16'hFFFF;
  localparam int     TAG_HALF     = 32_768;
  localparam int     NAV_DEPTH    = 16;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Arithmetic
  // --------------------------------------------------------------------------

  // floor(sqrt(value)), corrected from the real root
  function automatic longint isqrt(longint value);
    longint root;
    root = longint'($floor($sqrt(real'(value))));
    while (root > 0 && root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  function automatic longint floor_div(longint numerator, longint denominator);
    longint quotient;
    quotient = numerator / denominator;
    if ((numerator % denominator != 0) && ((numerator < 0) != (denominator < 0))) begin
      quotient--;
    end
    return quotient;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Depth and horizontal offset in mm from the water path (Q10.8), the beam
  // sine (Q1.15) and the group index (Q2.22). The products reach 67 bits, so
  // they are formed at 128 bits.
  function automatic void range_model(input longint water, input int sine, input int index,
                                      input bit found, output int depth, output int horiz);
    longint magnitude;
    longint sin_water;
    longint cos_water;
    longint path;
    logic [127:0] depth_value;
    logic [127:0] horiz_value;
    logic [127:0] half;

    magnitude = (sine < 0) ? -longint'(sine) : longint'(sine);
    sin_water = ((magnitude << (SINE_SHIFT + 1)) + longint'(index)) / (2 * longint'(index));
    if (sin_water > SIN_LIMIT) sin_water = SIN_LIMIT;
    cos_water = (isqrt((longint'(1) << (2 * TRIG_FRAC + 2)) - 4 * sin_water * sin_water) + 1) / 2;
    path = water * PATH_SCALE / index;
    half = 128'(1) << (ROUND_SHIFT - 1);
    depth_value = (128'(path) * 128'(cos_water) + half) >> ROUND_SHIFT;
    horiz_value = (128'(path) * 128'(sin_water) + half) >> ROUND_SHIFT;
    if (depth_value > 128'(DEPTH_LIMIT)) depth_value = 128'(DEPTH_LIMIT);
    if (horiz_value > 128'(HORIZ_LIMIT)) horiz_value = 128'(HORIZ_LIMIT);
    depth = found ? int'(depth_value) : 0;
    horiz = found ? ((sine < 0) ? -int'(horiz_value) : int'(horiz_value)) : 0;
  endfunction

  // Tag distance of the shot from the beat, modulo 2^16
  function automatic int tag_distance(int shot_tag, int beat_tag);
    return (shot_tag - beat_tag) & TAG_MASK;
  endfunction

endpackage
