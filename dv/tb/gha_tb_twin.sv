// Second home fed with the same inputs but no debug access, compared port by port
`include "gha_defs.vh"

module gha_tb_twin #(
    parameter N_REQ = 16,
    parameter SF_WAYS = 16,
    parameter SF_SETS = 4096,
    parameter N_TRK = 128,
    parameter N_RD = 96
);
  import gha_tb_pkg::*;

  // outputs of the second home
  wire [N_REQ-1:0] s_req_crd_rtn;
  wire m_snp_valid;
  wire [`GHA_SNP_OP_W-1:0] m_snp_opcode;
  wire [`GHA_NODE_W-1:0] m_snp_tgt;
  wire [`GHA_HTID_W-1:0] m_snp_htid;
  wire [`GHA_ADDR_W-1:0] m_snp_addr;
  wire [`GHA_NODE_W-1:0] m_snp_fwd_id;
  wire [`GHA_TXN_W-1:0] m_snp_fwd_txn_id;
  wire m_snp_ack_to_req;
  wire s_rsp_crd_rtn;
  wire m_rsp_valid;
  wire [`GHA_RSP_OP_W-1:0] m_rsp_opcode;
  wire [`GHA_NODE_W-1:0] m_rsp_tgt;
  wire [`GHA_TXN_W-1:0] m_rsp_txn_id;
  wire [`GHA_HTID_W-1:0] m_rsp_htid;
  wire [`GHA_STATE_W-1:0] m_rsp_state;
  wire [`GHA_ACKCNT_W-1:0] m_rsp_ack_cnt;
  wire m_rsp_fwd;
  wire [`GHA_ERR_W-1:0] m_rsp_err;
  wire s_dat_crd_rtn;
  wire m_dat_valid;
  wire [`GHA_DAT_OP_W-1:0] m_dat_opcode;
  wire [`GHA_NODE_W-1:0] m_dat_tgt;
  wire [`GHA_TXN_W-1:0] m_dat_txn_id;
  wire [`GHA_HTID_W-1:0] m_dat_htid;
  wire m_dat_beat;
  wire [`GHA_DATA_W-1:0] m_dat_data;
  wire m_dat_poison;
  wire [`GHA_STATE_W-1:0] m_dat_state;
  wire [`GHA_ACKCNT_W-1:0] m_dat_ack_cnt;
  wire [`GHA_ERR_W-1:0] m_dat_err;
  wire m_axi_awvalid;
  wire [`GHA_HTID_W-1:0] m_axi_awid;
  wire [`GHA_ADDR_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire [3:0] m_axi_awqos;
  wire m_axi_wvalid;
  wire [`GHA_DATA_W-1:0] m_axi_wdata;
  wire [`GHA_BE_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire [`GHA_HTID_W-1:0] m_axi_arid;
  wire [`GHA_ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire [3:0] m_axi_arqos;
  wire m_axi_rready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire [N_REQ-1:0] dom_ack;
  wire irq;

  // The second home sees every APB access of the first as a read of ID,
  // so its PREADY and PSLVERR follow the same handshake with no debug
  // register touched.
  wire twin_pwrite = 1'b0;
  wire [`GHA_APB_ADDR_W-1:0] twin_paddr = REG_ID;
  wire [31:0] twin_pwdata = 32'h0;
  wire [3:0] twin_pstrb = 4'h0;

  gha_top #(
      .N_REQ(N_REQ),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS),
      .N_TRK(N_TRK),
      .N_RD(N_RD)
  ) u_dut (
      .clk(gha_tb.clk),
      .rst_n(gha_tb.rst_n),
      .s_req_valid(gha_tb.s_req_valid),
      .s_req_opcode(gha_tb.s_req_opcode),
      .s_req_src(gha_tb.s_req_src),
      .s_req_txn_id(gha_tb.s_req_txn_id),
      .s_req_qos(gha_tb.s_req_qos),
      .s_req_addr(gha_tb.s_req_addr),
      .s_req_atomic_op(gha_tb.s_req_atomic_op),
      .s_req_size(gha_tb.s_req_size),
      .s_req_stash_valid(gha_tb.s_req_stash_valid),
      .s_req_stash_tgt(gha_tb.s_req_stash_tgt),
      .s_req_crd_rtn(s_req_crd_rtn),
      .m_snp_valid(m_snp_valid),
      .m_snp_opcode(m_snp_opcode),
      .m_snp_tgt(m_snp_tgt),
      .m_snp_htid(m_snp_htid),
      .m_snp_addr(m_snp_addr),
      .m_snp_fwd_id(m_snp_fwd_id),
      .m_snp_fwd_txn_id(m_snp_fwd_txn_id),
      .m_snp_ack_to_req(m_snp_ack_to_req),
      .m_snp_crd_rtn(gha_tb.m_snp_crd_rtn),
      .s_rsp_valid(gha_tb.s_rsp_valid),
      .s_rsp_opcode(gha_tb.s_rsp_opcode),
      .s_rsp_src(gha_tb.s_rsp_src),
      .s_rsp_htid(gha_tb.s_rsp_htid),
      .s_rsp_txn_id(gha_tb.s_rsp_txn_id),
      .s_rsp_state(gha_tb.s_rsp_state),
      .s_rsp_with_data(gha_tb.s_rsp_with_data),
      .s_rsp_pass_dirty(gha_tb.s_rsp_pass_dirty),
      .s_rsp_from_buf(gha_tb.s_rsp_from_buf),
      .s_rsp_crd_rtn(s_rsp_crd_rtn),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_opcode(m_rsp_opcode),
      .m_rsp_tgt(m_rsp_tgt),
      .m_rsp_txn_id(m_rsp_txn_id),
      .m_rsp_htid(m_rsp_htid),
      .m_rsp_state(m_rsp_state),
      .m_rsp_ack_cnt(m_rsp_ack_cnt),
      .m_rsp_fwd(m_rsp_fwd),
      .m_rsp_err(m_rsp_err),
      .m_rsp_crd_rtn(gha_tb.m_rsp_crd_rtn),
      .s_dat_valid(gha_tb.s_dat_valid),
      .s_dat_opcode(gha_tb.s_dat_opcode),
      .s_dat_src(gha_tb.s_dat_src),
      .s_dat_htid(gha_tb.s_dat_htid),
      .s_dat_beat(gha_tb.s_dat_beat),
      .s_dat_data(gha_tb.s_dat_data),
      .s_dat_be(gha_tb.s_dat_be),
      .s_dat_poison(gha_tb.s_dat_poison),
      .s_dat_crd_rtn(s_dat_crd_rtn),
      .m_dat_valid(m_dat_valid),
      .m_dat_opcode(m_dat_opcode),
      .m_dat_tgt(m_dat_tgt),
      .m_dat_txn_id(m_dat_txn_id),
      .m_dat_htid(m_dat_htid),
      .m_dat_beat(m_dat_beat),
      .m_dat_data(m_dat_data),
      .m_dat_poison(m_dat_poison),
      .m_dat_state(m_dat_state),
      .m_dat_ack_cnt(m_dat_ack_cnt),
      .m_dat_err(m_dat_err),
      .m_dat_crd_rtn(gha_tb.m_dat_crd_rtn),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(gha_tb.m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(gha_tb.m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(gha_tb.m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(gha_tb.m_axi_bid),
      .m_axi_bresp(gha_tb.m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(gha_tb.m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_rvalid(gha_tb.m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(gha_tb.m_axi_rid),
      .m_axi_rdata(gha_tb.m_axi_rdata),
      .m_axi_rresp(gha_tb.m_axi_rresp),
      .m_axi_rlast(gha_tb.m_axi_rlast),
      .s_apb_psel(gha_tb.s_apb_psel),
      .s_apb_penable(gha_tb.s_apb_penable),
      .s_apb_pwrite(twin_pwrite),
      .s_apb_paddr(twin_paddr),
      .s_apb_pwdata(twin_pwdata),
      .s_apb_pstrb(twin_pstrb),
      .s_apb_pprot(gha_tb.s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .dom_req(gha_tb.dom_req),
      .dom_ack(dom_ack),
      .irq(irq)
  );

  // every port but the read data
  longint compared_cycles;
  int mismatches[string];

  function automatic void differ(string port, logic [255:0] first, logic [255:0] second);
    if (!mismatches.exists(port)) mismatches[port] = 0;
    mismatches[port]++;
    if (mismatches[port] <= 3) begin
      tb_error($sformatf("port %s differs from the home without debug access: %h, without %h", port, first, second));
    end
  endfunction

  always @(posedge gha_tb.clk) begin
    compared_cycles++;
    if (gha_tb.s_req_crd_rtn !== s_req_crd_rtn)
      differ("s_req_crd_rtn", 256'(gha_tb.s_req_crd_rtn), 256'(s_req_crd_rtn));
    if (gha_tb.m_snp_valid !== m_snp_valid) differ("m_snp_valid", 256'(gha_tb.m_snp_valid), 256'(m_snp_valid));
    if (gha_tb.m_snp_opcode !== m_snp_opcode) differ("m_snp_opcode", 256'(gha_tb.m_snp_opcode), 256'(m_snp_opcode));
    if (gha_tb.m_snp_tgt !== m_snp_tgt) differ("m_snp_tgt", 256'(gha_tb.m_snp_tgt), 256'(m_snp_tgt));
    if (gha_tb.m_snp_htid !== m_snp_htid) differ("m_snp_htid", 256'(gha_tb.m_snp_htid), 256'(m_snp_htid));
    if (gha_tb.m_snp_addr !== m_snp_addr) differ("m_snp_addr", 256'(gha_tb.m_snp_addr), 256'(m_snp_addr));
    if (gha_tb.m_snp_fwd_id !== m_snp_fwd_id) differ("m_snp_fwd_id", 256'(gha_tb.m_snp_fwd_id), 256'(m_snp_fwd_id));
    if (gha_tb.m_snp_fwd_txn_id !== m_snp_fwd_txn_id)
      differ("m_snp_fwd_txn_id", 256'(gha_tb.m_snp_fwd_txn_id), 256'(m_snp_fwd_txn_id));
    if (gha_tb.m_snp_ack_to_req !== m_snp_ack_to_req)
      differ("m_snp_ack_to_req", 256'(gha_tb.m_snp_ack_to_req), 256'(m_snp_ack_to_req));
    if (gha_tb.s_rsp_crd_rtn !== s_rsp_crd_rtn)
      differ("s_rsp_crd_rtn", 256'(gha_tb.s_rsp_crd_rtn), 256'(s_rsp_crd_rtn));
    if (gha_tb.m_rsp_valid !== m_rsp_valid) differ("m_rsp_valid", 256'(gha_tb.m_rsp_valid), 256'(m_rsp_valid));
    if (gha_tb.m_rsp_opcode !== m_rsp_opcode) differ("m_rsp_opcode", 256'(gha_tb.m_rsp_opcode), 256'(m_rsp_opcode));
    if (gha_tb.m_rsp_tgt !== m_rsp_tgt) differ("m_rsp_tgt", 256'(gha_tb.m_rsp_tgt), 256'(m_rsp_tgt));
    if (gha_tb.m_rsp_txn_id !== m_rsp_txn_id) differ("m_rsp_txn_id", 256'(gha_tb.m_rsp_txn_id), 256'(m_rsp_txn_id));
    if (gha_tb.m_rsp_htid !== m_rsp_htid) differ("m_rsp_htid", 256'(gha_tb.m_rsp_htid), 256'(m_rsp_htid));
    if (gha_tb.m_rsp_state !== m_rsp_state) differ("m_rsp_state", 256'(gha_tb.m_rsp_state), 256'(m_rsp_state));
    if (gha_tb.m_rsp_ack_cnt !== m_rsp_ack_cnt)
      differ("m_rsp_ack_cnt", 256'(gha_tb.m_rsp_ack_cnt), 256'(m_rsp_ack_cnt));
    if (gha_tb.m_rsp_fwd !== m_rsp_fwd) differ("m_rsp_fwd", 256'(gha_tb.m_rsp_fwd), 256'(m_rsp_fwd));
    if (gha_tb.m_rsp_err !== m_rsp_err) differ("m_rsp_err", 256'(gha_tb.m_rsp_err), 256'(m_rsp_err));
    if (gha_tb.s_dat_crd_rtn !== s_dat_crd_rtn)
      differ("s_dat_crd_rtn", 256'(gha_tb.s_dat_crd_rtn), 256'(s_dat_crd_rtn));
    if (gha_tb.m_dat_valid !== m_dat_valid) differ("m_dat_valid", 256'(gha_tb.m_dat_valid), 256'(m_dat_valid));
    if (gha_tb.m_dat_opcode !== m_dat_opcode) differ("m_dat_opcode", 256'(gha_tb.m_dat_opcode), 256'(m_dat_opcode));
    if (gha_tb.m_dat_tgt !== m_dat_tgt) differ("m_dat_tgt", 256'(gha_tb.m_dat_tgt), 256'(m_dat_tgt));
    if (gha_tb.m_dat_txn_id !== m_dat_txn_id) differ("m_dat_txn_id", 256'(gha_tb.m_dat_txn_id), 256'(m_dat_txn_id));
    if (gha_tb.m_dat_htid !== m_dat_htid) differ("m_dat_htid", 256'(gha_tb.m_dat_htid), 256'(m_dat_htid));
    if (gha_tb.m_dat_beat !== m_dat_beat) differ("m_dat_beat", 256'(gha_tb.m_dat_beat), 256'(m_dat_beat));
    if (gha_tb.m_dat_data !== m_dat_data) differ("m_dat_data", 256'(gha_tb.m_dat_data), 256'(m_dat_data));
    if (gha_tb.m_dat_poison !== m_dat_poison) differ("m_dat_poison", 256'(gha_tb.m_dat_poison), 256'(m_dat_poison));
    if (gha_tb.m_dat_state !== m_dat_state) differ("m_dat_state", 256'(gha_tb.m_dat_state), 256'(m_dat_state));
    if (gha_tb.m_dat_ack_cnt !== m_dat_ack_cnt)
      differ("m_dat_ack_cnt", 256'(gha_tb.m_dat_ack_cnt), 256'(m_dat_ack_cnt));
    if (gha_tb.m_dat_err !== m_dat_err) differ("m_dat_err", 256'(gha_tb.m_dat_err), 256'(m_dat_err));
    if (gha_tb.m_axi_awvalid !== m_axi_awvalid)
      differ("m_axi_awvalid", 256'(gha_tb.m_axi_awvalid), 256'(m_axi_awvalid));
    if (gha_tb.m_axi_awid !== m_axi_awid) differ("m_axi_awid", 256'(gha_tb.m_axi_awid), 256'(m_axi_awid));
    if (gha_tb.m_axi_awaddr !== m_axi_awaddr) differ("m_axi_awaddr", 256'(gha_tb.m_axi_awaddr), 256'(m_axi_awaddr));
    if (gha_tb.m_axi_awlen !== m_axi_awlen) differ("m_axi_awlen", 256'(gha_tb.m_axi_awlen), 256'(m_axi_awlen));
    if (gha_tb.m_axi_awsize !== m_axi_awsize) differ("m_axi_awsize", 256'(gha_tb.m_axi_awsize), 256'(m_axi_awsize));
    if (gha_tb.m_axi_awburst !== m_axi_awburst)
      differ("m_axi_awburst", 256'(gha_tb.m_axi_awburst), 256'(m_axi_awburst));
    if (gha_tb.m_axi_awlock !== m_axi_awlock) differ("m_axi_awlock", 256'(gha_tb.m_axi_awlock), 256'(m_axi_awlock));
    if (gha_tb.m_axi_awcache !== m_axi_awcache)
      differ("m_axi_awcache", 256'(gha_tb.m_axi_awcache), 256'(m_axi_awcache));
    if (gha_tb.m_axi_awprot !== m_axi_awprot) differ("m_axi_awprot", 256'(gha_tb.m_axi_awprot), 256'(m_axi_awprot));
    if (gha_tb.m_axi_awqos !== m_axi_awqos) differ("m_axi_awqos", 256'(gha_tb.m_axi_awqos), 256'(m_axi_awqos));
    if (gha_tb.m_axi_wvalid !== m_axi_wvalid) differ("m_axi_wvalid", 256'(gha_tb.m_axi_wvalid), 256'(m_axi_wvalid));
    if (gha_tb.m_axi_wdata !== m_axi_wdata) differ("m_axi_wdata", 256'(gha_tb.m_axi_wdata), 256'(m_axi_wdata));
    if (gha_tb.m_axi_wstrb !== m_axi_wstrb) differ("m_axi_wstrb", 256'(gha_tb.m_axi_wstrb), 256'(m_axi_wstrb));
    if (gha_tb.m_axi_wlast !== m_axi_wlast) differ("m_axi_wlast", 256'(gha_tb.m_axi_wlast), 256'(m_axi_wlast));
    if (gha_tb.m_axi_bready !== m_axi_bready) differ("m_axi_bready", 256'(gha_tb.m_axi_bready), 256'(m_axi_bready));
    if (gha_tb.m_axi_arvalid !== m_axi_arvalid)
      differ("m_axi_arvalid", 256'(gha_tb.m_axi_arvalid), 256'(m_axi_arvalid));
    if (gha_tb.m_axi_arid !== m_axi_arid) differ("m_axi_arid", 256'(gha_tb.m_axi_arid), 256'(m_axi_arid));
    if (gha_tb.m_axi_araddr !== m_axi_araddr) differ("m_axi_araddr", 256'(gha_tb.m_axi_araddr), 256'(m_axi_araddr));
    if (gha_tb.m_axi_arlen !== m_axi_arlen) differ("m_axi_arlen", 256'(gha_tb.m_axi_arlen), 256'(m_axi_arlen));
    if (gha_tb.m_axi_arsize !== m_axi_arsize) differ("m_axi_arsize", 256'(gha_tb.m_axi_arsize), 256'(m_axi_arsize));
    if (gha_tb.m_axi_arburst !== m_axi_arburst)
      differ("m_axi_arburst", 256'(gha_tb.m_axi_arburst), 256'(m_axi_arburst));
    if (gha_tb.m_axi_arlock !== m_axi_arlock) differ("m_axi_arlock", 256'(gha_tb.m_axi_arlock), 256'(m_axi_arlock));
    if (gha_tb.m_axi_arcache !== m_axi_arcache)
      differ("m_axi_arcache", 256'(gha_tb.m_axi_arcache), 256'(m_axi_arcache));
    if (gha_tb.m_axi_arprot !== m_axi_arprot) differ("m_axi_arprot", 256'(gha_tb.m_axi_arprot), 256'(m_axi_arprot));
    if (gha_tb.m_axi_arqos !== m_axi_arqos) differ("m_axi_arqos", 256'(gha_tb.m_axi_arqos), 256'(m_axi_arqos));
    if (gha_tb.m_axi_rready !== m_axi_rready) differ("m_axi_rready", 256'(gha_tb.m_axi_rready), 256'(m_axi_rready));
    if (gha_tb.s_apb_pready !== s_apb_pready) differ("s_apb_pready", 256'(gha_tb.s_apb_pready), 256'(s_apb_pready));
    if (gha_tb.s_apb_pslverr !== s_apb_pslverr)
      differ("s_apb_pslverr", 256'(gha_tb.s_apb_pslverr), 256'(s_apb_pslverr));
    if (gha_tb.dom_ack !== dom_ack) differ("dom_ack", 256'(gha_tb.dom_ack), 256'(dom_ack));
    if (gha_tb.irq !== irq) differ("irq", 256'(gha_tb.irq), 256'(irq));
  end

endmodule
