// ============================================================================
// tb_shared_pkg.sv : helpers for the shared-module benches
// ============================================================================

package tb_shared_pkg;

  // Random value of random length
  function automatic logic [63:0] random_bits(int width);
    logic [63:0] value;
    int          length;
    value  = {$urandom, $urandom};
    length = $urandom_range(width, 0);
    return (length >= 64) ? value : value & ((64'd1 << length) - 1);
  endfunction

endpackage
