// Formal harness for the handoff budget at the top level
`default_nettype none
`include "gha_defs.vh"
`include "gha_sf.vh"

module gha_handoff_formal #(
    parameter N_REQ   = 2,
    parameter SF_WAYS = 2,
    parameter SF_SETS = 16,
    parameter N_TRK   = 8,
    parameter N_RD    = 2,
    parameter REACH   = 0,
    parameter NARROW  = 1
) (
    input wire clk,
    input wire rst_n,
    input wire s_req_valid,
    input wire [`GHA_REQ_OP_W-1:0] s_req_opcode,
    input wire [`GHA_NODE_W-1:0] s_req_src,
    input wire [`GHA_TXN_W-1:0] s_req_txn_id,
    input wire [`GHA_QOS_W-1:0] s_req_qos,
    input wire [`GHA_ADDR_W-1:0] s_req_addr,
    input wire [`GHA_ATOP_W-1:0] s_req_atomic_op,
    input wire [`GHA_ATSIZE_W-1:0] s_req_size,
    input wire m_snp_crd_rtn,
    input wire s_rsp_valid,
    input wire [`GHA_RSP_OP_W-1:0] s_rsp_opcode,
    input wire [`GHA_NODE_W-1:0] s_rsp_src,
    input wire [`GHA_HTID_W-1:0] s_rsp_htid,
    input wire [`GHA_STATE_W-1:0] s_rsp_state,
    input wire s_rsp_with_data,
    input wire s_rsp_pass_dirty,
    input wire s_rsp_from_buf,
    input wire m_rsp_crd_rtn,
    input wire s_dat_valid,
    input wire [`GHA_DAT_OP_W-1:0] s_dat_opcode,
    input wire [`GHA_NODE_W-1:0] s_dat_src,
    input wire [`GHA_HTID_W-1:0] s_dat_htid,
    input wire s_dat_beat,
    input wire [`GHA_DATA_W-1:0] s_dat_data,
    input wire [`GHA_BE_W-1:0] s_dat_be,
    input wire s_dat_poison,
    input wire m_dat_crd_rtn,
    input wire m_axi_awready,
    input wire m_axi_wready,
    input wire m_axi_bvalid,
    input wire [`GHA_HTID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_arready,
    input wire m_axi_rvalid,
    input wire [`GHA_HTID_W-1:0] m_axi_rid,
    input wire [`GHA_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire [N_REQ-1:0] dom_req
);

  localparam TRK_W = $clog2(N_TRK);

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

  // The register window is left idle, so every register keeps its reset value.
  gha_top #(
      .N_REQ  (N_REQ),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS),
      .N_TRK  (N_TRK),
      .N_RD   (N_RD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(s_req_valid),
      .s_req_opcode(s_req_opcode),
      .s_req_src(s_req_src),
      .s_req_txn_id(s_req_txn_id),
      .s_req_qos(s_req_qos),
      .s_req_addr(s_req_addr),
      .s_req_atomic_op(s_req_atomic_op),
      .s_req_size(s_req_size),
      .s_req_stash_valid(1'b0),
      .s_req_stash_tgt('0),
      .s_req_crd_rtn(s_req_crd_rtn),
      .m_snp_valid(m_snp_valid),
      .m_snp_opcode(m_snp_opcode),
      .m_snp_tgt(m_snp_tgt),
      .m_snp_htid(m_snp_htid),
      .m_snp_addr(m_snp_addr),
      .m_snp_fwd_id(m_snp_fwd_id),
      .m_snp_fwd_txn_id(m_snp_fwd_txn_id),
      .m_snp_ack_to_req(m_snp_ack_to_req),
      .m_snp_crd_rtn(m_snp_crd_rtn),
      .s_rsp_valid(s_rsp_valid),
      .s_rsp_opcode(s_rsp_opcode),
      .s_rsp_src(s_rsp_src),
      .s_rsp_htid(s_rsp_htid),
      .s_rsp_txn_id('0),
      .s_rsp_state(s_rsp_state),
      .s_rsp_with_data(s_rsp_with_data),
      .s_rsp_pass_dirty(s_rsp_pass_dirty),
      .s_rsp_from_buf(s_rsp_from_buf),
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
      .m_rsp_crd_rtn(m_rsp_crd_rtn),
      .s_dat_valid(s_dat_valid),
      .s_dat_opcode(s_dat_opcode),
      .s_dat_src(s_dat_src),
      .s_dat_htid(s_dat_htid),
      .s_dat_beat(s_dat_beat),
      .s_dat_data(s_dat_data),
      .s_dat_be(s_dat_be),
      .s_dat_poison(s_dat_poison),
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
      .m_dat_crd_rtn(m_dat_crd_rtn),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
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
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .s_apb_psel(1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite(1'b0),
      .s_apb_paddr({`GHA_APB_ADDR_W{1'b0}}),
      .s_apb_pwdata({32{1'b0}}),
      .s_apb_pstrb(4'h0),
      .s_apb_pprot(3'h0),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .dom_req(dom_req),
      .dom_ack(dom_ack),
      .irq(irq)
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // A requester sends its CompAck only after the home agent's Comp or CompData for that HTID.
  reg [N_TRK-1:0] comp_sent_reg;
  integer entry;
  always @(posedge clk) begin
    for (entry = 0; entry < N_TRK; entry = entry + 1) begin
      if (!rst_n) comp_sent_reg[entry] <= 1'b0;
      else if (s_rsp_valid && s_rsp_opcode == `GHA_RSP_COMP_ACK && s_rsp_htid == entry) comp_sent_reg[entry] <= 1'b0;
      else if ((m_dat_valid && m_dat_opcode == `GHA_DAT_COMP_DATA && m_dat_htid == entry) ||
               (m_rsp_valid && m_rsp_opcode == `GHA_RSP_COMP && m_rsp_htid == entry))
        comp_sent_reg[entry] <= 1'b1;
    end
  end

  always @(*) begin
    if (s_rsp_valid && s_rsp_opcode == `GHA_RSP_COMP_ACK) assume (s_rsp_htid < N_TRK && comp_sent_reg[s_rsp_htid[TRK_W-1:0]]);
  end

  // Narrow stimulus, so that a handoff is reached within the bound: ReadUnique requests of one
  // line from two requesters, no data from the requesters, and memory ready for every write.
  always @(*) begin
    if (NARROW) begin
      assume (s_req_opcode == `GHA_REQ_READ_UNIQUE);
      assume (s_req_addr == 0);
      assume (s_req_src < 2);
      assume (!s_dat_valid);
      assume (m_axi_awready && m_axi_wready && !m_axi_bvalid);
      assume (m_axi_arready);
    end
  end

  // watch start
  // The conditions are those of the handoff budget in the interface specification, and the same
  // as the bound checker's. The last answer is found from the tracker's armed bits, which are
  // registers, so a delay between the port and the op still counts from the port cycle.
  localparam SET_W = $clog2(SF_SETS);
  wire [TRK_W-1:0] head = s_rsp_htid[TRK_W-1:0];
  wire last_answer = s_rsp_valid && s_rsp_htid < N_TRK &&
      ((s_rsp_opcode == `GHA_RSP_COMP_ACK && dut.u_trk.u_chain.ack_armed[head]) ||
       (s_rsp_opcode == `GHA_RSP_SNP_RESP && dut.u_trk.u_chain.snp_armed[head]));
  wire raise = last_answer && dut.u_trk.u_chain.ack_exp[head] && dut.u_trk.u_chain.has_next[head] &&
      !dut.u_trk.u_chain.hf_queue_valid;
  wire [TRK_W-1:0] successor = dut.u_trk.u_chain.next_flat[head*TRK_W+:TRK_W];
  wire [SET_W-1:0] head_set = dut.u_trk.u_chain.set_flat[head*SET_W+:SET_W];

  reg set_clear;
  integer stage;
  always @(*) begin
    set_clear = 1'b1;
    for (stage = 0; stage < `GHA_SF_LOCK_STAGES; stage = stage + 1) begin
      if (dut.u_sf.pipe_set_valid[stage] && dut.u_sf.pipe_set[stage*SET_W+:SET_W] == head_set)
        set_clear = 1'b0;
    end
  end
  wire start = raise && set_clear && dut.u_sf.u_issue.issue_bank_ok[head_set[`GHA_SF_BANK_W-1:0]] &&
      !dut.u_sf.u_issue.walk_turn;

  // snoop and read paths in the cycle of the successor's decision
  wire snoop_path_free = dut.u_snp.queue_empty && !dut.u_snp.cur_valid_reg && !dut.u_snp.rd_pending_reg &&
      dut.u_snp.credit_reg != 0;
  wire read_path_free = dut.u_axi.ar_queue_empty && !dut.u_axi.fetch_valid_reg && dut.u_axi.ar_free &&
      dut.u_axi.rd_slot_free;

  // one watch at a time, age 1 in the cycle after the answer
  reg watch_reg;
  reg [2:0] age_reg;
  reg [TRK_W-1:0] successor_reg;
  reg snoop_free_reg;
  reg read_free_reg;
  wire successor_snoop = m_snp_valid && m_snp_htid[TRK_W-1:0] == successor_reg;
  wire successor_read = m_axi_arvalid && m_axi_arid[TRK_W-1:0] == successor_reg;
  wire successor_free = dut.u_trk.u_chain.free_valid && dut.u_trk.u_chain.free_trk == successor_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_reg <= 1'b0;
      age_reg <= 0;
      successor_reg <= 0;
      snoop_free_reg <= 1'b0;
      read_free_reg <= 1'b0;
    end else if (!watch_reg) begin
      watch_reg <= start;
      age_reg <= 1;
      successor_reg <= successor;
    end else begin
      if (age_reg <= 5) age_reg <= age_reg + 1'b1;
      if (age_reg == 4) begin
        snoop_free_reg <= snoop_path_free;
        read_free_reg  <= read_path_free;
      end
      if (successor_snoop || successor_read || successor_free) watch_reg <= 1'b0;
    end
  end

  // The successor's first snoop or AR leaves by the fifth cycle after the answer when its path
  // was free at the decision.
  wire late = watch_reg && age_reg > 5 &&
      ((successor_snoop && snoop_free_reg) || (successor_read && read_free_reg));

  a_handoff_budget :
  assert property (@(posedge clk) !rst_n || !started || REACH != 0 || !late);

  c_handoff :
  cover property (@(posedge clk) rst_n && REACH == 1 && watch_reg && (successor_snoop || successor_read));

  c_ack_handoff :
  cover property (@(posedge clk) rst_n && REACH == 1 && start);

endmodule
