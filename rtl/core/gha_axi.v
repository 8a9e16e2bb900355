// AXI4 memory master, tracker index as the AXI ID
`include "gha_defs.vh"

// A read named at S5 is loaded straight into the AR register when nothing is
// waiting. Otherwise its tracker index is queued and its line fetched from a
// line table, with at most N_RD reads in flight. R beats pass a two-entry skid
// buffer into the data buffer, and write jobs drive AW and, in the same order,
// W beats read from the data buffer. The error log keeps its own copy of the
// line tables because an R and a B error can arrive in one cycle, and the
// requester of each tracker, noted at allocation.
module gha_axi #(
    parameter N_REQ = 16,
    parameter N_TRK = 128,
    parameter N_RD  = 96
) (
    input wire clk,
    input wire rst_n,

    // memory reads from the decision
    input wire ar_valid,
    input wire [$clog2(N_TRK)-1:0] ar_trk,
    input wire [`GHA_LINE_W-1:0] ar_line,

    // memory write jobs from the trackers
    input wire mw_valid,
    input wire [$clog2(N_TRK)-1:0] mw_trk,
    input wire [`GHA_LINE_W-1:0] mw_line,
    input wire mw_masked,
    output wire mw_ready,

    // tracker allocation, for the requester in the error log
    input wire alloc_valid,
    input wire [$clog2(N_TRK)-1:0] alloc_trk,
    input wire [$clog2(N_REQ)-1:0] alloc_src,
    input wire recall_valid,
    input wire [$clog2(N_TRK)-1:0] recall_trk,
    input wire [$clog2(N_REQ)-1:0] recall_src,

    // AXI4 master
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`GHA_HTID_W-1:0] m_axi_awid,
    output wire [`GHA_ADDR_W-1:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire [3:0] m_axi_awqos,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    output wire [`GHA_DATA_W-1:0] m_axi_wdata,
    output wire [`GHA_BE_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    input wire [`GHA_HTID_W-1:0] m_axi_bid,
    // verilator lint_off UNUSEDSIGNAL
    // bit 0 only tells EXOKAY from OKAY
    input wire [1:0] m_axi_bresp,
    // verilator lint_on UNUSEDSIGNAL
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    output wire [`GHA_HTID_W-1:0] m_axi_arid,
    output wire [`GHA_ADDR_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire [3:0] m_axi_arqos,
    input wire m_axi_rvalid,
    output wire m_axi_rready,
    input wire [`GHA_HTID_W-1:0] m_axi_rid,
    input wire [`GHA_DATA_W-1:0] m_axi_rdata,
    // verilator lint_off UNUSEDSIGNAL
    // bit 0 only tells EXOKAY from OKAY
    input wire [1:0] m_axi_rresp,
    // verilator lint_on UNUSEDSIGNAL
    input wire m_axi_rlast,

    // R beats into the data buffer
    output wire r_wr_valid,
    output wire [$clog2(N_TRK)-1:0] r_wr_trk,
    output wire r_wr_beat,
    output wire [`GHA_DATA_W-1:0] r_wr_data,
    output wire r_wr_poison,
    input wire r_wr_ready,

    // W data from the data buffer, read client B
    output wire rdb_valid,
    output wire [$clog2(N_TRK)-1:0] rdb_trk,
    output wire rdb_beat,
    input wire rdb_ready,
    input wire [`GHA_DATA_W-1:0] rdb_data,
    input wire [`GHA_BE_W-1:0] rdb_strb,
    input wire rdb_data_valid,

    // completions to the trackers
    output wire rd_done_valid,
    output wire [$clog2(N_TRK)-1:0] rd_done_trk,
    output wire rd_done_err,
    output wire wr_done_valid,
    output wire [$clog2(N_TRK)-1:0] wr_done_trk,
    output wire wr_done_err,

    output wire [$clog2(N_RD+1)-1:0] rd_inflight,

    // error log, reads
    output wire err_valid,
    output wire [`GHA_ERRC_W-1:0] err_class,
    output wire [$clog2(N_REQ)-1:0] err_src,
    output wire [`GHA_LINE_W-1:0] err_line,

    // error log, writes
    output wire err_wr_valid,
    output wire [`GHA_ERRC_W-1:0] err_wr_class,
    output wire [$clog2(N_REQ)-1:0] err_wr_src,
    output wire [`GHA_LINE_W-1:0] err_wr_line,

    // events
    output wire evt_ar,
    output wire evt_r_beat,
    output wire evt_aw,
    output wire evt_b
);

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);
  localparam HTID_W = `GHA_HTID_W;
  localparam LINE_W = `GHA_LINE_W;
  localparam DATA_W = `GHA_DATA_W;
  localparam BE_W = `GHA_BE_W;
  localparam RD_CNT_W = $clog2(N_RD + 1);
  localparam [RD_CNT_W-1:0] RD_LIMIT = N_RD[RD_CNT_W-1:0];
  localparam AR_QUEUE_DEPTH = N_TRK;
  localparam R_SKID_DEPTH = 2;
  localparam MW_QUEUE_DEPTH = 4;
  localparam W_JOB_DEPTH = 4;
  localparam W_DATA_DEPTH = 4;

  // R skid entry
  localparam R_DATA_LSB = 0;
  localparam R_ERR_BIT = R_DATA_LSB + DATA_W;
  localparam R_TRK_LSB = R_ERR_BIT + 1;
  localparam R_ENTRY_W = R_TRK_LSB + TRK_W;

  // memory write job
  localparam MW_MASKED_BIT = 0;
  localparam MW_LINE_LSB = MW_MASKED_BIT + 1;
  localparam MW_TRK_LSB = MW_LINE_LSB + LINE_W;
  localparam MW_ENTRY_W = MW_TRK_LSB + TRK_W;

  // W job and W beat
  localparam WJ_MASKED_BIT = 0;
  localparam WJ_TRK_LSB = WJ_MASKED_BIT + 1;
  localparam WJ_ENTRY_W = WJ_TRK_LSB + TRK_W;
  localparam WD_DATA_LSB = 0;
  localparam WD_STRB_LSB = WD_DATA_LSB + DATA_W;
  localparam WD_LAST_BIT = WD_STRB_LSB + BE_W;
  localparam WD_ENTRY_W = WD_LAST_BIT + 1;

  // Ports stay closed in the cycle that leaves reset.
  reg active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else begin
      active_reg <= 1'b1;
    end
  end

  // AR channel
  reg arvalid_reg;
  reg [TRK_W-1:0] arid_reg;
  reg [LINE_W-1:0] arline_reg;
  reg fetch_valid_reg;
  reg [TRK_W-1:0] fetch_trk_reg;
  reg [RD_CNT_W-1:0] rd_count_reg;
  reg [RD_CNT_W-1:0] rd_inflight_reg;

  wire ar_queue_empty;
  wire ar_queue_full;
  wire [TRK_W-1:0] ar_queue_head;
  wire [$clog2(AR_QUEUE_DEPTH+1)-1:0] ar_queue_count;
  wire [LINE_W-1:0] fetch_line_ram;

  wire ar_free = !arvalid_reg || m_axi_arready;
  wire rd_slot_free = (rd_count_reg < RD_LIMIT);
  wire fetch_move = fetch_valid_reg && ar_free;
  wire ar_bypass = ar_valid && ar_queue_empty && !fetch_valid_reg && ar_free && rd_slot_free;
  wire fetch_pop = !ar_queue_empty && rd_slot_free && (!fetch_valid_reg || fetch_move);
  wire ar_fire = arvalid_reg && m_axi_arready;
  wire r_port_fire = m_axi_rvalid && m_axi_rready;
  wire r_port_last = r_port_fire && m_axi_rlast;

  gha_fifo #(
      .WIDTH(TRK_W),
      .DEPTH(AR_QUEUE_DEPTH)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ar_valid && !ar_bypass),
      .push_data(ar_trk),
      .pop      (fetch_pop),
      .pop_data (ar_queue_head),
      .empty    (ar_queue_empty),
      .full     (ar_queue_full),
      .count    (ar_queue_count)
  );

  gha_ram_1r1w #(
      .DEPTH(N_TRK),
      .WIDTH(LINE_W)
  ) u_ar_line (
      .clk    (clk),
      .wr_en  (ar_valid),
      .wr_addr(ar_trk),
      .wr_data(ar_line),
      .rd_en  (fetch_pop),
      .rd_addr(ar_queue_head),
      .rd_data(fetch_line_ram)
  );

  // The fetch stage uses the line table output directly, because the table
  // answers in the cycle after the pop and holds it until the next pop.
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_reg <= 1'b0;
    end else if (fetch_pop) begin
      fetch_valid_reg <= 1'b1;
    end else if (fetch_move) begin
      fetch_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fetch_pop) begin
      fetch_trk_reg <= ar_queue_head;
    end
  end

  // AR register
  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid_reg <= 1'b0;
    end else begin
      arvalid_reg <= fetch_move || ar_bypass || (arvalid_reg && !m_axi_arready);
    end
  end

  always @(posedge clk) begin
    if (fetch_move) begin
      arid_reg   <= fetch_trk_reg;
      arline_reg <= fetch_line_ram;
    end else if (ar_bypass) begin
      arid_reg   <= ar_trk;
      arline_reg <= ar_line;
    end
  end

  // reads in flight, counted from the AR register or fetch stage for the limit
  // and from the AR handshake for the high-water mark
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_count_reg <= {RD_CNT_W{1'b0}};
      rd_inflight_reg <= {RD_CNT_W{1'b0}};
    end else begin
      rd_count_reg <= rd_count_reg + {{(RD_CNT_W - 1) {1'b0}}, fetch_pop || ar_bypass} -
          {{(RD_CNT_W - 1) {1'b0}}, r_port_last};
      rd_inflight_reg <= rd_inflight_reg + {{(RD_CNT_W - 1) {1'b0}}, ar_fire} -
          {{(RD_CNT_W - 1) {1'b0}}, r_port_last};
    end
  end

  assign m_axi_arvalid = arvalid_reg;
  generate
    if (HTID_W > TRK_W) begin : g_arid_pad
      assign m_axi_arid = {{(HTID_W - TRK_W) {1'b0}}, arid_reg};
    end else begin : g_arid_full
      assign m_axi_arid = arid_reg;
    end
  endgenerate

  assign m_axi_araddr  = {arline_reg, {`GHA_OFFSET_W{1'b0}}};
  assign m_axi_arlen   = `GHA_AXI_LEN_LINE;
  assign m_axi_arsize  = `GHA_AXI_SIZE_32B;
  assign m_axi_arburst = `GHA_AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'b0000;
  assign rd_inflight   = rd_inflight_reg;

  // R channel

  wire r_skid_empty;
  wire r_skid_full;
  wire [R_ENTRY_W-1:0] r_skid_head;
  wire [$clog2(R_SKID_DEPTH+1)-1:0] r_skid_count;
  wire [R_ENTRY_W-1:0] r_skid_push_data = {m_axi_rid[TRK_W-1:0], m_axi_rresp[1], m_axi_rdata};

  assign m_axi_rready = active_reg && !r_skid_full;

  gha_fifo #(
      .WIDTH(R_ENTRY_W),
      .DEPTH(R_SKID_DEPTH)
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (r_port_fire),
      .push_data(r_skid_push_data),
      .pop      (r_wr_valid && r_wr_ready),
      .pop_data (r_skid_head),
      .empty    (r_skid_empty),
      .full     (r_skid_full),
      .count    (r_skid_count)
  );

  reg [N_TRK-1:0] r_beat_reg;
  reg [N_TRK-1:0] r_err_reg;
  reg rd_done_valid_reg;
  reg [TRK_W-1:0] rd_done_trk_reg;
  reg rd_done_err_reg;

  wire [TRK_W-1:0] r_trk = r_skid_head[R_TRK_LSB+:TRK_W];
  wire r_err = r_skid_head[R_ERR_BIT];
  wire r_beat = r_beat_reg[r_trk];
  wire r_pop = r_wr_valid && r_wr_ready;

  assign r_wr_valid = !r_skid_empty;
  assign r_wr_trk = r_trk;
  assign r_wr_beat = r_beat;
  assign r_wr_data = r_skid_head[R_DATA_LSB+:DATA_W];
  assign r_wr_poison = r_err;

  // beat count and error of each read
  always @(posedge clk) begin
    if (!rst_n) begin
      r_beat_reg <= {N_TRK{1'b0}};
      r_err_reg  <= {N_TRK{1'b0}};
    end else if (r_pop) begin
      r_beat_reg[r_trk] <= !r_beat;
      r_err_reg[r_trk]  <= r_err && !r_beat;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_done_valid_reg <= 1'b0;
    end else begin
      rd_done_valid_reg <= r_pop && r_beat;
    end
  end

  always @(posedge clk) begin
    if (r_pop && r_beat) begin
      rd_done_trk_reg <= r_trk;
      rd_done_err_reg <= r_err || r_err_reg[r_trk];
    end
  end

  assign rd_done_valid = rd_done_valid_reg;
  assign rd_done_trk   = rd_done_trk_reg;
  assign rd_done_err   = rd_done_err_reg;

  // Requester of each tracker. A victim recall is noted with requester 0 and a
  // walk recall with the exiting requester.
  reg [REQ_W-1:0] requester_reg[0:N_TRK-1];

  always @(posedge clk) begin
    if (alloc_valid) begin
      requester_reg[alloc_trk] <= alloc_src;
    end
    if (recall_valid) begin
      requester_reg[recall_trk] <= recall_src;
    end
  end

  // Read error log, line from a second copy of the AR line table. The error is taken at the R
  // handshake, ahead of the skid buffer, so that its event follows the beat by one cycle like a
  // B error.
  reg  err_valid_reg;
  reg  [REQ_W-1:0] err_src_reg;
  wire [TRK_W-1:0] r_port_trk = m_axi_rid[TRK_W-1:0];
  wire err_lookup = r_port_fire && m_axi_rresp[1];

  gha_ram_1r1w #(
      .DEPTH(N_TRK),
      .WIDTH(LINE_W)
  ) u_ar_err_line (
      .clk    (clk),
      .wr_en  (ar_valid),
      .wr_addr(ar_trk),
      .wr_data(ar_line),
      .rd_en  (err_lookup),
      .rd_addr(r_port_trk),
      .rd_data(err_line)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= err_lookup;
    end
  end

  always @(posedge clk) begin
    if (err_lookup) begin
      err_src_reg <= requester_reg[r_port_trk];
    end
  end

  assign err_valid = err_valid_reg;
  assign err_class = `GHA_ERRC_AXI_READ;
  assign err_src   = err_src_reg;

  // AW channel

  wire mw_queue_empty;
  wire mw_queue_full;
  wire [MW_ENTRY_W-1:0] mw_queue_head;
  wire [$clog2(MW_QUEUE_DEPTH+1)-1:0] mw_queue_count;
  wire [MW_ENTRY_W-1:0] mw_push_data = {mw_trk, mw_line, mw_masked};
  wire w_job_full;

  assign mw_ready = active_reg && !mw_queue_full;

  reg awvalid_reg;
  reg [TRK_W-1:0] awid_reg;
  reg [LINE_W-1:0] awline_reg;

  wire aw_free = !awvalid_reg || m_axi_awready;
  wire mw_pop = !mw_queue_empty && aw_free && !w_job_full;
  wire [TRK_W-1:0] mw_head_trk = mw_queue_head[MW_TRK_LSB+:TRK_W];
  wire [LINE_W-1:0] mw_head_line = mw_queue_head[MW_LINE_LSB+:LINE_W];
  wire mw_head_masked = mw_queue_head[MW_MASKED_BIT];

  gha_fifo #(
      .WIDTH(MW_ENTRY_W),
      .DEPTH(MW_QUEUE_DEPTH)
  ) u_mw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mw_valid && mw_ready),
      .push_data(mw_push_data),
      .pop      (mw_pop),
      .pop_data (mw_queue_head),
      .empty    (mw_queue_empty),
      .full     (mw_queue_full),
      .count    (mw_queue_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg <= 1'b0;
    end else begin
      awvalid_reg <= mw_pop || (awvalid_reg && !m_axi_awready);
    end
  end

  always @(posedge clk) begin
    if (mw_pop) begin
      awid_reg   <= mw_head_trk;
      awline_reg <= mw_head_line;
    end
  end

  assign m_axi_awvalid = awvalid_reg;
  generate
    if (HTID_W > TRK_W) begin : g_awid_pad
      assign m_axi_awid = {{(HTID_W - TRK_W) {1'b0}}, awid_reg};
    end else begin : g_awid_full
      assign m_axi_awid = awid_reg;
    end
  endgenerate

  assign m_axi_awaddr  = {awline_reg, {`GHA_OFFSET_W{1'b0}}};
  assign m_axi_awlen   = `GHA_AXI_LEN_LINE;
  assign m_axi_awsize  = `GHA_AXI_SIZE_32B;
  assign m_axi_awburst = `GHA_AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'b0000;

  // W channel, jobs in AW order

  wire w_job_empty;
  wire [WJ_ENTRY_W-1:0] w_job_head;
  wire [$clog2(W_JOB_DEPTH+1)-1:0] w_job_count;
  wire [WJ_ENTRY_W-1:0] w_job_push_data = {mw_head_trk, mw_head_masked};

  reg w_beat_reg;
  reg w_pend_valid_reg;
  reg w_pend_last_reg;
  reg w_pend_masked_reg;

  wire w_data_empty;
  wire w_data_full;
  wire [WD_ENTRY_W-1:0] w_data_head;
  wire [$clog2(W_DATA_DEPTH+1)-1:0] w_data_count;

  // A read is sent only when its beat has a place in the W buffer.
  localparam W_CNT_W = $clog2(W_DATA_DEPTH + 1) + 1;
  localparam [W_CNT_W-1:0] W_DATA_LIMIT = W_DATA_DEPTH[W_CNT_W-1:0];
  wire [W_CNT_W-1:0] w_committed = {1'b0, w_data_count} + {{(W_CNT_W - 1) {1'b0}}, w_pend_valid_reg};
  wire w_room = (w_committed < W_DATA_LIMIT);
  wire w_rd_fire = rdb_valid && rdb_ready;
  wire w_job_pop = w_rd_fire && w_beat_reg;
  wire [BE_W-1:0] w_strb = w_pend_masked_reg ? rdb_strb : {BE_W{1'b1}};
  wire [WD_ENTRY_W-1:0] w_data_push_data = {w_pend_last_reg, w_strb, rdb_data};

  gha_fifo #(
      .WIDTH(WJ_ENTRY_W),
      .DEPTH(W_JOB_DEPTH)
  ) u_w_job (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (mw_pop),
      .push_data(w_job_push_data),
      .pop      (w_job_pop),
      .pop_data (w_job_head),
      .empty    (w_job_empty),
      .full     (w_job_full),
      .count    (w_job_count)
  );

  assign rdb_valid = !w_job_empty && w_room;
  assign rdb_trk   = w_job_head[WJ_TRK_LSB+:TRK_W];
  assign rdb_beat  = w_beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_beat_reg <= 1'b0;
      w_pend_valid_reg <= 1'b0;
    end else begin
      w_pend_valid_reg <= w_rd_fire;
      if (w_rd_fire) begin
        w_beat_reg <= !w_beat_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (w_rd_fire) begin
      w_pend_last_reg   <= w_beat_reg;
      w_pend_masked_reg <= w_job_head[WJ_MASKED_BIT];
    end
  end

  gha_fifo #(
      .WIDTH(WD_ENTRY_W),
      .DEPTH(W_DATA_DEPTH)
  ) u_w_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rdb_data_valid),
      .push_data(w_data_push_data),
      .pop      (m_axi_wvalid && m_axi_wready),
      .pop_data (w_data_head),
      .empty    (w_data_empty),
      .full     (w_data_full),
      .count    (w_data_count)
  );

  assign m_axi_wvalid = !w_data_empty;
  assign m_axi_wdata  = w_data_head[WD_DATA_LSB+:DATA_W];
  assign m_axi_wstrb  = w_data_head[WD_STRB_LSB+:BE_W];
  assign m_axi_wlast  = w_data_head[WD_LAST_BIT];

  // B channel

  reg bready_reg;
  reg wr_done_valid_reg;
  reg [TRK_W-1:0] wr_done_trk_reg;
  reg wr_done_err_reg;
  reg err_wr_valid_reg;
  reg [REQ_W-1:0] err_wr_src_reg;

  wire b_fire = m_axi_bvalid && bready_reg;
  wire b_err = m_axi_bresp[1];
  wire err_wr_lookup = b_fire && b_err;

  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg <= 1'b0;
      wr_done_valid_reg <= 1'b0;
      err_wr_valid_reg <= 1'b0;
    end else begin
      bready_reg <= 1'b1;
      wr_done_valid_reg <= b_fire;
      err_wr_valid_reg <= err_wr_lookup;
    end
  end

  always @(posedge clk) begin
    if (b_fire) begin
      wr_done_trk_reg <= m_axi_bid[TRK_W-1:0];
      wr_done_err_reg <= b_err;
    end
    if (err_wr_lookup) begin
      err_wr_src_reg <= requester_reg[m_axi_bid[TRK_W-1:0]];
    end
  end

  // write error log, line of each write kept from its AW
  gha_ram_1r1w #(
      .DEPTH(N_TRK),
      .WIDTH(LINE_W)
  ) u_wr_err_line (
      .clk    (clk),
      .wr_en  (mw_pop),
      .wr_addr(mw_head_trk),
      .wr_data(mw_head_line),
      .rd_en  (err_wr_lookup),
      .rd_addr(m_axi_bid[TRK_W-1:0]),
      .rd_data(err_wr_line)
  );

  assign m_axi_bready = bready_reg;
  assign wr_done_valid = wr_done_valid_reg;
  assign wr_done_trk = wr_done_trk_reg;
  assign wr_done_err = wr_done_err_reg;
  assign err_wr_valid = err_wr_valid_reg;
  assign err_wr_class = `GHA_ERRC_AXI_WRITE;
  assign err_wr_src = err_wr_src_reg;


  // verilator lint_off UNUSEDSIGNAL
  // The queues cannot fill by construction and only the bound checker reads
  // their flags. ID bits above the tracker index are zero in the small build.
  wire unused_ok = &{
    1'b0,
    ar_queue_full,
    ar_queue_count,
    r_skid_count,
    mw_queue_count,
    w_job_count,
    w_data_full,
    m_axi_rid,
    m_axi_bid
  };
  // verilator lint_on UNUSEDSIGNAL

  // events
  reg evt_ar_reg;
  reg evt_r_beat_reg;
  reg evt_aw_reg;
  reg evt_b_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_ar_reg <= 1'b0;
      evt_r_beat_reg <= 1'b0;
      evt_aw_reg <= 1'b0;
      evt_b_reg <= 1'b0;
    end else begin
      evt_ar_reg <= ar_fire;
      evt_r_beat_reg <= r_port_fire;
      evt_aw_reg <= awvalid_reg && m_axi_awready;
      evt_b_reg <= b_fire;
    end
  end

  assign evt_ar = evt_ar_reg;
  assign evt_r_beat = evt_r_beat_reg;
  assign evt_aw = evt_aw_reg;
  assign evt_b = evt_b_reg;

endmodule
