// ============================================================================
// tb_macros.svh : error reporting of the testbenches
// ============================================================================

`ifndef TB_MACROS_SVH
`define TB_MACROS_SVH

// Counts the error for the final verdict and reports it. ARGS is the
// parenthesized argument list of $error.
`define TB_ERROR(ARGS) \
  begin \
    tb_common_pkg::errors++; \
    $error ARGS; \
  end

`endif
