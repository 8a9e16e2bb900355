// Cover points of the home agent, bound into gha_top for the coverage runs
`include "gha_defs.vh"

module gha_cover (
    input logic clk,
    input logic rst_n,
    input logic s_req_valid,
    input logic [`GHA_REQ_OP_W-1:0] s_req_opcode,
    input logic [`GHA_ATOP_W-1:0] s_req_atomic_op,
    input logic [`GHA_ATSIZE_W-1:0] s_req_size,
    input logic [`GHA_ADDR_W-1:0] s_req_addr,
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
    input logic [`GHA_EVT_NUM-1:0] events,
    // stash decisions, from the decision table in its S5 cycle
    input logic dec_op,
    input logic stash_decided,
    input logic stash_go,
    input logic stash_after_job,
    input logic stash_write,
    input logic stash_once_shared,
    input logic stash_once_unique,
    input logic entry_valid,
    input logic target_new,
    input logic miss_recall,
    input logic miss_retry,
    input logic live_retry,
    input logic target_high,
    input logic target_self,
    input logic target_away,
    input logic stash_en,
    input logic once_held,
    input logic once_wild,
    // the beat register of egress holds a stash CompData
    input logic dat_stash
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
      bins atomic_store = {`GHA_REQ_ATOMIC_STORE};
      bins atomic_load = {`GHA_REQ_ATOMIC_LOAD};
      bins atomic_swap = {`GHA_REQ_ATOMIC_SWAP};
      bins atomic_compare = {`GHA_REQ_ATOMIC_COMPARE};
      bins stash_once_shared = {`GHA_REQ_STASH_ONCE_SHARED};
      bins stash_once_unique = {`GHA_REQ_STASH_ONCE_UNIQUE};
    }
  endgroup

  // atomic requests: every operation on every size, and the malformed kinds
  wire atomic_request = s_req_opcode inside {`GHA_REQ_ATOMIC_STORE, `GHA_REQ_ATOMIC_LOAD, `GHA_REQ_ATOMIC_SWAP,
                                             `GHA_REQ_ATOMIC_COMPARE};
  wire with_operation = s_req_opcode inside {`GHA_REQ_ATOMIC_STORE, `GHA_REQ_ATOMIC_LOAD};
  wire [5:0] atomic_offset = s_req_addr[5:0];
  wire misaligned = (atomic_offset & ((6'd1 << s_req_size) - 6'd1)) != 6'd0;

  covergroup cg_atomic;
    cp_opcode: coverpoint s_req_opcode {
      bins store = {`GHA_REQ_ATOMIC_STORE};
      bins load = {`GHA_REQ_ATOMIC_LOAD};
      bins swap = {`GHA_REQ_ATOMIC_SWAP};
      bins compare = {`GHA_REQ_ATOMIC_COMPARE};
    }
    cp_size: coverpoint s_req_size {
      bins size_1 = {0};
      bins size_2 = {1};
      bins size_4 = {2};
      bins size_8 = {3};
      bins size_16 = {4};
      bins out_of_range = {[5:7]};
    }
    cp_beat: coverpoint s_req_addr[5];
    cp_misaligned: coverpoint misaligned;
    cp_operation_size: coverpoint {s_req_atomic_op, s_req_size} iff (with_operation) {
      bins add_1 = {6'd0};
      bins add_2 = {6'd1};
      bins add_4 = {6'd2};
      bins add_8 = {6'd3};
      bins clr_1 = {6'd8};
      bins clr_2 = {6'd9};
      bins clr_4 = {6'd10};
      bins clr_8 = {6'd11};
      bins eor_1 = {6'd16};
      bins eor_2 = {6'd17};
      bins eor_4 = {6'd18};
      bins eor_8 = {6'd19};
      bins set_1 = {6'd24};
      bins set_2 = {6'd25};
      bins set_4 = {6'd26};
      bins set_8 = {6'd27};
      bins smax_1 = {6'd32};
      bins smax_2 = {6'd33};
      bins smax_4 = {6'd34};
      bins smax_8 = {6'd35};
      bins smin_1 = {6'd40};
      bins smin_2 = {6'd41};
      bins smin_4 = {6'd42};
      bins smin_8 = {6'd43};
      bins umax_1 = {6'd48};
      bins umax_2 = {6'd49};
      bins umax_4 = {6'd50};
      bins umax_8 = {6'd51};
      bins umin_1 = {6'd56};
      bins umin_2 = {6'd57};
      bins umin_4 = {6'd58};
      bins umin_8 = {6'd59};
    }
    cp_swap_compare_size: coverpoint {s_req_opcode[0], s_req_size} iff (!with_operation) {
      bins swap_1 = {4'd0};
      bins swap_2 = {4'd1};
      bins swap_4 = {4'd2};
      bins swap_8 = {4'd3};
      bins compare_1 = {4'd8};
      bins compare_2 = {4'd9};
      bins compare_4 = {4'd10};
      bins compare_8 = {4'd11};
      bins compare_16 = {4'd12};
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
      bins stash_unique = {`GHA_SNP_STASH_UNIQUE};
      bins stash_shared = {`GHA_SNP_STASH_SHARED};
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
  cg_atomic atomic_cover = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_req_valid) request_cover.sample();
      if (s_req_valid && atomic_request) atomic_cover.sample();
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

  // Atomic directory cases as the snoops show them: an atomic on the
  // request port followed by SnpInv only (sharers), SnpCleanInv (owner or
  // wildcard), or an AR with no snoop (no entry).
  c_atomic_request :
  cover property (@(posedge clk) rst_n && s_req_valid && atomic_request);
  c_atomic_sharers :
  cover property (@(posedge clk) rst_n && s_req_valid && atomic_request ##[1:8]
                  m_snp_valid && m_snp_opcode == `GHA_SNP_INV && !m_snp_ack_to_req);
  c_atomic_owner :
  cover property (@(posedge clk) rst_n && s_req_valid && atomic_request ##[1:8]
                  m_snp_valid && m_snp_opcode == `GHA_SNP_CLEAN_INV);
  c_atomic_old_value_beat_1 :
  cover property (@(posedge clk) rst_n && m_dat_valid && m_dat_beat && m_dat_state == `GHA_ST_I);
  c_atomic_poisoned_old_value :
  cover property (@(posedge clk) rst_n && m_dat_valid && m_dat_state == `GHA_ST_I && m_dat_poison);

  // executed atomics and passed lines
  c_atomic_exec :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_ATOMIC_EXEC]);
  c_line_pass :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_LINE_PASS]);
  c_line_pass_back_to_back :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_LINE_PASS] ##[1:8] events[`GHA_EVT_LINE_PASS]);

  // stash rows of the flow table, the target's entry, and T's answers
  wire go = rst_n && dec_op && stash_go;
  c_stash_write_in_job :
  cover property (@(posedge clk) go && stash_write && !stash_after_job);
  c_stash_write_after_job :
  cover property (@(posedge clk) go && stash_write && stash_after_job);
  c_stash_once_shared_no_entry :
  cover property (@(posedge clk) go && stash_once_shared && !entry_valid);
  c_stash_once_shared_sharers :
  cover property (@(posedge clk) go && stash_once_shared && entry_valid);
  c_stash_once_unique_no_entry :
  cover property (@(posedge clk) go && stash_once_unique && !entry_valid);
  c_stash_once_unique_sharers :
  cover property (@(posedge clk) go && stash_once_unique && entry_valid);
  c_stash_entry_recall :
  cover property (@(posedge clk) rst_n && dec_op && target_new && miss_recall);
  c_stash_entry_retry :
  cover property (@(posedge clk) rst_n && dec_op && target_new && miss_retry);
  c_stash_live_retry :
  cover property (@(posedge clk) rst_n && dec_op && live_retry);
  c_stash_snoop :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_STASH_SNP]);
  c_stash_pull :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_STASH_PULL]);
  c_stash_decline :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_STASH_DECLINE]);
  c_stash_comp_data_poisoned :
  cover property (@(posedge clk) rst_n && m_dat_valid && dat_stash && m_dat_poison);

  // each drop reason
  wire decided = rst_n && dec_op && stash_decided;
  c_stash_drop_target_high :
  cover property (@(posedge clk) decided && target_high);
  c_stash_drop_target_self :
  cover property (@(posedge clk) decided && target_self);
  c_stash_drop_target_away :
  cover property (@(posedge clk) decided && target_away);
  c_stash_drop_disabled :
  cover property (@(posedge clk) decided && !stash_en);
  c_stash_drop_once_held :
  cover property (@(posedge clk) decided && once_held);
  c_stash_drop_once_wildcard :
  cover property (@(posedge clk) decided && once_wild);
  c_stash_drop_event :
  cover property (@(posedge clk) rst_n && events[`GHA_EVT_STASH_DROP]);

endmodule

bind gha_top gha_cover u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .s_req_valid(s_req_valid),
    .s_req_opcode(s_req_opcode),
    .s_req_atomic_op(s_req_atomic_op),
    .s_req_size(s_req_size),
    .s_req_addr(s_req_addr),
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
    .events(events),
    .dec_op(u_dec.op_decide),
    .stash_decided(u_dec.u_table.stash_decided),
    .stash_go(u_dec.u_table.stash_go),
    .stash_after_job(u_dec.u_table.ss_after_job),
    .stash_write(u_dec.u_table.stash_wu),
    .stash_once_shared(u_dec.u_table.op_sos),
    .stash_once_unique(u_dec.u_table.op_sou),
    .entry_valid(u_dec.u_table.ent_valid),
    .target_new(u_dec.u_table.target_new),
    .miss_recall(u_dec.u_table.miss_recall),
    .miss_retry(u_dec.u_table.miss_retry),
    .live_retry(u_dec.u_table.live_retry),
    .target_high(u_dec.u_table.target_high),
    .target_self(u_dec.u_table.target_self),
    .target_away(u_dec.u_table.target_away),
    .stash_en(u_dec.u_table.stash_en),
    .once_held(u_dec.u_table.once_held),
    .once_wild(u_dec.u_table.once_wild),
    .dat_stash(u_egr.pend_stash_reg)
);
