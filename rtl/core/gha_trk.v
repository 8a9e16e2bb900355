// Transaction trackers and the ordered address queue
//
// Every transaction of the home lives in one tracker entry from its
// allocation (S2 for a request, S5 for a recall) until it has nothing left
// to wait for. Same-line transactions are linked into chains through the
// entries, and only the head of a chain works on its line. The tracker
// also sources the handoff, finalize and wake ops and the deferred memory
// write and message jobs.
`include "gha_defs.vh"
`include "gha_sf.vh"

module gha_trk #(
    parameter N_REQ = 16,
    parameter N_TRK = 128,
    // verilator lint_off UNUSEDPARAM
    // Shared parameter set of the units; reads are bounded by the trackers.
    parameter N_RD = 96,
    // verilator lint_on UNUSEDPARAM
    parameter SF_WAYS = 16,
    parameter SF_SETS = 4096
) (
    input wire clk,
    input wire rst_n,

    // S2
    input wire s2_valid,
    input wire [`GHA_OP_TYPE_W-1:0] s2_type,
    input wire [$clog2(N_TRK)-1:0] s2_trk,
    // verilator lint_off UNUSEDSIGNAL
    // The second tracker of an op is read from the S4 record.
    input wire [$clog2(N_TRK)-1:0] s2_trk2,
    // verilator lint_on UNUSEDSIGNAL
    input wire [`GHA_LINE_W-1:0] s2_line,
    input wire [$clog2(SF_SETS)-1:0] s2_set,
    input wire [`GHA_REQ_OP_W-1:0] s2_opcode,
    input wire [$clog2(N_REQ)-1:0] s2_src,
    input wire [`GHA_TXN_W-1:0] s2_txn_id,
    input wire [`GHA_QOS_W-1:0] s2_qos,
    input wire [`GHA_ATOP_W-1:0] s2_atomic_op,
    input wire [`GHA_ATSIZE_W-1:0] s2_atomic_size,
    input wire [`GHA_OFFSET_W-1:0] s2_atomic_offset,
    input wire s2_malformed,
    input wire s2_stash,
    input wire [`GHA_NODE_W-1:0] s2_stash_tgt,
    output wire [$clog2(N_TRK)-1:0] s2_alloc_trk,
    output wire [N_REQ-1:0] trk_can_alloc,
    output wire trk_shared_full,

    // S3
    output wire s3_chained,

    // S4
    input wire s4_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The way masks come from the tracker's own copy of the S3 set.
    input wire [`GHA_OP_TYPE_W-1:0] s4_type,
    input wire [$clog2(SF_SETS)-1:0] s4_set,
    // verilator lint_on UNUSEDSIGNAL
    input wire [$clog2(N_TRK)-1:0] s4_trk,
    input wire [$clog2(N_TRK)-1:0] s4_trk2,
    output reg [SF_WAYS-1:0] s4_busy_ways,
    output reg [SF_WAYS-1:0] s4_reserved_ways,

    // S5 read ports
    output reg s5_a_kind_recall,
    output reg s5_b_kind_recall,
    output reg [$clog2(SF_WAYS)-1:0] s5_b_way,
    output reg [`GHA_REQ_OP_W-1:0] s5_a_opcode,
    output reg [$clog2(N_REQ)-1:0] s5_a_src,
    output reg [`GHA_TXN_W-1:0] s5_a_txn_id,
    output reg s5_a_way_valid,
    output reg [$clog2(SF_WAYS)-1:0] s5_a_way,
    output reg s5_a_from_buf,
    output reg s5_a_pass_dirty,
    output reg s5_a_rd_issued,
    output reg s5_a_wildcard_done,
    output reg s5_a_malformed,
    output reg s5_a_stash,
    output reg [`GHA_NODE_W-1:0] s5_a_stash_tgt,
    output reg [$clog2(N_TRK)-1:0] s5_a_miss_trk,
    output reg [$clog2(N_TRK)-1:0] s5_a_recall_trk,
    output reg [`GHA_REQ_OP_W-1:0] s5_b_opcode,
    output reg [$clog2(N_REQ)-1:0] s5_b_src,
    output reg [`GHA_TXN_W-1:0] s5_b_txn_id,
    output reg s5_b_rd_issued,
    output reg s5_b_wildcard_done,
    output reg s5_b_stash,
    output reg [`GHA_NODE_W-1:0] s5_b_stash_tgt,
    output reg s5_a_stash_live,
    output reg s5_a_stash_pulled,
    output reg s5_a_stash_grant_e,
    output reg s5_set_retry_wait,

    // recall tracker for S5
    output wire rc_avail,
    output wire [$clog2(N_TRK)-1:0] rc_trk,

    // S5 decision
    input wire upd_valid,
    input wire [$clog2(N_TRK)-1:0] upd_trk,
    input wire upd_way_valid,
    input wire [$clog2(SF_WAYS)-1:0] upd_way,
    input wire upd_ack_pend,
    input wire upd_wrdata_pend,
    input wire upd_rd_issued,
    input wire upd_snp_pend,
    input wire upd_final_pend,
    input wire upd_fill_pend,
    input wire upd_retry_pend,
    input wire upd_wildcard,
    input wire upd_comp_deferred,
    input wire upd_compdata,
    input wire [`GHA_STATE_W-1:0] upd_dat_state,
    input wire [`GHA_ACKCNT_W-1:0] upd_ack_cnt,
    input wire [`GHA_ERR_W-1:0] upd_err,
    input wire upd_fwd,
    input wire upd_rsp_now,
    input wire upd_stash_go,
    input wire upd_stash_grant_e,
    // verilator lint_off UNUSEDSIGNAL
    // Checked against the wait flags by the bound checker.
    input wire upd_done_now,
    // verilator lint_on UNUSEDSIGNAL
    input wire head_done_valid,
    input wire [$clog2(N_TRK)-1:0] head_done_trk,
    input wire rc_alloc,
    input wire [`GHA_LINE_W-1:0] rc_line,
    input wire [$clog2(SF_SETS)-1:0] rc_set,
    input wire [$clog2(SF_WAYS)-1:0] rc_way,
    input wire [$clog2(N_TRK)-1:0] rc_miss_trk,
    input wire rc_snp_sent,
    input wire rc_chain,
    input wire rc_walk,
    input wire [$clog2(N_REQ)-1:0] rc_walk_src,
    input wire fill_done_valid,
    input wire [$clog2(N_TRK)-1:0] fill_miss_trk,
    input wire [$clog2(N_TRK)-1:0] fill_recall_trk,

    // snoop answers and CompAck
    input wire snp_done_valid,
    input wire [$clog2(N_TRK)-1:0] snp_done_trk,
    input wire snp_done_from_buf,
    input wire snp_done_pass_dirty,
    input wire snp_done_with_data,
    input wire ack_valid,
    input wire [$clog2(N_TRK)-1:0] ack_trk,
    input wire [$clog2(N_REQ)-1:0] ack_src,
    input wire resp_valid,
    input wire [N_TRK-1:0] resp_one_left,

    // stash target's answer
    input wire stash_rsp_valid,
    input wire [$clog2(N_TRK)-1:0] stash_rsp_trk,
    input wire stash_rsp_pull,
    input wire [`GHA_TXN_W-1:0] stash_rsp_txn,
    input wire stash_snp_valid,
    input wire [$clog2(N_TRK)-1:0] stash_snp_trk,
    input wire resp_with_data,

    // data buffer
    input wire dat_valid,
    input wire [`GHA_NODE_W-1:0] dat_src,
    input wire wrdata_done_valid,
    input wire [$clog2(N_TRK)-1:0] wrdata_done_trk,
    input wire snpdata_done_valid,
    input wire [$clog2(N_TRK)-1:0] snpdata_done_trk,
    input wire dat_poison,
    output wire slot_clear_valid,
    output wire [$clog2(N_TRK)-1:0] slot_clear_trk,
    output wire slot_reset_valid,
    output wire [$clog2(N_TRK)-1:0] slot_reset_trk,
    output wire [N_TRK-1:0] expect_wrdata,
    output wire [N_TRK-1:0] expect_snpdata,

    // memory
    input wire rd_done_valid,
    input wire [$clog2(N_TRK)-1:0] rd_done_trk,
    input wire rd_done_err,
    input wire wr_done_valid,
    input wire [$clog2(N_TRK)-1:0] wr_done_trk,
    input wire wr_done_err,
    output wire mw_valid,
    output wire [$clog2(N_TRK)-1:0] mw_trk,
    output wire [`GHA_LINE_W-1:0] mw_line,
    output wire mw_masked,
    input wire mw_ready,

    // egress
    input wire rsp_sent_valid,
    input wire [$clog2(N_TRK)-1:0] rsp_sent_trk,
    input wire dat_sent_valid,
    input wire [$clog2(N_TRK)-1:0] dat_sent_trk,

    // atomic execution in the data buffer
    output wire exec_valid,
    output wire [$clog2(N_TRK)-1:0] exec_trk,
    output wire exec_pass,
    output wire [$clog2(N_TRK)-1:0] exec_pass_trk,
    output wire [`GHA_REQ_OP_W-1:0] exec_opcode,
    output wire [`GHA_ATOP_W-1:0] exec_atomic_op,
    output wire [`GHA_ATSIZE_W-1:0] exec_size,
    output wire [`GHA_OFFSET_W-1:0] exec_offset,
    input wire exec_ready,
    input wire exec_done_valid,
    input wire [$clog2(N_TRK)-1:0] exec_done_trk,
    input wire exec_done_err,
    input wire exec_done_dirty,
    input wire exec_done_failed,

    output wire egr2_valid,
    output wire [`GHA_EGR_KIND_W-1:0] egr2_kind,
    output wire [$clog2(N_TRK)-1:0] egr2_trk,
    output wire [$clog2(N_REQ)-1:0] egr2_tgt,
    output wire [`GHA_TXN_W-1:0] egr2_txn_id,
    output wire [`GHA_STATE_W-1:0] egr2_state,
    output wire [`GHA_ACKCNT_W-1:0] egr2_ack_cnt,
    output wire egr2_fwd,
    output wire [`GHA_ERR_W-1:0] egr2_err,
    output wire egr2_single,
    output wire egr2_beat,
    output wire egr2_stash,
    input wire egr2_ready,

    // op sources
    output wire hf_valid,
    output wire [`GHA_OP_TYPE_W-1:0] hf_type,
    output wire [$clog2(N_TRK)-1:0] hf_trk,
    output wire [$clog2(N_TRK)-1:0] hf_trk2,
    output wire [`GHA_LINE_W-1:0] hf_line,
    output wire [$clog2(SF_SETS)-1:0] hf_set,
    input wire hf_grant,
    output wire hf_now,
    output wire hf_queue_valid,
    output wire [$clog2(SF_SETS)-1:0] hf_queue_set,
    output wire wake_valid,
    output wire [$clog2(N_TRK)-1:0] wake_trk,
    output wire [`GHA_LINE_W-1:0] wake_line,
    output wire [$clog2(SF_SETS)-1:0] wake_set,
    input wire wake_grant,

    // issue state, for ops raised by a CompAck
    input wire [`GHA_SF_LOCK_STAGES-1:0] pipe_set_valid,
    input wire [`GHA_SF_BANKS-1:0] issue_bank_ok,

    // back-invalidation engine
    output wire rc_done_valid,
    output wire [$clog2(N_TRK)-1:0] rc_done_recall_trk,
    output wire [$clog2(N_TRK)-1:0] rc_done_miss_trk,
    output wire retry_valid,
    output wire [$clog2(N_TRK)-1:0] retry_trk,
    input wire [$clog2(N_TRK)-1:0] fill_look_trk,
    output wire [`GHA_LINE_W-1:0] fill_look_line,
    output wire [$clog2(SF_SETS)-1:0] fill_look_set,
    input wire [$clog2(N_TRK)-1:0] retry_look_trk,
    output wire [`GHA_LINE_W-1:0] retry_look_line,
    output wire [$clog2(SF_SETS)-1:0] retry_look_set,

    // domain exit
    input wire [N_REQ-1:0] exit_release,
    output reg [N_REQ-1:0] req_live,
    output wire [N_TRK-1:0] busy_live,

    // status
    output wire [$clog2(N_TRK):0] occupancy,
    output reg err_valid,
    output reg [`GHA_ERRC_W-1:0] err_class,
    output reg [$clog2(N_REQ)-1:0] err_src,
    output reg [`GHA_LINE_W-1:0] err_line,
    output wire evt_append,
    output wire evt_handoff,
    output wire evt_atomic_exec,
    output wire evt_line_pass
);

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);
  localparam SET_W = $clog2(SF_SETS);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam LINE_W = `GHA_LINE_W;
  localparam OP_W = `GHA_REQ_OP_W;
  localparam TXN_W = `GHA_TXN_W;
  localparam QOS_W = `GHA_QOS_W;
  localparam ATOP_W = `GHA_ATOP_W;
  localparam ATSIZE_W = `GHA_ATSIZE_W;
  localparam OFFSET_W = `GHA_OFFSET_W;
  localparam NODE_W = `GHA_NODE_W;

  // allocation
  wire new_alloc = s2_valid && (s2_type == `GHA_OP_NEW);
  wire [TRK_W-1:0] new_trk;
  wire [N_TRK-1:0] busy;
  wire free_valid;
  wire [TRK_W-1:0] free_trk;

  gha_trk_alloc #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .new_alloc(new_alloc),
      .new_src(s2_src),
      .new_trk(new_trk),
      .rc_alloc(rc_alloc),
      .rc_avail(rc_avail),
      .rc_trk(rc_trk),
      .free_valid(free_valid),
      .free_trk(free_trk),
      .busy(busy),
      .trk_can_alloc(trk_can_alloc),
      .shared_full(trk_shared_full),
      .occupancy(occupancy)
  );

  assign s2_alloc_trk = new_trk;

  // entry fields
  wire [N_TRK*LINE_W-1:0] line_flat;
  wire [N_TRK*SET_W-1:0] set_flat;
  wire [N_TRK*WAY_W-1:0] way_flat;
  wire [N_TRK-1:0] way_valid;
  wire [N_TRK*OP_W-1:0] opcode_flat;
  wire [N_TRK*REQ_W-1:0] src_flat;
  wire [N_TRK*TXN_W-1:0] txn_flat;
  wire [N_TRK-1:0] kind_recall;
  wire [N_TRK*TRK_W-1:0] miss_trk_flat;
  wire [N_TRK-1:0] malformed;
  wire [N_TRK-1:0] stash;
  wire [N_TRK-1:0] atomic_beat;
  wire [N_TRK*ATOP_W-1:0] atomic_op_flat;
  wire [N_TRK*ATSIZE_W-1:0] atomic_size_flat;
  wire [N_TRK*OFFSET_W-1:0] atomic_offset_flat;

  // entry fields by index
  wire [LINE_W-1:0] line_arr[0:N_TRK-1];
  wire [SET_W-1:0] set_arr[0:N_TRK-1];
  wire [WAY_W-1:0] way_arr[0:N_TRK-1];
  wire [OP_W-1:0] opcode_arr[0:N_TRK-1];
  wire [REQ_W-1:0] src_arr[0:N_TRK-1];
  wire [TXN_W-1:0] txn_arr[0:N_TRK-1];
  wire [TRK_W-1:0] miss_trk_arr[0:N_TRK-1];
  wire [TRK_W-1:0] recall_trk_arr[0:N_TRK-1];
  wire [NODE_W-1:0] stash_tgt_arr[0:N_TRK-1];

  // stash state
  wire [N_TRK-1:0] stash_live;
  wire [N_TRK-1:0] stash_grant_e;
  wire [N_TRK-1:0] stash_answered;
  wire [N_TRK-1:0] stash_pulled;
  wire [N_TRK-1:0] stash_pull_now;
  wire [N_TRK-1:0] stash_decline_now;
  wire [N_TRK*REQ_W-1:0] stash_tgt_flat;
  wire [N_TRK*TXN_W-1:0] stash_txn_flat;

  // way handed to a woken successor, from the chain
  wire inherit_valid;
  wire [TRK_W-1:0] inherit_trk;
  wire [TRK_W-1:0] inherit_from;
  wire inherit_way_valid = way_valid[inherit_from];
  wire [WAY_W-1:0] inherit_way = way_arr[inherit_from];

  wire [N_TRK-1:0] fill_pend;
  wire [N_TRK-1:0] hf_set_free;

  genvar e;
  generate
    for (e = 0; e < N_TRK; e = e + 1) begin : g_field
      wire [TRK_W-1:0] index = e[TRK_W-1:0];
      wire new_hit = new_alloc && (new_trk == index);
      wire rc_hit = rc_alloc && (rc_trk == index);
      wire upd_hit = upd_valid && (upd_trk == index);
      wire miss_hit = rc_alloc && !rc_walk && (rc_miss_trk == index);
      wire inherit_hit = inherit_valid && (inherit_trk == index);
      wire stash_rsp_hit = stash_rsp_valid && (stash_rsp_trk == index);
      wire free_hit = free_valid && (free_trk == index);

      reg way_valid_reg;
      reg kind_recall_reg;
      reg [LINE_W-1:0] line_reg;
      reg [SET_W-1:0] set_reg;
      reg [WAY_W-1:0] way_reg;
      reg [OP_W-1:0] opcode_reg;
      reg [REQ_W-1:0] src_reg;
      reg [TXN_W-1:0] txn_reg;
      // verilator lint_off UNUSEDSIGNAL
      // QoS is kept with the entry for the debug probe groups.
      reg [QOS_W-1:0] qos_reg;
      // verilator lint_on UNUSEDSIGNAL
      reg [TRK_W-1:0] miss_trk_reg;
      reg [TRK_W-1:0] recall_trk_reg;
      reg malformed_reg;
      reg stash_reg;
      reg [NODE_W-1:0] stash_tgt_reg;
      reg [ATOP_W-1:0] atomic_op_reg;
      reg [ATSIZE_W-1:0] atomic_size_reg;
      reg [OFFSET_W-1:0] atomic_offset_reg;
      reg stash_live_reg;
      reg stash_grant_e_reg;
      reg stash_answered_reg;
      reg stash_pulled_reg;
      reg [TXN_W-1:0] stash_txn_reg;

      // stash state, live from the decision that accepts it until the free
      always @(posedge clk) begin
        if (!rst_n || free_hit) begin
          stash_live_reg <= 1'b0;
          stash_grant_e_reg <= 1'b0;
          stash_answered_reg <= 1'b0;
          stash_pulled_reg <= 1'b0;
        end else begin
          if (upd_hit && upd_stash_go && !stash_live_reg) begin
            stash_live_reg <= 1'b1;
            stash_grant_e_reg <= upd_stash_grant_e;
          end
          if (stash_rsp_hit) begin
            stash_answered_reg <= 1'b1;
            stash_pulled_reg <= stash_rsp_pull;
          end
        end
      end

      always @(posedge clk) begin
        if (stash_rsp_hit && stash_rsp_pull) begin
          stash_txn_reg <= stash_rsp_txn;
        end
      end

      // control fields
      always @(posedge clk) begin
        if (!rst_n) begin
          way_valid_reg   <= 1'b0;
          kind_recall_reg <= 1'b0;
        end else if (new_hit) begin
          way_valid_reg   <= 1'b0;
          kind_recall_reg <= 1'b0;
        end else if (rc_hit) begin
          way_valid_reg   <= 1'b1;
          kind_recall_reg <= 1'b1;
        end else if (upd_hit) begin
          way_valid_reg <= upd_way_valid;
        end else if (inherit_hit && !way_valid_reg) begin
          way_valid_reg <= inherit_way_valid;
        end
      end

      // data fields, written before use and not reset
      always @(posedge clk) begin
        if (new_hit) begin
          line_reg <= s2_line;
          set_reg <= s2_set;
          opcode_reg <= s2_opcode;
          src_reg <= s2_src;
          txn_reg <= s2_txn_id;
          qos_reg <= s2_qos;
          malformed_reg <= s2_malformed;
          stash_reg <= s2_stash;
          stash_tgt_reg <= s2_stash_tgt;
          atomic_op_reg <= s2_atomic_op;
          atomic_size_reg <= s2_atomic_size;
          atomic_offset_reg <= s2_atomic_offset;
        end else if (rc_hit) begin
          line_reg <= rc_line;
          set_reg <= rc_set;
          opcode_reg <= rc_walk ? `GHA_REQ_DOMAIN_EXIT : `GHA_REQ_CLEAN_INVALID;
          src_reg <= rc_walk ? rc_walk_src : {REQ_W{1'b0}};
          txn_reg <= {TXN_W{1'b0}};
          qos_reg <= {QOS_W{1'b0}};
          malformed_reg <= 1'b0;
          stash_reg <= 1'b0;
          stash_tgt_reg <= {NODE_W{1'b0}};
          atomic_op_reg <= {ATOP_W{1'b0}};
          atomic_size_reg <= {ATSIZE_W{1'b0}};
          atomic_offset_reg <= {OFFSET_W{1'b0}};
        end
        if (rc_hit) begin
          way_reg <= rc_way;
          miss_trk_reg <= rc_miss_trk;
        end else if (upd_hit && upd_way_valid) begin
          way_reg <= upd_way;
        end else if (inherit_hit && !way_valid_reg) begin
          way_reg <= inherit_way;
        end
        if (miss_hit) begin
          recall_trk_reg <= rc_trk;
        end
      end

      assign line_flat[e*LINE_W+:LINE_W] = line_reg;
      assign set_flat[e*SET_W+:SET_W] = set_reg;
      assign way_flat[e*WAY_W+:WAY_W] = way_reg;
      assign way_valid[e] = way_valid_reg;
      assign opcode_flat[e*OP_W+:OP_W] = opcode_reg;
      assign src_flat[e*REQ_W+:REQ_W] = src_reg;
      assign txn_flat[e*TXN_W+:TXN_W] = txn_reg;
      assign kind_recall[e] = kind_recall_reg;
      assign miss_trk_flat[e*TRK_W+:TRK_W] = miss_trk_reg;
      assign malformed[e] = malformed_reg;
      assign stash[e] = stash_reg;
      assign stash_tgt_arr[e] = stash_tgt_reg;
      assign stash_tgt_flat[e*REQ_W+:REQ_W] = stash_tgt_reg[REQ_W-1:0];
      assign stash_txn_flat[e*TXN_W+:TXN_W] = stash_txn_reg;
      assign stash_live[e] = stash_live_reg;
      assign stash_grant_e[e] = stash_grant_e_reg;
      assign stash_answered[e] = stash_answered_reg;
      assign stash_pulled[e] = stash_pulled_reg;
      assign stash_pull_now[e] = stash_rsp_hit && stash_rsp_pull;
      assign stash_decline_now[e] = stash_rsp_hit && !stash_rsp_pull;
      assign atomic_beat[e] = atomic_offset_reg[OFFSET_W-1];
      assign atomic_op_flat[e*ATOP_W+:ATOP_W] = atomic_op_reg;
      assign atomic_size_flat[e*ATSIZE_W+:ATSIZE_W] = atomic_size_reg;
      assign atomic_offset_flat[e*OFFSET_W+:OFFSET_W] = atomic_offset_reg;
      assign line_arr[e] = line_reg;
      assign set_arr[e] = set_reg;
      assign way_arr[e] = way_reg;
      assign opcode_arr[e] = opcode_reg;
      assign src_arr[e] = src_reg;
      assign txn_arr[e] = txn_reg;
      assign miss_trk_arr[e] = miss_trk_reg;
      assign recall_trk_arr[e] = recall_trk_reg;
    end
  endgenerate

  // waits, retire and deferred jobs
  wire [N_TRK-1:0] closing;
  wire [N_TRK-1:0] ready;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker.
  wire [N_TRK-1:0] decided;
  wire [N_TRK-1:0] first_live;
  wire [N_TRK-1:0] owes_message;
  wire [N_TRK-1:0] mem_settled;
  // verilator lint_on UNUSEDSIGNAL
  wire [N_TRK-1:0] snp_pend;
  wire [N_TRK-1:0] ack_pend;
  wire [N_TRK-1:0] ack_exp;
  wire [N_TRK-1:0] final_pend;
  wire [N_TRK-1:0] hf_wait;
  wire [N_TRK-1:0] from_buf;
  wire [N_TRK-1:0] pass_dirty;
  wire [N_TRK-1:0] rd_issued;
  wire [N_TRK-1:0] wildcard_done;
  wire [N_TRK-1:0] way_wait;
  wire hf_req_a;
  wire [TRK_W-1:0] hf_req_a_trk;
  wire hf_req_b;
  wire [TRK_W-1:0] hf_req_b_trk;
  wire ack_error_valid;
  wire [TRK_W-1:0] ack_error_trk;
  wire append_atomic_valid;
  wire [TRK_W-1:0] append_atomic_trk;
  wire [N_TRK-1:0] exec_done;
  wire [N_TRK-1:0] atomic_live;
  wire [N_TRK-1:0] atomic_inputs_in;
  wire [N_TRK-1:0] exec_started;
  wire pass_go;
  wire [TRK_W-1:0] pass_from;
  wire [TRK_W-1:0] pass_to;
  wire [N_TRK-1:0] pass_wait;
  wire [N_TRK-1:0] has_next;
  wire [N_TRK*TRK_W-1:0] next_flat;
  wire stash_fin_valid;
  wire [TRK_W-1:0] stash_fin_trk;
  wire stash_fin_ready;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the checkers.
  wire [N_TRK-1:0] stash_ack_in;
  wire [N_TRK-1:0] stash_dat_sent;
  wire [N_TRK-1:0] retry_pend;
  // verilator lint_on UNUSEDSIGNAL

  // a data beat from a requester, which can be a stash target
  wire dat_from_req;
  generate
    if (NODE_W > REQ_W) begin : g_dat_src_range
      assign dat_from_req = dat_valid && (dat_src[NODE_W-1:REQ_W] == {(NODE_W - REQ_W) {1'b0}});
    end else begin : g_dat_src_full
      assign dat_from_req = dat_valid;
    end
  endgenerate

  gha_trk_retire #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK)
  ) u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .busy(busy),
      .closing(closing),
      .free_valid(free_valid),
      .free_trk(free_trk),
      .kind_recall(kind_recall),
      .opcode_flat(opcode_flat),
      .src_flat(src_flat),
      .txn_flat(txn_flat),
      .line_flat(line_flat),
      .miss_trk_flat(miss_trk_flat),
      .malformed(malformed),
      .atomic_beat(atomic_beat),
      .stash_live(stash_live),
      .stash_answered(stash_answered),
      .stash_pulled(stash_pulled),
      .stash_pull_now(stash_pull_now),
      .stash_decline_now(stash_decline_now),
      .stash_grant_e(stash_grant_e),
      .stash_tgt_flat(stash_tgt_flat),
      .stash_txn_flat(stash_txn_flat),
      .stash_snp_valid(stash_snp_valid),
      .stash_snp_trk(stash_snp_trk),
      .upd_valid(upd_valid),
      .upd_trk(upd_trk),
      .upd_ack_pend(upd_ack_pend),
      .upd_wrdata_pend(upd_wrdata_pend),
      .upd_rd_issued(upd_rd_issued),
      .upd_snp_pend(upd_snp_pend),
      .upd_final_pend(upd_final_pend),
      .upd_fill_pend(upd_fill_pend),
      .upd_retry_pend(upd_retry_pend),
      .upd_wildcard(upd_wildcard),
      .upd_comp_deferred(upd_comp_deferred),
      .upd_compdata(upd_compdata),
      .upd_dat_state(upd_dat_state),
      .upd_ack_cnt(upd_ack_cnt),
      .upd_err(upd_err),
      .upd_fwd(upd_fwd),
      .upd_rsp_now(upd_rsp_now),
      .head_done_valid(head_done_valid),
      .head_done_trk(head_done_trk),
      .rc_alloc(rc_alloc),
      .rc_trk(rc_trk),
      .rc_snp_sent(rc_snp_sent),
      .rc_chain(rc_chain),
      .rc_walk(rc_walk),
      .fill_done_valid(fill_done_valid),
      .fill_miss_trk(fill_miss_trk),
      .fill_recall_trk(fill_recall_trk),
      .exit_release(exit_release),
      .append_atomic_valid(append_atomic_valid),
      .append_atomic_trk(append_atomic_trk),
      .exec_done(exec_done),
      .exec_done_valid(exec_done_valid),
      .exec_done_trk(exec_done_trk),
      .exec_done_err(exec_done_err),
      .exec_done_dirty(exec_done_dirty),
      .exec_done_failed(exec_done_failed),
      .pass_go(pass_go),
      .pass_from(pass_from),
      .pass_to(pass_to),
      .atomic_live(atomic_live),
      .atomic_inputs_in(atomic_inputs_in),
      .hf_req_a(hf_req_a),
      .hf_req_a_trk(hf_req_a_trk),
      .hf_req_b(hf_req_b),
      .hf_req_b_trk(hf_req_b_trk),
      .snp_done_valid(snp_done_valid),
      .snp_done_trk(snp_done_trk),
      .snp_done_from_buf(snp_done_from_buf),
      .snp_done_pass_dirty(snp_done_pass_dirty),
      .snp_done_with_data(snp_done_with_data),
      .ack_valid(ack_valid),
      .ack_trk(ack_trk),
      .ack_src(ack_src),
      .resp_valid(resp_valid),
      .resp_with_data(resp_with_data),
      .dat_valid(dat_from_req),
      .dat_src(dat_src[REQ_W-1:0]),
      .wrdata_done_valid(wrdata_done_valid),
      .wrdata_done_trk(wrdata_done_trk),
      .snpdata_done_valid(snpdata_done_valid),
      .snpdata_done_trk(snpdata_done_trk),
      .dat_poison(dat_poison),
      .rd_done_valid(rd_done_valid),
      .rd_done_trk(rd_done_trk),
      .rd_done_err(rd_done_err),
      .wr_done_valid(wr_done_valid),
      .wr_done_trk(wr_done_trk),
      .wr_done_err(wr_done_err),
      .rsp_sent_valid(rsp_sent_valid),
      .rsp_sent_trk(rsp_sent_trk),
      .dat_sent_valid(dat_sent_valid),
      .dat_sent_trk(dat_sent_trk),
      .ready(ready),
      .decided(decided),
      .snp_pend(snp_pend),
      .ack_pend(ack_pend),
      .ack_exp(ack_exp),
      .final_pend(final_pend),
      .hf_wait(hf_wait),
      .fill_pend(fill_pend),
      .from_buf(from_buf),
      .pass_dirty(pass_dirty),
      .rd_issued(rd_issued),
      .wildcard_done(wildcard_done),
      .way_wait(way_wait),
      .retry_pend(retry_pend),
      .owes_message(owes_message),
      .mem_settled(mem_settled),
      .stash_fin_valid(stash_fin_valid),
      .stash_fin_trk(stash_fin_trk),
      .stash_fin_ready(stash_fin_ready),
      .stash_ack_in(stash_ack_in),
      .stash_dat_sent(stash_dat_sent),
      .mw_valid(mw_valid),
      .mw_trk(mw_trk),
      .mw_line(mw_line),
      .mw_masked(mw_masked),
      .mw_ready(mw_ready),
      .egr2_valid(egr2_valid),
      .egr2_kind(egr2_kind),
      .egr2_trk(egr2_trk),
      .egr2_tgt(egr2_tgt),
      .egr2_txn_id(egr2_txn_id),
      .egr2_state(egr2_state),
      .egr2_ack_cnt(egr2_ack_cnt),
      .egr2_fwd(egr2_fwd),
      .egr2_err(egr2_err),
      .egr2_single(egr2_single),
      .egr2_beat(egr2_beat),
      .egr2_stash(egr2_stash),
      .egr2_ready(egr2_ready),
      .rc_done_valid(rc_done_valid),
      .rc_done_recall_trk(rc_done_recall_trk),
      .rc_done_miss_trk(rc_done_miss_trk),
      .retry_valid(retry_valid),
      .retry_trk(retry_trk),
      .slot_reset_valid(slot_reset_valid),
      .slot_reset_trk(slot_reset_trk),
      .expect_wrdata(expect_wrdata),
      .expect_snpdata(expect_snpdata),
      .ack_error_valid(ack_error_valid),
      .ack_error_trk(ack_error_trk)
  );

  // chains, close and free, op sources
  // A DomainExit request names no line, so it joins no chain and takes no part in the compare. A
  // malformed atomic is kept out the same way, so it is answered at its first pass.
  wire s2_exit = (s2_opcode == `GHA_REQ_DOMAIN_EXIT);
  wire s2_unchained = s2_exit || ((s2_type == `GHA_OP_NEW) && s2_malformed);
  wire [`GHA_OP_TYPE_W-1:0] s2_chain_type = s2_unchained ? `GHA_OP_WALK : s2_type;
  gha_trk_chain #(
      .N_TRK  (N_TRK),
      .SF_SETS(SF_SETS)
  ) u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .s2_valid(s2_valid),
      .s2_type(s2_chain_type),
      .s2_line(s2_line),
      .new_trk(new_trk),
      .s3_chained(s3_chained),
      .busy(busy),
      .line_flat(line_flat),
      .set_flat(set_flat),
      .rc_alloc(rc_alloc),
      .rc_trk(rc_trk),
      .rc_chain(rc_chain),
      .rc_line(rc_line),
      .rc_set(rc_set),
      .ready(ready & ~pass_wait),
      .ack_exp(ack_exp),
      .snp_pend(snp_pend),
      .ack_pend(ack_pend),
      .final_pend(final_pend),
      .hf_wait(hf_wait),
      .stash_live(stash_live),
      .stash_fin_valid(stash_fin_valid),
      .stash_fin_trk(stash_fin_trk),
      .stash_fin_ready(stash_fin_ready),
      .snp_done_valid(snp_done_valid),
      .snp_done_trk(snp_done_trk),
      .ack_valid(ack_valid),
      .ack_trk(ack_trk),
      .resp_valid(resp_valid),
      .resp_one_left(resp_one_left),
      .hf_set_free(hf_set_free),
      .pass_go(pass_go),
      .pass_from(pass_from),
      .pass_to(pass_to),
      .exec_started(exec_started),
      .pass_wait(pass_wait),
      .has_next(has_next),
      .next_flat(next_flat),
      .closing(closing),
      .free_valid(free_valid),
      .free_trk(free_trk),
      .inherit_valid(inherit_valid),
      .inherit_trk(inherit_trk),
      .inherit_from(inherit_from),
      .hf_req_a(hf_req_a),
      .hf_req_a_trk(hf_req_a_trk),
      .hf_req_b(hf_req_b),
      .hf_req_b_trk(hf_req_b_trk),
      .hf_valid(hf_valid),
      .hf_type(hf_type),
      .hf_trk(hf_trk),
      .hf_trk2(hf_trk2),
      .hf_line(hf_line),
      .hf_set(hf_set),
      .hf_grant(hf_grant),
      .hf_now(hf_now),
      .hf_queue_valid(hf_queue_valid),
      .hf_queue_set(hf_queue_set),
      .wake_valid(wake_valid),
      .wake_trk(wake_trk),
      .wake_line(wake_line),
      .wake_set(wake_set),
      .wake_grant(wake_grant),
      .first_live(first_live),
      .evt_append(evt_append),
      .evt_handoff(evt_handoff)
  );

  // atomic execution
  gha_trk_atomic #(
      .N_TRK(N_TRK)
  ) u_atomic (
      .clk(clk),
      .rst_n(rst_n),
      .atomic_live(atomic_live),
      .atomic_inputs_in(atomic_inputs_in),
      .final_pend(final_pend),
      .opcode_flat(opcode_flat),
      .atomic_op_flat(atomic_op_flat),
      .atomic_size_flat(atomic_size_flat),
      .atomic_offset_flat(atomic_offset_flat),
      .has_next(has_next),
      .next_flat(next_flat),
      .free_valid(free_valid),
      .free_trk(free_trk),
      .exec_valid(exec_valid),
      .exec_trk(exec_trk),
      .exec_opcode(exec_opcode),
      .exec_atomic_op(exec_atomic_op),
      .exec_size(exec_size),
      .exec_offset(exec_offset),
      .exec_pass(exec_pass),
      .exec_pass_trk(exec_pass_trk),
      .exec_ready(exec_ready),
      .pass_go(pass_go),
      .pass_from(pass_from),
      .pass_to(pass_to),
      .exec_done_valid(exec_done_valid),
      .exec_done_trk(exec_done_trk),
      .exec_done(exec_done),
      .exec_started(exec_started),
      .evt_atomic_exec(evt_atomic_exec),
      .evt_line_pass(evt_line_pass)
  );

  // Transactions that name each requester, for the end of its exit. A DomainExit request waits for
  // the exit itself and a victim recall names no requester, so both are left out. A live stash
  // names its target as well.
  wire [N_TRK-1:0] exit_request;
  wire [N_TRK-1:0] victim_recall;
  genvar x;
  generate
    for (x = 0; x < N_TRK; x = x + 1) begin : g_exit_kind
      wire opcode_exit = (opcode_arr[x] == `GHA_REQ_DOMAIN_EXIT);
      assign exit_request[x] = !kind_recall[x] && opcode_exit;
      assign victim_recall[x] = kind_recall[x] && !opcode_exit;
    end
  endgenerate
  assign busy_live = busy & ~exit_request;

  reg [N_REQ-1:0] req_live_next;
  integer n;
  always @(*) begin
    req_live_next = {N_REQ{1'b0}};
    for (n = 0; n < N_TRK; n = n + 1) begin
      if (busy_live[n] && !victim_recall[n]) begin
        req_live_next[src_arr[n]] = 1'b1;
      end
      if (busy_live[n] && stash_live[n]) begin
        req_live_next[stash_tgt_flat[n*REQ_W+:REQ_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_live <= {N_REQ{1'b0}};
    end else begin
      req_live <= req_live_next;
    end
  end

  // line and set of the back-invalidation queue heads
  assign fill_look_line  = line_arr[fill_look_trk];
  assign fill_look_set   = set_arr[fill_look_trk];
  assign retry_look_line = line_arr[retry_look_trk];
  assign retry_look_set  = set_arr[retry_look_trk];

  // Data slots are cleared as trackers are freed. Two trackers can be
  // allocated in one cycle but only one is freed, and a slot is always
  // clean again before its tracker can be reallocated.
  assign slot_clear_valid = free_valid;
  assign slot_clear_trk   = free_trk;

  // set of every entry against the op at S2, kept down to S5
  reg [N_TRK-1:0] s2_set_match;
  reg [N_TRK-1:0] s3_set_match_reg;
  reg [N_TRK-1:0] s4_set_match_reg;
  reg [N_TRK-1:0] s5_set_match_reg;
  integer p;
  always @(*) begin
    for (p = 0; p < N_TRK; p = p + 1) begin
      s2_set_match[p] = (set_flat[p*SET_W+:SET_W] == s2_set);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_set_match_reg <= {N_TRK{1'b0}};
      s5_set_match_reg <= {N_TRK{1'b0}};
    end else begin
      s4_set_match_reg <= s3_set_match_reg;
      s5_set_match_reg <= s4_set_match_reg;
    end
  end

  // An entry that a CompAck can start has held its set since long before
  // its decision, so the matches made at S2 still hold at S5. A CompAck op
  // may issue when its set is in no stage from S2 to S5 and its bank is free.
  wire [N_TRK-1:0] set_clash = ({N_TRK{pipe_set_valid[0]}} & s2_set_match) |
      ({N_TRK{pipe_set_valid[1]}} & s3_set_match_reg) |
      ({N_TRK{pipe_set_valid[2]}} & s4_set_match_reg) |
      ({N_TRK{pipe_set_valid[3]}} & s5_set_match_reg);
  genvar f;
  generate
    for (f = 0; f < N_TRK; f = f + 1) begin : g_set_free
      wire [`GHA_SF_BANK_W-1:0] bank = set_flat[f*SET_W+:`GHA_SF_BANK_W];
      assign hf_set_free[f] = !set_clash[f] && issue_bank_ok[bank];
    end
  endgenerate

  // busy and reserved ways of the op's set, one stage ahead of S4
  reg [SF_WAYS-1:0] busy_ways_next;
  reg [SF_WAYS-1:0] reserved_ways_next;
  integer t;
  always @(*) begin
    busy_ways_next = {SF_WAYS{1'b0}};
    reserved_ways_next = {SF_WAYS{1'b0}};
    for (t = 0; t < N_TRK; t = t + 1) begin
      if (s3_set_match_reg[t] && busy[t] && way_valid[t]) begin
        if (fill_pend[t] && !kind_recall[t]) begin
          reserved_ways_next[way_flat[t*WAY_W+:WAY_W]] = 1'b1;
        end else begin
          busy_ways_next[way_flat[t*WAY_W+:WAY_W]] = 1'b1;
        end
      end
    end
  end

  // Another miss of the set waits for a way. The op's own tracker is left
  // out, since a retry op is the oldest waiting miss of its set.
  reg [TRK_W-1:0] s3_own_reg;
  reg s3_atomic_reg;
  reg s4_retry_wait_reg;
  wire [N_TRK-1:0] s3_own_onehot = {{(N_TRK - 1) {1'b0}}, 1'b1} << s3_own_reg;
  wire retry_wait_next = |(s3_set_match_reg & busy & way_wait & ~s3_own_onehot);

  // An atomic appended at S3 never reaches S5, so the tracker sends its DBIDResp.
  wire s2_atomic = (s2_opcode >= `GHA_REQ_ATOMIC_STORE) && (s2_opcode <= `GHA_REQ_ATOMIC_COMPARE);
  assign append_atomic_valid = s3_chained && s3_atomic_reg;
  assign append_atomic_trk   = s3_own_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_set_match_reg <= {N_TRK{1'b0}};
      s3_own_reg <= {TRK_W{1'b0}};
      s3_atomic_reg <= 1'b0;
      s4_busy_ways <= {SF_WAYS{1'b0}};
      s4_reserved_ways <= {SF_WAYS{1'b0}};
      s4_retry_wait_reg <= 1'b0;
    end else begin
      s3_set_match_reg <= s2_set_match;
      s3_own_reg <= new_alloc ? new_trk : s2_trk;
      s3_atomic_reg <= new_alloc && s2_atomic && !s2_malformed;
      s4_busy_ways <= busy_ways_next;
      s4_reserved_ways <= reserved_ways_next;
      s4_retry_wait_reg <= retry_wait_next;
    end
  end

  // S5 read ports, registered from the S4 indices
  always @(posedge clk) begin
    if (!rst_n) begin
      s5_a_kind_recall <= 1'b0;
      s5_b_kind_recall <= 1'b0;
      s5_b_way <= {WAY_W{1'b0}};
      s5_a_opcode <= {OP_W{1'b0}};
      s5_a_src <= {REQ_W{1'b0}};
      s5_a_txn_id <= {TXN_W{1'b0}};
      s5_a_way_valid <= 1'b0;
      s5_a_way <= {WAY_W{1'b0}};
      s5_a_from_buf <= 1'b0;
      s5_a_pass_dirty <= 1'b0;
      s5_a_rd_issued <= 1'b0;
      s5_a_wildcard_done <= 1'b0;
      s5_a_malformed <= 1'b0;
      s5_a_stash <= 1'b0;
      s5_a_stash_tgt <= {NODE_W{1'b0}};
      s5_a_miss_trk <= {TRK_W{1'b0}};
      s5_a_recall_trk <= {TRK_W{1'b0}};
      s5_b_opcode <= {OP_W{1'b0}};
      s5_b_src <= {REQ_W{1'b0}};
      s5_b_txn_id <= {TXN_W{1'b0}};
      s5_b_rd_issued <= 1'b0;
      s5_b_wildcard_done <= 1'b0;
      s5_b_stash <= 1'b0;
      s5_b_stash_tgt <= {NODE_W{1'b0}};
      s5_a_stash_live <= 1'b0;
      s5_a_stash_pulled <= 1'b0;
      s5_a_stash_grant_e <= 1'b0;
      s5_set_retry_wait <= 1'b0;
    end else if (s4_valid) begin
      s5_a_kind_recall <= kind_recall[s4_trk];
      s5_b_kind_recall <= kind_recall[s4_trk2];
      s5_b_way <= way_arr[s4_trk2];
      s5_a_opcode <= opcode_arr[s4_trk];
      s5_a_src <= src_arr[s4_trk];
      s5_a_txn_id <= txn_arr[s4_trk];
      s5_a_way_valid <= way_valid[s4_trk];
      s5_a_way <= way_arr[s4_trk];
      s5_a_from_buf <= from_buf[s4_trk];
      s5_a_pass_dirty <= pass_dirty[s4_trk];
      s5_a_rd_issued <= rd_issued[s4_trk];
      s5_a_wildcard_done <= wildcard_done[s4_trk];
      s5_a_malformed <= malformed[s4_trk];
      s5_a_stash <= stash[s4_trk];
      s5_a_stash_tgt <= stash_tgt_arr[s4_trk];
      s5_a_miss_trk <= miss_trk_arr[s4_trk];
      s5_a_recall_trk <= recall_trk_arr[s4_trk];
      s5_b_opcode <= opcode_arr[s4_trk2];
      s5_b_src <= src_arr[s4_trk2];
      s5_b_txn_id <= txn_arr[s4_trk2];
      s5_b_rd_issued <= rd_issued[s4_trk2];
      s5_b_wildcard_done <= wildcard_done[s4_trk2];
      s5_b_stash <= stash[s4_trk2];
      s5_b_stash_tgt <= stash_tgt_arr[s4_trk2];
      s5_a_stash_live <= stash_live[s4_trk];
      s5_a_stash_pulled <= stash_pulled[s4_trk];
      s5_a_stash_grant_e <= stash_grant_e[s4_trk];
      s5_set_retry_wait <= s4_retry_wait_reg;
    end
  end

  // unexpected CompAck, logged with its own source
  reg [REQ_W-1:0] ack_src_reg;
  always @(posedge clk) begin
    if (ack_valid) begin
      ack_src_reg <= ack_src;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_class <= `GHA_ERRC_NONE;
      err_src   <= {REQ_W{1'b0}};
      err_line  <= {LINE_W{1'b0}};
    end else begin
      err_valid <= ack_error_valid;
      err_class <= `GHA_ERRC_UNEXPECTED_RSP;
      err_src   <= ack_src_reg;
      err_line  <= line_arr[ack_error_trk];
    end
  end

endmodule
