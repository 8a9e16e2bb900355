// Cover points of the home agent, bound into gha_top for the coverage runs
`include "gha_defs.vh"

module gha_cover (
    input logic clk,
    input logic rst_n,
    input logic s_req_valid,
    input logic [`GHA_REQ_OP_W-1:0] s_req_opcode,
    input logic m_snp_valid,
    input logic [`GHA_SNP_OP_W-1:0] m_snp_opcode,
    input logic m_snp_ack_to_req,
    input logic m_rsp_valid,
    input logic [`GHA_RSP_OP_W-1:0] m_rsp_opcode,
    input logic [`GHA_ACKCNT_W-1:0] m_rsp_ack_cnt,
    input logic m_rsp_fwd,
    input logic [`GHA_ERR_W-1:0] m_rsp_err,
    input logic m_dat_valid,
    input logic m_dat_beat,
    input logic [`GHA_STATE_W-1:0] m_dat_state,
    input logic [`GHA_ACKCNT_W-1:0] m_dat_ack_cnt,
    input logic [`GHA_ERR_W-1:0] m_dat_err,
    input logic m_dat_poison,
    input logic [`GHA_EVT_NUM-1:0] events
);

  // requests
  covergroup cg_request;
    cp_opcode: coverpoint s_req_opcode {
      bins read_shared = {`GHA_REQ_READ_SHARED};
      bins read_unique = {`GHA_REQ_READ_UNIQUE};
      bins upgrade = {`GHA_REQ_UPGRADE};
      bins write_back = {`GHA_REQ_WRITE_BACK};
      bins evict = {`GHA_REQ_EVICT};
      bins write_unique_full = {`GHA_REQ_WRITE_UNIQUE_FULL};
      bins write_unique_ptl = {`GHA_REQ_WRITE_UNIQUE_PTL};
      bins clean_shared = {`GHA_REQ_CLEAN_SHARED};
      bins clean_invalid = {`GHA_REQ_CLEAN_INVALID};
      bins domain_exit = {`GHA_REQ_DOMAIN_EXIT};
    }
  endgroup

  // snoops
  covergroup cg_snoop;
    cp_opcode: coverpoint m_snp_opcode {
      bins fwd_shared = {`GHA_SNP_FWD_SHARED};
      bins fwd_unique = {`GHA_SNP_FWD_UNIQUE};
      bins inv = {`GHA_SNP_INV};
      bins clean_inv = {`GHA_SNP_CLEAN_INV};
      bins clean_shared = {`GHA_SNP_CLEAN_SHARED};
    }
    cp_ack_to_req: coverpoint m_snp_ack_to_req;
  endgroup

  // responses
  covergroup cg_response;
    cp_opcode: coverpoint m_rsp_opcode {
      bins comp = {`GHA_RSP_COMP};
      bins dbid = {`GHA_RSP_DBID};
      bins comp_stale = {`GHA_RSP_COMP_STALE};
    }
    cp_err: coverpoint m_rsp_err {
      bins ok = {`GHA_ERR_OK};
      bins protocol = {`GHA_ERR_PROTOCOL};
    }
    cp_fwd: coverpoint m_rsp_fwd;
    cp_ack_cnt: coverpoint m_rsp_ack_cnt {
      bins zero = {0};
      bins some = {[1:$]};
    }
  endgroup

  // first beat of each CompData
  covergroup cg_comp_data;
    cp_state: coverpoint m_dat_state {
      bins shared = {`GHA_ST_S};
      bins exclusive = {`GHA_ST_E};
    }
    cp_ack_cnt: coverpoint m_dat_ack_cnt {
      bins zero = {0};
      bins some = {[1:$]};
    }
    cp_err: coverpoint m_dat_err {
      bins ok = {`GHA_ERR_OK};
      bins data = {`GHA_ERR_DATA};
    }
    cp_poison: coverpoint m_dat_poison;
  endgroup

  cg_request request_cover = new;
  cg_snoop snoop_cover = new;
  cg_response response_cover = new;
  cg_comp_data comp_data_cover = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_req_valid) request_cover.sample();
      if (m_snp_valid) snoop_cover.sample();
      if (m_rsp_valid) response_cover.sample();
      if (m_dat_valid && !m_dat_beat) comp_data_cover.sample();
    end
  end

  // pipeline, chain and error events
  c_sf_hit :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_SF_HIT]);
  c_sf_miss :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_SF_MISS]);
  c_sf_victim :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_SF_VICTIM]);
  c_recall :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_RECALL]);
  c_chain_append :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_CHAIN_APPEND]);
  c_handoff :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_HANDOFF]);
  c_forward :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_FWD]);
  c_axi_write :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_AXI_AW]);
  c_comp_stale :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_COMP_STALE]);
  c_ecc_corrected :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_ECC_CORRECTED]);
  c_ecc_uncorrectable :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_ECC_UNCORRECTABLE]);
  c_error_logged :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_ERROR]);
  c_bank_block :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_BANK_BLOCK]);
  c_trackers_full :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_TRK_FULL]);

endmodule

bind gha_top gha_cover u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .s_req_valid(s_req_valid),
    .s_req_opcode(s_req_opcode),
    .m_snp_valid(m_snp_valid),
    .m_snp_opcode(m_snp_opcode),
    .m_snp_ack_to_req(m_snp_ack_to_req),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_opcode(m_rsp_opcode),
    .m_rsp_ack_cnt(m_rsp_ack_cnt),
    .m_rsp_fwd(m_rsp_fwd),
    .m_rsp_err(m_rsp_err),
    .m_dat_valid(m_dat_valid),
    .m_dat_beat(m_dat_beat),
    .m_dat_state(m_dat_state),
    .m_dat_ack_cnt(m_dat_ack_cnt),
    .m_dat_err(m_dat_err),
    .m_dat_poison(m_dat_poison),
    .events(events)
);
