// ============================================================================
// tb_harness.sv : clock, cycle count, run mode, watchdog and verdict
// ============================================================================

`include "tb_macros.svh"

// The top calls wait_end, prints its own reports, then calls finish. done
// ends the run at the next rising edge, and the cycle watchdog of
// tb_common_pkg::deadline ends it with an error.
module tb_harness
  import tb_common_pkg::*;
#(
  parameter longint FIRST_CYCLE = 0
) (
  output logic   clk,
  output longint cycle,
  input  logic   done
);

  // --------------------------------------------------------------------------
  // Clock and cycle count
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Cycle n ends with rising edge n. Processes woken by that edge still see n.
  initial begin
    cycle = FIRST_CYCLE;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Run mode
  // --------------------------------------------------------------------------
  // A run replays a case folder or runs one directed test, never both
  initial begin
    #2;
    if ($test$plusargs("case=") == $test$plusargs("test=")) begin
      `TB_ERROR(("give exactly one of +case=FOLDER and +test=NAME"))
      finish();
    end
  end

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  task automatic wait_end();
    forever begin
      @(posedge clk);
      if (done) break;
      if (cycle > deadline) begin
        `TB_ERROR(("watchdog: cycle %0d passed the deadline, cycle %0d", cycle, deadline))
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic void finish();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  endfunction

endmodule
