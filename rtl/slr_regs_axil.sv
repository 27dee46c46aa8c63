// ============================================================================
// slr_regs_axil.sv : register port slave and table window
// ============================================================================

module slr_regs_axil
  import slr_pkg::*;
#(
    parameter  int REG_WORD_W = 10,
    localparam int STRB_W     = AXIL_DATA_W / 8
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [     STRB_W-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // Register space
    output logic                   axil_map_write,
    output logic [ REG_WORD_W-1:0] axil_map_write_word,
    output logic [AXIL_DATA_W-1:0] axil_map_write_data,
    output logic [     STRB_W-1:0] axil_map_write_strb,
    input  logic                   map_axil_write_ok,
    output logic [ REG_WORD_W-1:0] axil_map_read_word,
    input  logic [AXIL_DATA_W-1:0] map_axil_read_data,
    input  logic                   map_axil_read_ok,

    // Table windows
    input  logic       map_axil_commit_busy,
    input  logic       map_axil_gain_swap,
    output logic       axil_map_gain_written,
    output table_req_t regs_gain_table_req,
    input  table_rsp_t gain_regs_table_rsp,
    input  logic       map_axil_decay_swap,
    output logic       axil_map_decay_written,
    output table_req_t regs_bottom_table_req,
    input  table_rsp_t bottom_regs_table_rsp
);

  // --------------------------------------------------------------------------
  // Address layout
  // --------------------------------------------------------------------------

  // The top word address bit selects the table windows, the next one the
  // decay window within them
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned WORD_W = AXIL_ADDR_W - WORD_LSB;
  localparam int unsigned TABLE_BIT = WORD_W - 1;
  localparam int unsigned DECAY_BIT = WORD_W - 2;
  localparam logic [STRB_W-1:0] STRB_ALL = '1;

  typedef enum logic [1:0] {
    SPACE_REGS,
    SPACE_GAIN,
    SPACE_DECAY
  } space_e;

  function automatic space_e space_of(input logic [WORD_W-1:0] word);
    if (!word[TABLE_BIT]) begin
      return SPACE_REGS;
    end
    return word[DECAY_BIT] ? SPACE_DECAY : SPACE_GAIN;
  endfunction

  // --------------------------------------------------------------------------
  // Write address and data
  // --------------------------------------------------------------------------

  logic                     aw_held_q;
  logic                     w_held_q;
  logic   [     WORD_W-1:0] aw_word_q;
  logic   [AXIL_DATA_W-1:0] w_data_q;
  logic   [     STRB_W-1:0] w_strb_q;
  logic                     b_valid_q;
  logic   [            1:0] b_resp_q;
  logic                     write_table_q;

  logic                     aw_take;
  logic                     w_take;
  logic                     write_go;
  logic   [     WORD_W-1:0] write_word;
  logic   [AXIL_DATA_W-1:0] write_data;
  logic   [     STRB_W-1:0] write_strb;
  space_e                   write_space;
  logic                     write_table_start;
  logic                     write_answer;
  logic   [            1:0] write_answer_resp;

  // A write is in progress from its second half until its response is taken
  assign s_axil_awready = rst_n && !aw_held_q && !b_valid_q && !write_table_q;
  assign s_axil_wready = rst_n && !w_held_q && !b_valid_q && !write_table_q;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign write_go = (aw_held_q || aw_take) && (w_held_q || w_take);

  assign write_word = aw_held_q ? aw_word_q : s_axil_awaddr[WORD_LSB+:WORD_W];
  assign write_data = w_held_q ? w_data_q : s_axil_wdata;
  assign write_strb = w_held_q ? w_strb_q : s_axil_wstrb;
  assign write_space = space_of(write_word);

  assign write_table_start = write_go && write_space != SPACE_REGS && write_strb == STRB_ALL &&
                             !map_axil_commit_busy;
  assign write_answer = write_go && !write_table_start;
  assign write_answer_resp = (write_space == SPACE_REGS && map_axil_write_ok) ?
                             AXI_RESP_OKAY : AXI_RESP_SLVERR;

  assign axil_map_write = write_go && write_space == SPACE_REGS;
  assign axil_map_write_word = write_word[REG_WORD_W-1:0];
  assign axil_map_write_data = write_data;
  assign axil_map_write_strb = write_strb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
    end else if (aw_take || write_go) begin
      aw_held_q <= !write_go;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_held_q <= 1'b0;
    end else if (w_take || write_go) begin
      w_held_q <= !write_go;
    end
  end

  // Both halves stay loaded until the response, so a table write reads them
  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_word_q <= s_axil_awaddr[WORD_LSB+:WORD_W];
    end
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // --------------------------------------------------------------------------
  // Read address
  // --------------------------------------------------------------------------

  logic                      r_valid_q;
  logic   [ AXIL_DATA_W-1:0] r_data_q;
  logic   [             1:0] r_resp_q;
  logic                      read_table_q;
  logic   [TABLE_ADDR_W-1:0] read_table_addr_q;
  logic                      read_decay_q;

  logic                      ar_take;
  space_e                    read_space;
  logic                      read_table_start;
  logic                      read_answer;

  assign s_axil_arready     = rst_n && !r_valid_q && !read_table_q;

  assign ar_take            = s_axil_arvalid && s_axil_arready;
  assign read_space         = space_of(s_axil_araddr[WORD_LSB+:WORD_W]);
  assign read_table_start   = ar_take && read_space != SPACE_REGS;
  assign read_answer        = ar_take && read_space == SPACE_REGS;

  assign axil_map_read_word = s_axil_araddr[WORD_LSB+:REG_WORD_W];

  always_ff @(posedge clk) begin
    if (read_table_start) begin
      read_table_addr_q <= s_axil_araddr[WORD_LSB+:TABLE_ADDR_W];
      read_decay_q      <= read_space == SPACE_DECAY;
    end
  end

  // --------------------------------------------------------------------------
  // Table port
  // --------------------------------------------------------------------------

  // One access at a time, to either table. A read waiting with a write goes
  // first, so a read and a write of one word taken together return the old
  // word. The request drops for at least one cycle after each acknowledge.
  logic                         table_req_q;
  logic                         table_we_q;
  logic                         table_decay_q;
  logic                         table_stale_q;
  logic                         table_ack;
  logic                         table_swap;
  logic       [AXIL_DATA_W-1:0] table_rdata;
  logic                         table_issue;
  logic                         table_read_ack;
  logic                         table_write_ack;
  table_req_t                   table_req;

  assign table_ack       = table_req_q &&
                           (table_decay_q ? bottom_regs_table_rsp.ack : gain_regs_table_rsp.ack);
  assign table_swap = table_decay_q ? map_axil_decay_swap : map_axil_gain_swap;
  assign table_rdata = table_decay_q ? bottom_regs_table_rsp.rdata : gain_regs_table_rsp.rdata;
  assign table_read_ack = table_ack && !table_we_q && !table_stale_q;
  assign table_write_ack = table_ack && table_we_q;
  assign table_issue = !table_req_q && (read_table_q || write_table_q);

  // A bank swap while a read is out may leave the reader on the bank that
  // has just become active. Its data is dropped and the read is issued again,
  // so it is ordered after the swap. Writes never meet a swap because they
  // are refused while a commit is busy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_stale_q <= 1'b0;
    end else if (table_ack || (table_swap && table_req_q && !table_we_q)) begin
      table_stale_q <= !table_ack;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_req_q <= 1'b0;
    end else if (table_ack || table_issue) begin
      table_req_q <= !table_ack;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_we_q    <= 1'b0;
      table_decay_q <= 1'b0;
    end else if (table_issue) begin
      table_we_q    <= !read_table_q;
      table_decay_q <= read_table_q ? read_decay_q : aw_word_q[DECAY_BIT];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_table_q <= 1'b0;
    end else if (read_table_start || table_read_ack) begin
      read_table_q <= read_table_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_table_q <= 1'b0;
    end else if (write_table_start || table_write_ack) begin
      write_table_q <= write_table_start;
    end
  end

  assign table_req.req   = table_req_q;
  assign table_req.we    = table_we_q;
  assign table_req.addr  = table_we_q ? aw_word_q[TABLE_ADDR_W-1:0] : read_table_addr_q;
  assign table_req.wdata = w_data_q;

  always_comb begin
    regs_gain_table_req       = table_req;
    regs_gain_table_req.req   = table_req_q && !table_decay_q;
    regs_bottom_table_req     = table_req;
    regs_bottom_table_req.req = table_req_q && table_decay_q;
  end

  assign axil_map_gain_written  = table_write_ack && !table_decay_q;
  assign axil_map_decay_written = table_write_ack && table_decay_q;

  // --------------------------------------------------------------------------
  // Write response
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (write_answer || table_write_ack || s_axil_bready) begin
      b_valid_q <= write_answer || table_write_ack;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_resp_q <= AXI_RESP_OKAY;
    end else if (write_answer || table_write_ack) begin
      b_resp_q <= write_answer ? write_answer_resp : AXI_RESP_OKAY;
    end
  end

  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp  = b_resp_q;

  // --------------------------------------------------------------------------
  // Read response
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (read_answer || table_read_ack || s_axil_rready) begin
      r_valid_q <= read_answer || table_read_ack;
    end
  end

  // Unmapped addresses read 0 with SLVERR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_data_q <= '0;
      r_resp_q <= AXI_RESP_OKAY;
    end else if (read_answer) begin
      r_data_q <= (read_space == SPACE_REGS && map_axil_read_ok) ? map_axil_read_data : '0;
      r_resp_q <= (read_space == SPACE_REGS && map_axil_read_ok) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end else if (table_read_ack) begin
      r_data_q <= table_rdata;
      r_resp_q <= AXI_RESP_OKAY;
    end
  end

  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata  = r_data_q;
  assign s_axil_rresp  = r_resp_q;

  // --------------------------------------------------------------------------
  // Unused address bits
  // --------------------------------------------------------------------------

  // Byte lanes within a word are selected by WSTRB, so address bits 1:0 are
  // not decoded
  logic unused_byte_addr;
  assign unused_byte_addr = &{1'b0, s_axil_awaddr[WORD_LSB-1:0], s_axil_araddr[WORD_LSB-1:0]};

endmodule
