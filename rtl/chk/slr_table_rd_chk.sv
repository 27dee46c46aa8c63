// ============================================================================
// slr_table_rd_chk.sv : bound assertions for slr_table_rd
// ============================================================================

// SYNCASYNCNET is waived, because Verilator reports the use of rst_n in
// disable iff against the asynchronous reset of the design.
/* verilator lint_off SYNCASYNCNET */

module slr_table_rd_chk #(
    localparam int WORD_ADDR_W = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   bank_active,
    input logic                   stream_start,
    input logic                   stream_stop,
    input logic                   stream_valid,
    input logic                   stream_ram_read,
    input logic [WORD_ADDR_W-1:0] stream_ram_addr,
    input logic                   sw_req,
    input logic                   sw_we,
    input logic [            8:0] sw_addr,
    input logic [           31:0] sw_wdata,
    input logic                   sw_ack,
    input logic                   sw_ram_ce,
    input logic                   sw_ram_we,
    input logic [WORD_ADDR_W-1:0] sw_ram_addr,
    input logic [            1:0] bank_ce,
    input logic [            1:0] bank_we,
    input logic [WORD_ADDR_W-1:0] bank_addr      [2]
);

  localparam logic [WORD_ADDR_W-1:0] WORD_LAST = '1;

  // Failure count, read by testbenches
  int unsigned                   failures = 0;

  // ----------------------------------------------------------------------------
  // Checker state
  // ----------------------------------------------------------------------------

  logic                          stream_running_q;
  logic                          stream_primed_q;
  logic        [WORD_ADDR_W-1:0] stream_last_addr_q;
  logic                          sw_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_running_q   <= 1'b0;
      stream_primed_q    <= 1'b0;
      stream_last_addr_q <= '0;
      sw_pending_q       <= 1'b0;
    end else begin
      if (stream_start) begin
        stream_running_q <= 1'b1;
        stream_primed_q  <= 1'b0;
      end else if (stream_stop) begin
        stream_running_q <= 1'b0;
      end else if (stream_ram_read) begin
        stream_primed_q <= 1'b1;
      end
      if (stream_ram_read) begin
        stream_last_addr_q <= stream_ram_addr;
      end
      if (sw_ack) begin
        sw_pending_q <= 1'b0;
      end else if (sw_req) begin
        sw_pending_q <= 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Bank ownership
  // ----------------------------------------------------------------------------

  a_active_bank_stream_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_ce[bank_active] == stream_ram_read && !(bank_ce[bank_active] && bank_we[bank_active])
      && (!stream_ram_read || bank_addr[bank_active] == stream_ram_addr))
  else begin
    failures++;
    $error("slr_table_rd: active bank driven by other than the stream");
  end

  a_inactive_bank_sw_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_ce[!bank_active] == sw_ram_ce && (!sw_ram_ce
      || (bank_we[!bank_active] == sw_ram_we && bank_addr[!bank_active] == sw_ram_addr)))
  else begin
    failures++;
    $error("slr_table_rd: inactive bank driven by other than software");
  end

  a_bank_stable_stream :
  assert property (@(posedge clk) disable iff (!rst_n) stream_running_q |-> $stable(bank_active))
  else begin
    failures++;
    $error("slr_table_rd: bank_active changed during a stream");
  end

  // A read may meet a swap and return a word of the wrong bank, because the
  // register port drops that word and issues the read again. A write must
  // never meet one, because its merged word would land in the active bank.
  a_bank_stable_sw_write :
  assert property (@(posedge clk) disable iff (!rst_n) sw_pending_q && sw_we && !sw_ack |-> $stable(
      bank_active
  ))
  else begin
    failures++;
    $error("slr_table_rd: bank_active changed during a software write");
  end

  // ----------------------------------------------------------------------------
  // Stream
  // ----------------------------------------------------------------------------

  a_sequential_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_ram_read && stream_primed_q && !stream_start |->
      stream_ram_addr == ((stream_last_addr_q == WORD_LAST) ? WORD_LAST : stream_last_addr_q + 1'b1))
  else begin
    failures++;
    $error("slr_table_rd: stream read %0d does not follow %0d", stream_ram_addr,
           stream_last_addr_q);
  end

  a_reads_only_running :
  assert property (@(posedge clk) disable iff (!rst_n) stream_ram_read |-> stream_running_q)
  else begin
    failures++;
    $error("slr_table_rd: stream read outside a stream");
  end

  a_valid_only_running :
  assert property (@(posedge clk) disable iff (!rst_n) stream_valid |-> stream_running_q)
  else begin
    failures++;
    $error("slr_table_rd: stream beat outside a stream");
  end

  // ----------------------------------------------------------------------------
  // Software handshake
  // ----------------------------------------------------------------------------

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) sw_req && !sw_ack |=> sw_req)
  else begin
    failures++;
    $error("slr_table_rd: sw_req dropped before sw_ack");
  end

  // A read leaves sw_wdata unused, so only a write must hold it
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) sw_req && !sw_ack |=> $stable(
      sw_we
  ) && $stable(
      sw_addr
  ) && (!sw_we || $stable(
      sw_wdata
  )))
  else begin
    failures++;
    $error("slr_table_rd: software request changed before sw_ack");
  end

  a_ack_for_req :
  assert property (@(posedge clk) disable iff (!rst_n) sw_ack |-> sw_req && sw_pending_q)
  else begin
    failures++;
    $error("slr_table_rd: sw_ack without a request");
  end

  a_ack_latency :
  assert property (@(posedge clk) disable iff (!rst_n) sw_req && !sw_pending_q |-> ##2 sw_ack)
  else begin
    failures++;
    $error("slr_table_rd: sw_ack not two cycles after the request");
  end

endmodule

bind slr_table_rd slr_table_rd_chk u_slr_table_rd_chk (.*);

/* verilator lint_on SYNCASYNCNET */
