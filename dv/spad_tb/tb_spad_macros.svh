// ============================================================================
// tb_spad_macros.svh : error reporting of the SPAD testbench
// ============================================================================

`ifndef TB_SPAD_MACROS_SVH
`define TB_SPAD_MACROS_SVH

// Counts the error for the final verdict and reports it. ARGS is the
// parenthesized argument list of $error.
`define TB_SPAD_ERROR(ARGS) \
  begin \
    tb_spad_pkg::errors++; \
    $error ARGS; \
  end

`endif
