// Pin side of the mesh model at the home's four message classes
`include "gha_defs.vh"

module gha_tb_mesh_port #(
    parameter N_REQ = 16
) (
    input logic clk,
    input logic rst_n,

    output logic s_req_valid,
    output logic [`GHA_REQ_OP_W-1:0] s_req_opcode,
    output logic [`GHA_NODE_W-1:0] s_req_src,
    output logic [`GHA_TXN_W-1:0] s_req_txn_id,
    output logic [`GHA_QOS_W-1:0] s_req_qos,
    output logic [`GHA_ADDR_W-1:0] s_req_addr,
    output logic [`GHA_ATOP_W-1:0] s_req_atomic_op,
    output logic [`GHA_ATSIZE_W-1:0] s_req_size,
    output logic s_req_stash_valid,
    output logic [`GHA_NODE_W-1:0] s_req_stash_tgt,
    input logic [N_REQ-1:0] s_req_crd_rtn,

    input logic m_snp_valid,
    input logic [`GHA_SNP_OP_W-1:0] m_snp_opcode,
    input logic [`GHA_NODE_W-1:0] m_snp_tgt,
    input logic [`GHA_HTID_W-1:0] m_snp_htid,
    input logic [`GHA_ADDR_W-1:0] m_snp_addr,
    input logic [`GHA_NODE_W-1:0] m_snp_fwd_id,
    input logic [`GHA_TXN_W-1:0] m_snp_fwd_txn_id,
    input logic m_snp_ack_to_req,
    output logic m_snp_crd_rtn,

    output logic s_rsp_valid,
    output logic [`GHA_RSP_OP_W-1:0] s_rsp_opcode,
    output logic [`GHA_NODE_W-1:0] s_rsp_src,
    output logic [`GHA_HTID_W-1:0] s_rsp_htid,
    output logic [`GHA_TXN_W-1:0] s_rsp_txn_id,
    output logic [`GHA_STATE_W-1:0] s_rsp_state,
    output logic s_rsp_with_data,
    output logic s_rsp_pass_dirty,
    output logic s_rsp_from_buf,
    input logic s_rsp_crd_rtn,

    input logic m_rsp_valid,
    input logic [`GHA_RSP_OP_W-1:0] m_rsp_opcode,
    input logic [`GHA_NODE_W-1:0] m_rsp_tgt,
    input logic [`GHA_TXN_W-1:0] m_rsp_txn_id,
    input logic [`GHA_HTID_W-1:0] m_rsp_htid,
    input logic [`GHA_STATE_W-1:0] m_rsp_state,
    input logic [`GHA_ACKCNT_W-1:0] m_rsp_ack_cnt,
    input logic m_rsp_fwd,
    input logic [`GHA_ERR_W-1:0] m_rsp_err,
    output logic m_rsp_crd_rtn,

    output logic s_dat_valid,
    output logic [`GHA_DAT_OP_W-1:0] s_dat_opcode,
    output logic [`GHA_NODE_W-1:0] s_dat_src,
    output logic [`GHA_HTID_W-1:0] s_dat_htid,
    output logic s_dat_beat,
    output logic [`GHA_DATA_W-1:0] s_dat_data,
    output logic [`GHA_BE_W-1:0] s_dat_be,
    output logic s_dat_poison,
    input logic s_dat_crd_rtn,

    input logic m_dat_valid,
    input logic [`GHA_DAT_OP_W-1:0] m_dat_opcode,
    input logic [`GHA_NODE_W-1:0] m_dat_tgt,
    input logic [`GHA_TXN_W-1:0] m_dat_txn_id,
    input logic [`GHA_HTID_W-1:0] m_dat_htid,
    input logic m_dat_beat,
    input logic [`GHA_DATA_W-1:0] m_dat_data,
    input logic m_dat_poison,
    input logic [`GHA_STATE_W-1:0] m_dat_state,
    input logic [`GHA_ACKCNT_W-1:0] m_dat_ack_cnt,
    input logic [`GHA_ERR_W-1:0] m_dat_err,
    output logic m_dat_crd_rtn,

    output logic [N_REQ-1:0] dom_req,
    input logic [N_REQ-1:0] dom_ack
);
  import gha_tb_pkg::*;

  function automatic string flit_text(flit_t f);
    return $sformatf("class %0d op %0d src %0d tgt %0d txn %0d htid %0d state %0d ack %0d fwd %0d err %0d wd %0d pd %0d fb %0d beat %0d fwd_id %0d fwd_txn %0d to_req %0d",
                     f.cls, f.opcode, f.src, f.tgt, f.txn, f.htid, f.state, f.ack_cnt, f.fwd, f.err, f.with_data,
                     f.pass_dirty, f.from_buf, f.beat, f.fwd_id, f.fwd_txn, f.ack_to_req);
  endfunction

  // outbound flits of the home
  function automatic void sample_outbound();
    flit_t f;
    if (m_snp_valid) begin
      f = '0;
      f.cls = CLS_SNP;
      f.opcode = {1'b0, m_snp_opcode};
      f.tgt = m_snp_tgt;
      f.htid = m_snp_htid;
      f.addr = m_snp_addr;
      f.fwd_id = m_snp_fwd_id;
      f.fwd_txn = m_snp_fwd_txn_id;
      f.ack_to_req = m_snp_ack_to_req;
      if ($isunknown({m_snp_opcode, m_snp_tgt, m_snp_htid, m_snp_addr})) tb_error("snoop flit has unknown bits");
      trace(f.addr[`GHA_ADDR_W-1:`GHA_OFFSET_W], {"home sends ", flit_text(f)});
      port_check.on_home_out(f, cycle);
      mesh.from_home(f);
    end
    if (m_rsp_valid) begin
      f = '0;
      f.cls = CLS_RSP;
      f.opcode = {1'b0, m_rsp_opcode};
      f.tgt = m_rsp_tgt;
      f.txn = m_rsp_txn_id;
      f.htid = m_rsp_htid;
      f.state = m_rsp_state;
      f.ack_cnt = m_rsp_ack_cnt;
      f.fwd = m_rsp_fwd;
      f.err = m_rsp_err;
      if ($isunknown({m_rsp_opcode, m_rsp_tgt, m_rsp_txn_id, m_rsp_htid, m_rsp_ack_cnt})) begin
        tb_error("response flit has unknown bits");
      end
      atomic_home_out(f);
      port_check.on_home_out(f, cycle);
      if (f.opcode == {1'b0, `GHA_RSP_COMP} && f.tgt < cfg.n_req) caches[f.tgt].home_comp_seen(mesh.poison_rule(f));
      mesh.from_home(f);
    end
    if (m_dat_valid) begin
      f = '0;
      f.cls = CLS_DAT;
      f.opcode = {2'b0, m_dat_opcode};
      f.tgt = m_dat_tgt;
      f.txn = m_dat_txn_id;
      f.htid = m_dat_htid;
      f.beat = m_dat_beat;
      f.data = m_dat_data;
      f.poison = m_dat_poison;
      f.state = m_dat_state;
      f.ack_cnt = m_dat_ack_cnt;
      f.err = m_dat_err;
      if ($isunknown({m_dat_opcode, m_dat_tgt, m_dat_txn_id, m_dat_htid, m_dat_beat})) tb_error("data flit has unknown bits");
      atomic_home_out(f);
      port_check.on_home_out(f, cycle);
      mesh.from_home(f);
    end
  endfunction

  function automatic void sample_credits();
    for (int r = 0; r < N_REQ; r++) if (s_req_crd_rtn[r]) mesh.inbound_credit(CLS_REQ, r);
    if (s_rsp_crd_rtn) mesh.inbound_credit(CLS_RSP, 0);
    if (s_dat_crd_rtn) mesh.inbound_credit(CLS_DAT, 0);
  endfunction

  always @(posedge clk) begin
    flit_t f;
    bit send;
    if (!rst_n) begin
      s_req_valid <= 1'b0;
      s_rsp_valid <= 1'b0;
      s_dat_valid <= 1'b0;
      m_snp_crd_rtn <= mesh.credit_pulses_in_reset;
      m_rsp_crd_rtn <= mesh.credit_pulses_in_reset;
      m_dat_crd_rtn <= mesh.credit_pulses_in_reset;
      dom_req <= '0;
      mesh.reset();
      mesh.released = cycle + 1;
    end else begin
      sample_credits();
      sample_outbound();
      env_step();

      // request class
      s_req_valid <= 1'b0;
      send = mesh.pick_rogue(CLS_REQ, f);
      if (!send && mesh.pick_home(CLS_REQ, f)) begin
        port_check.on_request(f, cycle + 1);
        if (caches[f.src].atomics.exists(int'(f.txn))) caches[f.src].atomics[int'(f.txn)].arrival = cycle + 1;
        send = 1;
      end
      if (send) begin
        s_req_valid <= 1'b1;
        s_req_opcode <= f.opcode;
        s_req_src <= f.src;
        s_req_txn_id <= f.txn;
        s_req_qos <= f.qos;
        s_req_addr <= f.addr;
        s_req_atomic_op <= f.atomic_op;
        s_req_size <= f.size;
        s_req_stash_valid <= f.stash_valid;
        s_req_stash_tgt <= f.stash_tgt;
      end

      // response class
      s_rsp_valid <= 1'b0;
      send = mesh.pick_rogue(CLS_RSP, f);
      if (!send && mesh.pick_home(CLS_RSP, f)) begin
        port_check.on_home_in(f);
        send = 1;
      end
      if (send) begin
        s_rsp_valid <= 1'b1;
        s_rsp_opcode <= f.opcode[2:0];
        s_rsp_src <= f.src;
        s_rsp_htid <= f.htid;
        s_rsp_txn_id <= f.txn;
        s_rsp_state <= f.state;
        s_rsp_with_data <= f.with_data;
        s_rsp_pass_dirty <= f.pass_dirty;
        s_rsp_from_buf <= f.from_buf;
      end

      // data class
      s_dat_valid <= 1'b0;
      send = mesh.pick_rogue(CLS_DAT, f);
      if (!send && mesh.pick_home(CLS_DAT, f)) begin
        port_check.on_home_in(f);
        send = 1;
      end
      if (send) begin
        s_dat_valid <= 1'b1;
        s_dat_opcode <= f.opcode[1:0];
        s_dat_src <= f.src;
        s_dat_htid <= f.htid;
        s_dat_beat <= f.beat;
        s_dat_data <= f.data;
        s_dat_be <= f.be;
        s_dat_poison <= f.poison;
      end

      // outbound credits
      m_snp_crd_rtn <= mesh.credit_pulse(CLS_SNP);
      m_rsp_crd_rtn <= mesh.credit_pulse(CLS_RSP);
      m_dat_crd_rtn <= mesh.credit_pulse(CLS_DAT);

      // domain entry once the sweep is over
      if (mesh.home_ready || mesh.dom_req_early) begin
        for (int r = 0; r < N_REQ; r++) dom_req[r] <= cfg.online_mask[r];
      end
    end
    ->tick;
  end

endmodule
