// ============================================================================
// slr_ram_sp_chk.sv : bound assertions for slr_ram_sp
// ============================================================================

module slr_ram_sp_chk #(
    parameter int WIDTH = 64
) (
    input logic             clk,
    input logic             ce,
    input logic             we,
    input logic [WIDTH-1:0] rdata
);

  // Failure count, read by testbenches
  int unsigned failures = 0;

  // rdata has no defined value before the first read, so checking starts
  // after it.
  bit          read_seen;

  initial read_seen = 1'b0;

  always @(posedge clk) begin
    if (ce && !we) begin
      read_seen <= 1'b1;
    end
  end

  // ----------------------------------------------------------------------------
  // Read data hold
  // ----------------------------------------------------------------------------

  a_rdata_hold :
  assert property (@(posedge clk) read_seen && !$past(ce && !we) |-> $stable(rdata))
  else begin
    failures++;
    $error("slr_ram_sp: rdata changed without a read");
  end

endmodule

bind slr_ram_sp slr_ram_sp_chk #(.WIDTH(WIDTH)) u_slr_ram_sp_chk (.*);
