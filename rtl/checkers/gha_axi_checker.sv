// Assertions of the AXI4 memory master
`include "gha_defs.vh"

module gha_axi_checker #(
    parameter N_TRK = 128,
    parameter N_RD  = 96
) (
    input logic clk,
    input logic rst_n,

    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [`GHA_HTID_W-1:0] m_axi_awid,
    input logic [`GHA_ADDR_W-1:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [`GHA_DATA_W-1:0] m_axi_wdata,
    input logic [`GHA_BE_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [`GHA_HTID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [`GHA_HTID_W-1:0] m_axi_arid,
    input logic [`GHA_ADDR_W-1:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [`GHA_HTID_W-1:0] m_axi_rid,
    input logic [`GHA_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,

    input logic r_wr_valid,
    input logic r_wr_ready,
    input logic [$clog2(N_TRK)-1:0] r_wr_trk,
    input logic r_wr_beat,
    input logic rdb_data_valid,
    input logic [$clog2(N_RD+1)-1:0] rd_inflight,

    input logic ar_valid,
    input logic ar_bypass,
    input logic ar_queue_full,
    input logic r_skid_full,
    input logic r_port_fire,
    input logic mw_valid,
    input logic mw_ready,
    input logic mw_queue_full,
    input logic mw_pop,
    input logic w_job_full,
    input logic w_data_full,
    input logic w_pend_valid_reg,
    input logic [$clog2(N_RD+1)-1:0] rd_count_reg
);

  // payload held until the handshake
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_arvalid && !m_axi_arready) |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_awvalid && !m_axi_awready) |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_wvalid && !m_axi_wready) |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_rvalid && !m_axi_rready) |=> m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ));
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_bvalid && !m_axi_bready) |=> m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ));
  a_r_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (r_wr_valid && !r_wr_ready) |=> r_wr_valid && $stable(
      {r_wr_trk, r_wr_beat}
  ));

  // bursts of one line
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == `GHA_AXI_LEN_LINE && m_axi_arsize == `GHA_AXI_SIZE_32B &&
          m_axi_arburst == `GHA_AXI_BURST_INCR && m_axi_araddr[`GHA_OFFSET_W-1:0] == '0);
  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen == `GHA_AXI_LEN_LINE && m_axi_awsize == `GHA_AXI_SIZE_32B &&
          m_axi_awburst == `GHA_AXI_BURST_INCR && m_axi_awaddr[`GHA_OFFSET_W-1:0] == '0);

  // IDs in flight, beats and limits
  localparam TRK_W = $clog2(N_TRK);

  wire [TRK_W-1:0] ar_trk = m_axi_arid[TRK_W-1:0];
  wire [TRK_W-1:0] aw_trk = m_axi_awid[TRK_W-1:0];
  wire [TRK_W-1:0] r_trk = m_axi_rid[TRK_W-1:0];
  wire [TRK_W-1:0] b_trk = m_axi_bid[TRK_W-1:0];

  logic [N_TRK-1:0] rd_busy;
  logic [N_TRK-1:0] rd_second;
  logic [N_TRK-1:0] wr_busy;
  logic w_second;
  int reads;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire r_fire = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_busy <= '0;
      rd_second <= '0;
      wr_busy <= '0;
      w_second <= 1'b0;
      reads <= 0;
    end else begin
      if (ar_fire) rd_busy[ar_trk] <= 1'b1;
      if (r_fire) begin
        rd_second[r_trk] <= !rd_second[r_trk];
        if (m_axi_rlast) rd_busy[r_trk] <= 1'b0;
      end
      if (aw_fire) wr_busy[aw_trk] <= 1'b1;
      if (b_fire) wr_busy[b_trk] <= 1'b0;
      if (w_fire) w_second <= !w_second;
      reads <= reads + int'(ar_fire) - int'(r_fire && m_axi_rlast);
    end
  end

  a_arid_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_fire |-> int'(m_axi_arid) < N_TRK && !rd_busy[ar_trk]);
  a_awid_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire |-> int'(m_axi_awid) < N_TRK && !wr_busy[aw_trk]);
  a_rid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> int'(m_axi_rid) < N_TRK && rd_busy[r_trk]);
  a_rlast_second :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> m_axi_rlast == rd_second[r_trk]);
  a_bid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_fire |-> int'(m_axi_bid) < N_TRK && wr_busy[b_trk]);
  a_wlast_second :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> m_axi_wlast == w_second);
  a_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads <= N_RD && int'(rd_count_reg) <= N_RD);
  a_inflight_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rd_inflight) == reads);

  // internal queues
  a_ar_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) (ar_valid && !ar_bypass) |-> !ar_queue_full);
  a_r_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n) r_port_fire |-> !r_skid_full);
  a_mw_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) (mw_valid && mw_ready) |-> !mw_queue_full);
  a_w_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) mw_pop |-> !w_job_full);
  a_w_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) rdb_data_valid |-> !w_data_full);
  a_w_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rdb_data_valid == w_pend_valid_reg);

endmodule

bind gha_axi gha_axi_checker #(
    .N_TRK(N_TRK),
    .N_RD (N_RD)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_awid      (m_axi_awid),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awlen     (m_axi_awlen),
    .m_axi_awsize    (m_axi_awsize),
    .m_axi_awburst   (m_axi_awburst),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_wdata     (m_axi_wdata),
    .m_axi_wstrb     (m_axi_wstrb),
    .m_axi_wlast     (m_axi_wlast),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready),
    .m_axi_bid       (m_axi_bid),
    .m_axi_bresp     (m_axi_bresp),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_arid      (m_axi_arid),
    .m_axi_araddr    (m_axi_araddr),
    .m_axi_arlen     (m_axi_arlen),
    .m_axi_arsize    (m_axi_arsize),
    .m_axi_arburst   (m_axi_arburst),
    .m_axi_rvalid    (m_axi_rvalid),
    .m_axi_rready    (m_axi_rready),
    .m_axi_rid       (m_axi_rid),
    .m_axi_rdata     (m_axi_rdata),
    .m_axi_rresp     (m_axi_rresp),
    .m_axi_rlast     (m_axi_rlast),
    .r_wr_valid      (r_wr_valid),
    .r_wr_ready      (r_wr_ready),
    .r_wr_trk        (r_wr_trk),
    .r_wr_beat       (r_wr_beat),
    .rdb_data_valid  (rdb_data_valid),
    .rd_inflight     (rd_inflight),
    .ar_valid        (ar_valid),
    .ar_bypass       (ar_bypass),
    .ar_queue_full   (ar_queue_full),
    .r_skid_full     (r_skid_full),
    .r_port_fire     (r_port_fire),
    .mw_valid        (mw_valid),
    .mw_ready        (mw_ready),
    .mw_queue_full   (mw_queue_full),
    .mw_pop          (mw_pop),
    .w_job_full      (w_job_full),
    .w_data_full     (w_data_full),
    .w_pend_valid_reg(w_pend_valid_reg),
    .rd_count_reg    (rd_count_reg)
);
