// Galago-HA top-level testbench
`include "gha_defs.vh"

module gha_tb #(
    parameter N_REQ = 16,
    parameter SF_WAYS = 16,
    parameter SF_SETS = 4096,
    parameter N_TRK = 128,
    parameter N_RD = 96
);
  import gha_tb_pkg::*;

  localparam string BUILD = (N_REQ > 4) ? "large" : "small";
  localparam SET_W = $clog2(SF_SETS);

  logic clk;
  logic rst_n;

  // clock and reset
  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial rst_n = 1'b0;
  always @(negedge clk) begin
    cycle++;
    if (reset_hold > 0) begin
      if (rst_n) env_reset();
      rst_n <= 1'b0;
      reset_hold--;
    end else begin
      rst_n <= 1'b1;
    end
    if (cycle > max_cycles) begin
      tb_error($sformatf("test ran past %0d cycles", max_cycles));
      dump_state();
      report();
    end
  end

  // request class
  logic s_req_valid;
  logic [`GHA_REQ_OP_W-1:0] s_req_opcode;
  logic [`GHA_NODE_W-1:0] s_req_src;
  logic [`GHA_TXN_W-1:0] s_req_txn_id;
  logic [`GHA_QOS_W-1:0] s_req_qos;
  logic [`GHA_ADDR_W-1:0] s_req_addr;
  logic [`GHA_ATOP_W-1:0] s_req_atomic_op;
  logic [`GHA_ATSIZE_W-1:0] s_req_size;
  logic s_req_stash_valid;
  logic [`GHA_NODE_W-1:0] s_req_stash_tgt;
  logic [N_REQ-1:0] s_req_crd_rtn;

  // snoop class
  logic m_snp_valid;
  logic [`GHA_SNP_OP_W-1:0] m_snp_opcode;
  logic [`GHA_NODE_W-1:0] m_snp_tgt;
  logic [`GHA_HTID_W-1:0] m_snp_htid;
  logic [`GHA_ADDR_W-1:0] m_snp_addr;
  logic [`GHA_NODE_W-1:0] m_snp_fwd_id;
  logic [`GHA_TXN_W-1:0] m_snp_fwd_txn_id;
  logic m_snp_ack_to_req;
  logic m_snp_crd_rtn;

  // response class
  logic s_rsp_valid;
  logic [`GHA_RSP_OP_W-1:0] s_rsp_opcode;
  logic [`GHA_NODE_W-1:0] s_rsp_src;
  logic [`GHA_HTID_W-1:0] s_rsp_htid;
  logic [`GHA_TXN_W-1:0] s_rsp_txn_id;
  logic [`GHA_STATE_W-1:0] s_rsp_state;
  logic s_rsp_with_data;
  logic s_rsp_pass_dirty;
  logic s_rsp_from_buf;
  logic s_rsp_crd_rtn;
  logic m_rsp_valid;
  logic [`GHA_RSP_OP_W-1:0] m_rsp_opcode;
  logic [`GHA_NODE_W-1:0] m_rsp_tgt;
  logic [`GHA_TXN_W-1:0] m_rsp_txn_id;
  logic [`GHA_HTID_W-1:0] m_rsp_htid;
  logic [`GHA_STATE_W-1:0] m_rsp_state;
  logic [`GHA_ACKCNT_W-1:0] m_rsp_ack_cnt;
  logic m_rsp_fwd;
  logic [`GHA_ERR_W-1:0] m_rsp_err;
  logic m_rsp_crd_rtn;

  // data class
  logic s_dat_valid;
  logic [`GHA_DAT_OP_W-1:0] s_dat_opcode;
  logic [`GHA_NODE_W-1:0] s_dat_src;
  logic [`GHA_HTID_W-1:0] s_dat_htid;
  logic s_dat_beat;
  logic [`GHA_DATA_W-1:0] s_dat_data;
  logic [`GHA_BE_W-1:0] s_dat_be;
  logic s_dat_poison;
  logic s_dat_crd_rtn;
  logic m_dat_valid;
  logic [`GHA_DAT_OP_W-1:0] m_dat_opcode;
  logic [`GHA_NODE_W-1:0] m_dat_tgt;
  logic [`GHA_TXN_W-1:0] m_dat_txn_id;
  logic [`GHA_HTID_W-1:0] m_dat_htid;
  logic m_dat_beat;
  logic [`GHA_DATA_W-1:0] m_dat_data;
  logic m_dat_poison;
  logic [`GHA_STATE_W-1:0] m_dat_state;
  logic [`GHA_ACKCNT_W-1:0] m_dat_ack_cnt;
  logic [`GHA_ERR_W-1:0] m_dat_err;
  logic m_dat_crd_rtn;

  // AXI
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [`GHA_HTID_W-1:0] m_axi_awid;
  logic [`GHA_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [`GHA_DATA_W-1:0] m_axi_wdata;
  logic [`GHA_BE_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [`GHA_HTID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [`GHA_HTID_W-1:0] m_axi_arid;
  logic [`GHA_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [`GHA_HTID_W-1:0] m_axi_rid;
  logic [`GHA_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  // APB
  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [`GHA_APB_ADDR_W-1:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [3:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  logic [31:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;

  logic [N_REQ-1:0] dom_req;
  logic [N_REQ-1:0] dom_ack;
  logic irq;

  // the models see the domain pins through the package
  assign dom_ack_pins = MAX_REQ'(dom_ack);
  assign dom_req_pins = MAX_REQ'(dom_req);

  // A netlist has its build's parameters built in, and its ports are named
  // as the signals here.
`ifdef GHA_TB_GLS
  gha_top u_dut (.*);
`else
  gha_top #(
      .N_REQ(N_REQ),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS),
      .N_TRK(N_TRK),
      .N_RD(N_RD)
  ) u_dut (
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
      .s_req_stash_valid(s_req_stash_valid),
      .s_req_stash_tgt(s_req_stash_tgt),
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
      .s_rsp_txn_id(s_rsp_txn_id),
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
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .dom_req(dom_req),
      .dom_ack(dom_ack),
      .irq(irq)
  );
`endif

  gha_tb_mesh_port #(
      .N_REQ(N_REQ)
  ) u_mesh (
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
      .s_req_stash_valid(s_req_stash_valid),
      .s_req_stash_tgt(s_req_stash_tgt),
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
      .s_rsp_txn_id(s_rsp_txn_id),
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
      .dom_req(dom_req),
      .dom_ack(dom_ack)
  );

  gha_tb_axi_mem #(
      .N_RD(N_RD)
  ) u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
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
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast)
  );

  gha_tb_apb_master u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(s_apb_psel),
      .penable(s_apb_penable),
      .pwrite(s_apb_pwrite),
      .paddr(s_apb_paddr),
      .pwdata(s_apb_pwdata),
      .pstrb(s_apb_pstrb),
      .pprot(s_apb_pprot),
      .prdata(s_apb_prdata),
      .pready(s_apb_pready),
      .pslverr(s_apb_pslverr)
  );

`ifndef GHA_TB_NO_SF_SHADOW
  gha_tb_inclusion_check #(
      .N_REQ(N_REQ),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS)
  ) u_inclusion (
      .clk(clk),
      .rst_n(rst_n)
  );
`endif

  gha_tb_dbg u_dbg ();

`ifdef GHA_TB_TWIN
  gha_tb_twin #(
      .N_REQ(N_REQ),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS),
      .N_TRK(N_TRK),
      .N_RD(N_RD)
  ) u_twin ();
`endif

  gha_tb_test u_test ();

`ifdef GHA_TB_GLS
  // Reset is held for two rising edges, the shortest the specification
  // allows, so that a register that needs a longer reset shows up as x.
  initial reset_hold = 1;

  // control outputs known in every cycle after reset
  localparam CONTROL_W = 2 * N_REQ + 12;
  wire [CONTROL_W-1:0] control_outputs = {
    s_req_crd_rtn,
    m_snp_valid,
    s_rsp_crd_rtn,
    m_rsp_valid,
    s_dat_crd_rtn,
    m_dat_valid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_apb_pready,
    irq,
    dom_ack
  };
  longint known_cycles = 0;

  function automatic string control_text(logic [CONTROL_W-1:0] value);
    return $sformatf(
        {
          "s_req_crd_rtn %b m_snp_valid %b s_rsp_crd_rtn %b m_rsp_valid %b s_dat_crd_rtn %b ",
          "m_dat_valid %b awvalid %b wvalid %b bready %b arvalid %b rready %b pready %b irq %b ",
          "dom_ack %b"
        },
        value[CONTROL_W-1-:N_REQ],
        value[N_REQ+11],
        value[N_REQ+10],
        value[N_REQ+9],
        value[N_REQ+8],
        value[N_REQ+7],
        value[N_REQ+6],
        value[N_REQ+5],
        value[N_REQ+4],
        value[N_REQ+3],
        value[N_REQ+2],
        value[N_REQ+1],
        value[N_REQ],
        value[N_REQ-1:0]
    );
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1) known_cycles++;
  end

  known_outputs :
  assert property (@(posedge clk) rst_n |-> !$isunknown(control_outputs))
  else tb_error($sformatf("control outputs unknown: %s", control_text($sampled(control_outputs))));
`endif

  function automatic void report();
    $display("requests %0d completions %0d loads checked %0d stores %0d port requests %0d",
             stat_requests, stat_completions, stat_loads_checked, stat_stores, port_check.request_count);
`ifdef GHA_TB_GLS
    $display("control outputs known in %0d cycles after reset", known_cycles);
`endif
    if (error_count == 0) $display("TEST PASSED %s build", BUILD);
    else $display("TEST FAILED %s build: %0d errors", BUILD, error_count);
    $finish;
  endfunction

  initial begin
    env_build(N_REQ, SET_W);
    u_test.run();
    report();
  end

endmodule
