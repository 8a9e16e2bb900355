// Unit testbench of the tracker: pipeline driver, completion BFMs and an independent tracker model
`include "gha_defs.vh"

module tb_trk;

`ifdef TB_LARGE
  localparam N_REQ = 16;
  localparam N_TRK = 128;
  localparam N_RD = 96;
  localparam SF_WAYS = 16;
  localparam SF_SETS = 4096;
`else
  localparam N_REQ = 4;
  localparam N_TRK = 32;
  localparam N_RD = 24;
  localparam SF_WAYS = 8;
  localparam SF_SETS = 1024;
`endif

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);
  localparam SET_W = $clog2(SF_SETS);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam LINE_W = `GHA_LINE_W;
  localparam RC_BASE = N_REQ;
  localparam SH_BASE = N_REQ + 4;

  // lines of the test, few enough to collide
  localparam N_LINES = 14;
  localparam FREE_LIMIT = 64;
  localparam DONE_LIMIT = 4000;

  // flows chosen by the decision model
  localparam F_NONE = 0;
  localparam F_MEM = 1;
  localparam F_FWD = 2;
  localparam F_WB = 3;
  localparam F_WUF = 4;
  localparam F_PTL = 5;
  localparam F_CLEAN = 6;
  localparam F_EVICT = 7;
  localparam F_RECALL = 8;
  localparam F_RETRY = 9;
  localparam F_WILD = 10;
  localparam F_ATOMIC = 11;
  localparam F_SONCE = 12;

  logic clk;
  logic rst_n;

  // DUT ports
  logic s2_valid;
  logic [`GHA_OP_TYPE_W-1:0] s2_type;
  logic [TRK_W-1:0] s2_trk;
  logic [TRK_W-1:0] s2_trk2;
  logic [LINE_W-1:0] s2_line;
  logic [SET_W-1:0] s2_set;
  logic [`GHA_REQ_OP_W-1:0] s2_opcode;
  logic [REQ_W-1:0] s2_src;
  logic [`GHA_TXN_W-1:0] s2_txn_id;
  logic [`GHA_QOS_W-1:0] s2_qos;
  wire [TRK_W-1:0] s2_alloc_trk;
  wire [N_REQ-1:0] trk_can_alloc;
  wire s3_chained;
  logic s4_valid;
  logic [`GHA_OP_TYPE_W-1:0] s4_type;
  logic [TRK_W-1:0] s4_trk;
  logic [TRK_W-1:0] s4_trk2;
  logic [SET_W-1:0] s4_set;
  wire [SF_WAYS-1:0] s4_busy_ways;
  wire [SF_WAYS-1:0] s4_reserved_ways;
  wire s5_a_kind_recall;
  wire [`GHA_REQ_OP_W-1:0] s5_a_opcode;
  wire [REQ_W-1:0] s5_a_src;
  wire [`GHA_TXN_W-1:0] s5_a_txn_id;
  wire s5_a_way_valid;
  wire [WAY_W-1:0] s5_a_way;
  wire s5_a_from_buf;
  wire s5_a_pass_dirty;
  wire s5_a_rd_issued;
  wire s5_a_wildcard_done;
  wire [TRK_W-1:0] s5_a_miss_trk;
  wire [TRK_W-1:0] s5_a_recall_trk;
  wire s5_b_kind_recall;
  wire [WAY_W-1:0] s5_b_way;
  wire [`GHA_REQ_OP_W-1:0] s5_b_opcode;
  wire [REQ_W-1:0] s5_b_src;
  wire [`GHA_TXN_W-1:0] s5_b_txn_id;
  wire s5_b_rd_issued;
  wire s5_b_wildcard_done;
  wire s5_set_retry_wait;
  wire rc_avail;
  wire [TRK_W-1:0] rc_trk;
  logic upd_valid;
  logic [TRK_W-1:0] upd_trk;
  logic upd_way_valid;
  logic [WAY_W-1:0] upd_way;
  logic upd_ack_pend;
  logic upd_wrdata_pend;
  logic upd_rd_issued;
  logic upd_snp_pend;
  logic upd_final_pend;
  logic upd_fill_pend;
  logic upd_retry_pend;
  logic upd_wildcard;
  logic upd_comp_deferred;
  logic upd_compdata;
  logic [`GHA_STATE_W-1:0] upd_dat_state;
  logic [`GHA_ACKCNT_W-1:0] upd_ack_cnt;
  logic [`GHA_ERR_W-1:0] upd_err;
  logic upd_fwd;
  logic upd_rsp_now;
  logic upd_done_now;
  logic head_done_valid;
  logic [TRK_W-1:0] head_done_trk;
  logic rc_alloc;
  logic [LINE_W-1:0] rc_line;
  logic [SET_W-1:0] rc_set;
  logic [WAY_W-1:0] rc_way;
  logic [TRK_W-1:0] rc_miss_trk;
  logic rc_snp_sent;
  logic rc_chain;
  logic fill_done_valid;
  logic [TRK_W-1:0] fill_miss_trk;
  logic [TRK_W-1:0] fill_recall_trk;
  logic snp_done_valid;
  logic [TRK_W-1:0] snp_done_trk;
  logic snp_done_from_buf;
  logic snp_done_pass_dirty;
  logic snp_done_with_data;
  logic ack_valid;
  logic [TRK_W-1:0] ack_trk;
  logic [REQ_W-1:0] ack_src;
  logic resp_valid;
  logic [N_TRK-1:0] resp_one_left;
  logic wrdata_done_valid;
  logic [TRK_W-1:0] wrdata_done_trk;
  logic snpdata_done_valid;
  logic [TRK_W-1:0] snpdata_done_trk;
  logic dat_poison;
  wire slot_clear_valid;
  wire [TRK_W-1:0] slot_clear_trk;
  wire [N_TRK-1:0] expect_wrdata;
  wire [N_TRK-1:0] expect_snpdata;
  logic rd_done_valid;
  logic [TRK_W-1:0] rd_done_trk;
  logic rd_done_err;
  logic wr_done_valid;
  logic [TRK_W-1:0] wr_done_trk;
  logic wr_done_err;
  wire mw_valid;
  wire [TRK_W-1:0] mw_trk;
  wire [LINE_W-1:0] mw_line;
  wire mw_masked;
  logic mw_ready;
  logic rsp_sent_valid;
  logic [TRK_W-1:0] rsp_sent_trk;
  logic dat_sent_valid;
  logic [TRK_W-1:0] dat_sent_trk;
  wire egr2_valid;
  wire [`GHA_EGR_KIND_W-1:0] egr2_kind;
  wire [TRK_W-1:0] egr2_trk;
  wire [REQ_W-1:0] egr2_tgt;
  wire [`GHA_TXN_W-1:0] egr2_txn_id;
  wire [`GHA_STATE_W-1:0] egr2_state;
  wire [`GHA_ACKCNT_W-1:0] egr2_ack_cnt;
  wire egr2_fwd;
  wire [`GHA_ERR_W-1:0] egr2_err;
  logic egr2_ready;
  wire hf_valid;
  wire [`GHA_OP_TYPE_W-1:0] hf_type;
  wire [TRK_W-1:0] hf_trk;
  wire [TRK_W-1:0] hf_trk2;
  wire [LINE_W-1:0] hf_line;
  wire [SET_W-1:0] hf_set;
  logic hf_grant;
  wire hf_now;
  wire hf_queue_valid;
  wire [SET_W-1:0] hf_queue_set;
  logic [3:0] pipe_set_valid;
  logic [3:0] issue_bank_ok;
  wire wake_valid;
  wire [TRK_W-1:0] wake_trk;
  wire [LINE_W-1:0] wake_line;
  wire [SET_W-1:0] wake_set;
  logic wake_grant;
  wire rc_done_valid;
  wire [TRK_W-1:0] rc_done_recall_trk;
  wire [TRK_W-1:0] rc_done_miss_trk;
  wire retry_valid;
  wire [TRK_W-1:0] retry_trk;
  logic [TRK_W-1:0] fill_look_trk;
  wire [LINE_W-1:0] fill_look_line;
  wire [SET_W-1:0] fill_look_set;
  logic [TRK_W-1:0] retry_look_trk;
  wire [LINE_W-1:0] retry_look_line;
  wire [SET_W-1:0] retry_look_set;
  wire [TRK_W:0] occupancy;
  wire err_valid;
  wire [`GHA_ERRC_W-1:0] err_class;
  wire [REQ_W-1:0] err_src;
  wire [LINE_W-1:0] err_line;
  wire evt_append;
  wire evt_handoff;
  wire evt_atomic_exec;
  logic [`GHA_ATOP_W-1:0] s2_atomic_op;
  logic s2_stash;
  logic [`GHA_NODE_W-1:0] s2_stash_tgt;
  logic upd_stash_go;
  logic upd_stash_grant_e;
  wire s5_a_stash_live;
  wire s5_a_stash_pulled;
  wire s5_a_stash_grant_e;
  logic stash_rsp_valid;
  logic [TRK_W-1:0] stash_rsp_trk;
  logic stash_rsp_pull;
  logic [`GHA_TXN_W-1:0] stash_rsp_txn;
  wire egr2_stash;
  wire [N_REQ-1:0] req_live;
  logic [`GHA_ATSIZE_W-1:0] s2_atomic_size;
  logic [`GHA_OFFSET_W-1:0] s2_atomic_offset;
  logic exec_ready;
  logic exec_done_valid;
  logic [TRK_W-1:0] exec_done_trk;
  logic exec_done_err;
  logic exec_done_dirty;
  logic exec_done_failed;
  wire s5_a_malformed;
  wire egr2_single;
  wire egr2_beat;
  wire exec_valid;
  wire [TRK_W-1:0] exec_trk;
  wire [`GHA_REQ_OP_W-1:0] exec_opcode;
  wire [`GHA_ATOP_W-1:0] exec_atomic_op;
  wire [`GHA_ATSIZE_W-1:0] exec_size;
  wire [`GHA_OFFSET_W-1:0] exec_offset;
  wire exec_pass;
  wire [TRK_W-1:0] exec_pass_trk;
  wire evt_line_pass;

  gha_trk #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK),
      .N_RD(N_RD),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s2_valid(s2_valid),
      .s2_type(s2_type),
      .s2_trk(s2_trk),
      .s2_trk2(s2_trk2),
      .s2_line(s2_line),
      .s2_set(s2_set),
      .s2_opcode(s2_opcode),
      .s2_src(s2_src),
      .s2_txn_id(s2_txn_id),
      .s2_qos(s2_qos),
      .s2_atomic_op(s2_atomic_op),
      .s2_atomic_size(s2_atomic_size),
      .s2_atomic_offset(s2_atomic_offset),
      .s2_malformed(1'b0),
      .s2_stash(s2_stash),
      .s2_stash_tgt(s2_stash_tgt),
      .s2_alloc_trk(s2_alloc_trk),
      .trk_can_alloc(trk_can_alloc),
      .s3_chained(s3_chained),
      .s4_valid(s4_valid),
      .s4_type(s4_type),
      .s4_trk(s4_trk),
      .s4_trk2(s4_trk2),
      .s4_set(s4_set),
      .s4_busy_ways(s4_busy_ways),
      .s4_reserved_ways(s4_reserved_ways),
      .s5_a_kind_recall(s5_a_kind_recall),
      .s5_a_opcode(s5_a_opcode),
      .s5_a_src(s5_a_src),
      .s5_a_txn_id(s5_a_txn_id),
      .s5_a_way_valid(s5_a_way_valid),
      .s5_a_way(s5_a_way),
      .s5_a_from_buf(s5_a_from_buf),
      .s5_a_pass_dirty(s5_a_pass_dirty),
      .s5_a_rd_issued(s5_a_rd_issued),
      .s5_a_wildcard_done(s5_a_wildcard_done),
      .s5_a_malformed(s5_a_malformed),
      .s5_a_stash(),
      .s5_a_stash_tgt(),
      .s5_a_miss_trk(s5_a_miss_trk),
      .s5_a_recall_trk(s5_a_recall_trk),
      .s5_b_kind_recall(s5_b_kind_recall),
      .s5_b_way(s5_b_way),
      .s5_b_opcode(s5_b_opcode),
      .s5_b_src(s5_b_src),
      .s5_b_txn_id(s5_b_txn_id),
      .s5_b_rd_issued(s5_b_rd_issued),
      .s5_b_wildcard_done(s5_b_wildcard_done),
      .s5_b_stash(),
      .s5_b_stash_tgt(),
      .s5_a_stash_live(s5_a_stash_live),
      .s5_a_stash_pulled(s5_a_stash_pulled),
      .s5_a_stash_grant_e(s5_a_stash_grant_e),
      .s5_set_retry_wait(s5_set_retry_wait),
      .rc_avail(rc_avail),
      .rc_trk(rc_trk),
      .upd_valid(upd_valid),
      .upd_trk(upd_trk),
      .upd_way_valid(upd_way_valid),
      .upd_way(upd_way),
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
      .upd_stash_go(upd_stash_go),
      .upd_stash_grant_e(upd_stash_grant_e),
      .upd_done_now(upd_done_now),
      .head_done_valid(head_done_valid),
      .head_done_trk(head_done_trk),
      .rc_alloc(rc_alloc),
      .rc_line(rc_line),
      .rc_set(rc_set),
      .rc_way(rc_way),
      .rc_miss_trk(rc_miss_trk),
      .rc_snp_sent(rc_snp_sent),
      .rc_chain(rc_chain),
      .rc_walk(1'b0),
      .rc_walk_src('0),
      .fill_done_valid(fill_done_valid),
      .fill_miss_trk(fill_miss_trk),
      .fill_recall_trk(fill_recall_trk),
      .snp_done_valid(snp_done_valid),
      .snp_done_trk(snp_done_trk),
      .snp_done_from_buf(snp_done_from_buf),
      .snp_done_pass_dirty(snp_done_pass_dirty),
      .snp_done_with_data(snp_done_with_data),
      .ack_valid(ack_valid),
      .ack_trk(ack_trk),
      .ack_src(ack_src),
      .resp_valid(resp_valid),
      .resp_one_left(resp_one_left),
      .stash_rsp_valid(stash_rsp_valid),
      .stash_rsp_trk(stash_rsp_trk),
      .stash_rsp_pull(stash_rsp_pull),
      .stash_rsp_txn(stash_rsp_txn),
      .stash_snp_valid(1'b0),
      .stash_snp_trk('0),
      .resp_with_data(1'b0),
      .dat_valid(1'b0),
      .dat_src('0),
      .wrdata_done_valid(wrdata_done_valid),
      .wrdata_done_trk(wrdata_done_trk),
      .snpdata_done_valid(snpdata_done_valid),
      .snpdata_done_trk(snpdata_done_trk),
      .dat_poison(dat_poison),
      .slot_clear_valid(slot_clear_valid),
      .slot_clear_trk(slot_clear_trk),
      .slot_reset_valid(),
      .slot_reset_trk(),
      .expect_wrdata(expect_wrdata),
      .expect_snpdata(expect_snpdata),
      .rd_done_valid(rd_done_valid),
      .rd_done_trk(rd_done_trk),
      .rd_done_err(rd_done_err),
      .wr_done_valid(wr_done_valid),
      .wr_done_trk(wr_done_trk),
      .wr_done_err(wr_done_err),
      .mw_valid(mw_valid),
      .mw_trk(mw_trk),
      .mw_line(mw_line),
      .mw_masked(mw_masked),
      .mw_ready(mw_ready),
      .rsp_sent_valid(rsp_sent_valid),
      .rsp_sent_trk(rsp_sent_trk),
      .dat_sent_valid(dat_sent_valid),
      .dat_sent_trk(dat_sent_trk),
      .exec_valid(exec_valid),
      .exec_trk(exec_trk),
      .exec_opcode(exec_opcode),
      .exec_atomic_op(exec_atomic_op),
      .exec_size(exec_size),
      .exec_offset(exec_offset),
      .exec_pass(exec_pass),
      .exec_pass_trk(exec_pass_trk),
      .exec_ready(exec_ready),
      .exec_done_valid(exec_done_valid),
      .exec_done_trk(exec_done_trk),
      .exec_done_err(exec_done_err),
      .exec_done_dirty(exec_done_dirty),
      .exec_done_failed(exec_done_failed),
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
      .pipe_set_valid(pipe_set_valid),
      .issue_bank_ok(issue_bank_ok),
      .rc_done_valid(rc_done_valid),
      .rc_done_recall_trk(rc_done_recall_trk),
      .rc_done_miss_trk(rc_done_miss_trk),
      .retry_valid(retry_valid),
      .retry_trk(retry_trk),
      .exit_release('0),
      .req_live(req_live),
      .busy_live(),
      .fill_look_trk(fill_look_trk),
      .fill_look_line(fill_look_line),
      .fill_look_set(fill_look_set),
      .retry_look_trk(retry_look_trk),
      .retry_look_line(retry_look_line),
      .retry_look_set(retry_look_set),
      .occupancy(occupancy),
      .err_valid(err_valid),
      .err_class(err_class),
      .err_src(err_src),
      .err_line(err_line),
      .evt_append(evt_append),
      .evt_handoff(evt_handoff),
      .evt_atomic_exec(evt_atomic_exec),
      .evt_line_pass(evt_line_pass)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ------------------------------------------------------------------
  // test settings
  int seed;
  int n_requests;
  int n_atomics;
  int p_block;  // percent of cycles with S1 blocked
  int p_arrive;  // percent of cycles with a new arrival
  int p_recall;  // percent of memory reads that recall a victim
  int p_retry;  // percent of reads that wait for a retry
  int p_ready;  // percent of cycles with mw_ready and egr2_ready
  int p_bank;  // percent of cycles in which a bank has no issue slot
  int p_err;  // percent of read, write and WrData completions that carry an error
  int p_stash;  // percent of WriteUnique requests that carry a stash, and of those the share accepted
  int max_delay;
  int rc_delay;
  longint snp_force_cycle;
  longint bad_ack_cycle;
  int bad_ack_trk;
  int bad_ack_src;
  int race_miss_req;
  int race_late_req;
  int lone_miss_req;
  int lone_atomic_trk;
  int lone_rc_trk;
  bit lone_rc_linked;
  bit lone_rc_exec_sent;
  bit lone_rc_b_pending;
  longint lone_rc_start_cycle;
  string lone_rc_start_how;
  int written_req;
  int written_flow;
  longint written_b_cycle;
  longint written_start_cycle;
  string written_start_how;
  int n_race;
  int err_src_q[$];
  int err_expected;
  int err_seen;
  int do_sweep;
  int min_shared_recalls;
  bit sweep_mode;
  int errors;
  longint cycle;
  // cycle watchdog: a stuck tracker must end the run, not a wall-clock limit
  localparam longint STALL_LIMIT = 20000;
  longint progress_cycle;
  int progress_finished;

  // lines: test lines first, victim lines after them
  logic [LINE_W-1:0] line_of[N_LINES];
  logic [SET_W-1:0] set_of[N_LINES];

  // ------------------------------------------------------------------
  // pipeline ops
  typedef struct {
    bit valid;
    int typ;
    int trk;
    int trk2;
    int lid;
    int src;
    int opcode;
    int txn;
    int req;
    bit chained;
  } op_t;

  op_t s1_op;
  op_t p2;
  op_t p3;
  op_t p4;
  op_t p5;

  // request source, in arrival order
  typedef struct {
    int req;
    int lid;
    int src;
    int opcode;
    int txn;
    longint due;
  } req_t;

  req_t arrivals[$];
  int req_done[int];
  int req_trk[int];
  int reqs_issued;
  int reqs_finished;

  // ------------------------------------------------------------------
  // tracker model
  bit m_busy[N_TRK];
  int m_lid[N_TRK];
  int m_src[N_TRK];
  int m_opcode[N_TRK];
  int m_txn[N_TRK];
  int m_req[N_TRK];
  bit m_recall[N_TRK];
  int m_miss[N_TRK];
  int m_flow[N_TRK];
  bit m_started[N_TRK];
  bit m_released[N_TRK];
  bit m_decided[N_TRK];
  longint m_free_cycle[N_TRK];
  longint m_ready_cycle[N_TRK];
  int m_way[N_TRK];
  bit m_way_valid[N_TRK];

  bit m_snp_pend[N_TRK];
  bit m_ack_pend[N_TRK];
  bit m_ack_flow[N_TRK];
  bit m_final_pend[N_TRK];
  bit m_hf_wait[N_TRK];
  bit m_wrdata_pend[N_TRK];
  bit m_rd_pend[N_TRK];
  bit m_rd_issued[N_TRK];
  bit m_with_data[N_TRK];
  bit m_snpdata_pend[N_TRK];
  bit m_mw_need[N_TRK];
  bit m_mw_masked[N_TRK];
  bit m_wr_pend[N_TRK];
  bit m_comp_def[N_TRK];
  bit m_compdata[N_TRK];
  bit m_fill_pend[N_TRK];
  bit m_rc_done_due[N_TRK];
  bit m_retry_due[N_TRK];
  bit m_retry_wait[N_TRK];
  bit m_wild[N_TRK];
  bit m_wild_done[N_TRK];
  int m_rsp_owed[N_TRK];
  int m_dat_owed[N_TRK];
  int m_state[N_TRK];
  int m_ack_cnt[N_TRK];
  int m_err[N_TRK];

  // atomics: fields by request, execution state by tracker
  int req_atop[int];
  int req_size[int];
  int req_offset[int];
  bit m_atomic[N_TRK];
  bit m_dbid_given[N_TRK];
  bit m_dbid_owed[N_TRK];
  bit m_exec_wait[N_TRK];
  bit m_exec_sent[N_TRK];
  bit m_exec_done[N_TRK];
  bit m_rd_failed[N_TRK];
  longint t_exec[N_TRK];
  bit m_passed[N_TRK];
  bit m_pred_open[N_TRK];
  int m_pred[N_TRK];
  longint m_append_cycle[N_TRK];
  longint m_cmd_cycle[N_TRK];
  int n_atomic_pass;
  int n_atomic_no_pass_late;
  int n_atomic_exec;
  int n_atomic_dbid_append;
  int n_atomic_single;
  int n_atomic_write;
  int n_atomic_no_write;
  int n_atomic_wake;

  // stashing: the request's target, and the stash state of each tracker
  int req_stash_tgt[int];
  bit m_stash[N_TRK];
  int m_st_tgt[N_TRK];
  bit m_st_grant_e[N_TRK];
  bit m_st_answered[N_TRK];
  bit m_st_pulled[N_TRK];
  int m_st_txn[N_TRK];
  bit m_st_dat_out[N_TRK];
  bit m_st_dat_sent[N_TRK];
  bit m_st_ack_in[N_TRK];
  bit m_st_fin_raised[N_TRK];
  bit m_st_ack_before_b[N_TRK];
  longint m_st_go_cycle[N_TRK];
  longint m_st_fin_ok_cycle[N_TRK];
  int m_st_fin_wait[N_TRK];
  longint n_stash_fin_wait_max;
  longint t_st_rsp[N_TRK];
  longint t_st_dat[N_TRK];
  longint t_st_ack[N_TRK];
  longint t_st_early[N_TRK];
  int n_stash_go;
  int n_stash_dropped;
  int n_stash_once;
  int n_stash_pull;
  int n_stash_decline;
  int n_stash_dat;
  int n_stash_ack;
  int n_stash_wrong_ack;
  int n_stash_early_ack;
  int n_stash_final;
  int n_stash_ack_before_b;
  int n_stash_late_b;
  int n_stash_rd_err;
  int n_stash_ptl_held;

  // event due cycles, 0 when none
  longint t_snp[N_TRK];
  longint t_ack[N_TRK];
  longint t_rd[N_TRK];
  longint t_wrdata[N_TRK];
  longint t_snpdata[N_TRK];
  longint t_wr[N_TRK];
  longint t_rsp[N_TRK];
  longint t_rsp2[N_TRK];
  longint t_dat[N_TRK];

  // same-line chains in arrival order
  int chain_q[N_LINES][$];
  int hf_q[$];
  int wake_q[$];
  int fill_q[$];
  int retry_q[$];
  int rc_wake_trk;
  longint rc_wake_cycle;
  // recall wakes held while a free wake takes the queue's port
  bit rc_held[N_TRK];
  int n_rc_held;

  // sweep bookkeeping
  longint ack_force_cycle;
  int ack_force_trk;
  int sweep_head_flow;
  bit m_ack_manual[N_TRK];
  longint hf_due_cycle[N_TRK];
  int handoff_same_cycle;
  int handoff_issuable;
  int handoff_by_snp;
  int handoff_checked;
  int n_append;
  int n_append_closing;
  int n_wake;
  int n_handoff;
  int n_handoff_recall;
  int n_rc_linked;
  int n_rc_alone;
  int n_reserved;
  int n_rc_shared;
  int n_final;

  // data errors
  int err_trks[$];
  int n_err_upd_same;
  int n_err_upd_other;
  int n_err_alone;
  int n_err_checked;
  int n_poison_snp;

  function automatic int rnd(int lo, int hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) begin
      $display("too many errors");
      $finish;
    end
  endtask

  // ------------------------------------------------------------------
  // model helpers

  function automatic bit model_ready(int t);
    return m_busy[t] && m_decided[t] && !m_snp_pend[t] && !m_ack_pend[t] && !m_final_pend[t] &&
        !m_hf_wait[t] && !m_wrdata_pend[t] && !m_rd_pend[t] && !m_snpdata_pend[t] && !m_mw_need[t] &&
        !m_wr_pend[t] && !m_comp_def[t] && !m_compdata[t] && !m_fill_pend[t] && (m_rsp_owed[t] == 0) &&
        (m_dat_owed[t] == 0) && !m_rc_done_due[t] && !m_retry_due[t] && !m_retry_wait[t] &&
        !(m_wild[t] && !m_wild_done[t]) && !m_dbid_owed[t] && !m_exec_wait[t] &&
        (!m_stash[t] || (m_st_answered[t] && (!m_st_pulled[t] || m_st_ack_in[t])));
  endfunction

  // A live stash's FINAL may be raised once T has answered (CompAck after a pull), every own
  // answer, WrData, the last R beat and the B are in, and T's entry has been written.
  function automatic bit stash_final_ok(int t);
    return m_busy[t] && m_stash[t] && m_decided[t] && m_final_pend[t] && m_st_answered[t] &&
        (!m_st_pulled[t] || m_st_ack_in[t]) && !m_snp_pend[t] && !m_snpdata_pend[t] && !m_wrdata_pend[t] &&
        !m_rd_pend[t] && !m_mw_need[t] && !m_wr_pend[t] && !m_fill_pend[t] && !m_retry_due[t] &&
        !m_retry_wait[t] && !(m_wild[t] && !m_wild_done[t]);
  endfunction

  // T's CompData of a StashOnce whose memory read failed carries err DATA
  function automatic bit once_failed(int t);
    return ((m_opcode[t] == `GHA_REQ_STASH_ONCE_SHARED) || (m_opcode[t] == `GHA_REQ_STASH_ONCE_UNIQUE)) &&
        m_rd_failed[t];
  endfunction

  // T's CompData may leave once T has pulled and the line is whole, without waiting for the B.
  function automatic bit stash_dat_ok(int t);
    return m_stash[t] && m_st_pulled[t] && !m_snp_pend[t] && !m_snpdata_pend[t] && !m_wrdata_pend[t] &&
        !m_rd_pend[t] && !m_fill_pend[t] && !m_retry_due[t] && !m_retry_wait[t];
  endfunction

  function automatic bit atomic_opcode(int op);
    return op >= `GHA_REQ_ATOMIC_STORE && op <= `GHA_REQ_ATOMIC_COMPARE;
  endfunction

  // position of t in its chain, -1 if absent
  function automatic int chain_pos(int t);
    int l = m_lid[t];
    for (int i = 0; i < chain_q[l].size(); i++) begin
      if (chain_q[l][i] == t) return i;
    end
    return -1;
  endfunction

  // first member behind t that has not started
  function automatic int successor(int t);
    int l = m_lid[t];
    int p = chain_pos(t);
    if (p < 0) return -1;
    for (int i = p + 1; i < chain_q[l].size(); i++) begin
      if (!m_started[chain_q[l][i]]) return chain_q[l][i];
      else return -1;
    end
    return -1;
  endfunction

  // A member may start when every member ahead of it has ended or handed off.
  task automatic model_start(int t, string how);
    int l = m_lid[t];
    int p = chain_pos(t);
    if (p < 0) begin
      fail($sformatf("%s: tracker %0d starts but is in no chain", how, t));
      return;
    end
    if (m_started[t]) fail($sformatf("%s: tracker %0d started twice", how, t));
    if (!m_recall[t] && written_req >= 0 && m_req[t] == written_req + 1) begin
      written_start_cycle = cycle;
      written_start_how = how;
    end
    if (m_recall[t] && t == lone_rc_trk) begin
      lone_rc_start_cycle = cycle;
      lone_rc_start_how = how;
    end
    for (int i = 0; i < p; i++) begin
      int a = chain_q[l][i];
      if (!m_started[a]) fail($sformatf("%s: tracker %0d starts ahead of older %0d", how, t, a));
      else if (!m_released[a] && !model_ready(a))
        fail($sformatf("%s: tracker %0d starts while %0d still holds the line", how, t, a));
    end
    m_started[t] = 1'b1;
  endtask

  // ------------------------------------------------------------------
  // decision model at S5
  task automatic clear_s5_outputs();
    upd_valid = 1'b0;
    upd_trk = '0;
    upd_way_valid = 1'b0;
    upd_way = '0;
    upd_ack_pend = 1'b0;
    upd_wrdata_pend = 1'b0;
    upd_rd_issued = 1'b0;
    upd_snp_pend = 1'b0;
    upd_final_pend = 1'b0;
    upd_fill_pend = 1'b0;
    upd_retry_pend = 1'b0;
    upd_wildcard = 1'b0;
    upd_comp_deferred = 1'b0;
    upd_compdata = 1'b0;
    upd_dat_state = '0;
    upd_ack_cnt = '0;
    upd_err = '0;
    upd_fwd = 1'b0;
    upd_rsp_now = 1'b0;
    upd_done_now = 1'b0;
    upd_stash_go = 1'b0;
    upd_stash_grant_e = 1'b0;
    head_done_valid = 1'b0;
    head_done_trk = '0;
    rc_alloc = 1'b0;
    rc_line = '0;
    rc_set = '0;
    rc_way = '0;
    rc_miss_trk = '0;
    rc_snp_sent = 1'b0;
    rc_chain = 1'b0;
    fill_done_valid = 1'b0;
    fill_miss_trk = '0;
    fill_recall_trk = '0;
  endtask

  // first live member: started, not handed off, and still holding the line
  function automatic int first_live(int v);
    for (int i = 0; i < chain_q[v].size(); i++) begin
      int a = chain_q[v][i];
      if (m_started[a] && !m_released[a]) return model_ready(a) ? -2 : i;
    end
    return -1;
  endfunction

  function automatic bit recall_on_line(int v);
    for (int i = 0; i < chain_q[v].size(); i++) if (m_recall[chain_q[v][i]]) return 1'b1;
    return 1'b0;
  endfunction

  // The victim is the other line of the miss's set. It is in the filter,
  // so a line whose head is itself a miss waiting for its fill is not one.
  function automatic int pick_victim(bit busy_line, int miss_lid);
    int v = miss_lid ^ 1;
    int f = first_live(v);
    if (recall_on_line(v)) return -1;
    // An atomic that has no final entry write to make has left its line without an entry, so
    // no miss can take the line as a victim.
    if (f >= 0 && m_atomic[chain_q[v][f]] && m_decided[chain_q[v][f]] && !m_final_pend[chain_q[v][f]])
      return -1;
    if (!busy_line && chain_q[v].size() == 0) return v;
    if (busy_line && f >= 0 && !m_fill_pend[chain_q[v][f]]) return v;
    return -1;
  endfunction

  task automatic stash_go(int t, bit grant_e);
    upd_stash_go = 1'b1;
    upd_stash_grant_e = grant_e;
    upd_final_pend = 1'b1;
    m_final_pend[t] = 1'b1;
    m_stash[t] = 1'b1;
    m_st_tgt[t] = req_stash_tgt[m_req[t]];
    m_st_grant_e[t] = grant_e;
    m_st_go_cycle[t] = cycle;
    // a few targets answer long after the rest of the transaction
    t_st_rsp[t] = cycle + (chance(10) ? rnd(100, 300) : rnd(2, max_delay));
    n_stash_go++;
  endtask

  task automatic decide(int t, int force_flow);
    int flow = force_flow;
    int op = m_opcode[t];
    bit race_miss = sweep_mode && (m_req[t] == race_miss_req);
    bit lone_miss = sweep_mode && (m_req[t] == lone_miss_req);
    if (m_recall[t]) flow = F_RECALL;
    else if (race_miss || lone_miss) flow = F_MEM;
    else if (m_req[t] == written_req) flow = (written_flow == F_WILD && m_wild_done[t]) ? F_MEM : written_flow;
    else if (sweep_mode && m_req[t] == 1000) begin
      flow = sweep_head_flow;
      m_ack_manual[t] = 1'b1;
    end else if (flow == F_NONE) begin
      case (op)
        `GHA_REQ_READ_SHARED, `GHA_REQ_READ_UNIQUE: begin
          if (!sweep_mode && !m_wild_done[t] && chance(p_retry)) flow = chance(50) ? F_RETRY : F_WILD;
          else flow = chance(50) ? F_MEM : F_FWD;
        end
        `GHA_REQ_WRITE_BACK: flow = F_WB;
        `GHA_REQ_WRITE_UNIQUE_FULL: flow = F_WUF;
        `GHA_REQ_WRITE_UNIQUE_PTL: flow = F_PTL;
        `GHA_REQ_CLEAN_SHARED: flow = F_CLEAN;
        `GHA_REQ_STASH_ONCE_SHARED, `GHA_REQ_STASH_ONCE_UNIQUE: flow = F_SONCE;
        `GHA_REQ_ATOMIC_STORE, `GHA_REQ_ATOMIC_LOAD, `GHA_REQ_ATOMIC_SWAP, `GHA_REQ_ATOMIC_COMPARE:
        flow = F_ATOMIC;
        default: flow = F_EVICT;
      endcase
    end
    m_flow[t] = flow;
    m_decided[t] = 1'b1;
    // A later decision keeps a data error that came before it (an appended atomic's operand, or
    // the read of a miss that waits for a retry); every decision here carries err OK.
    upd_valid = 1'b1;
    upd_trk = t[TRK_W-1:0];
    upd_way_valid = 1'b1;
    upd_way = m_lid[t] % SF_WAYS;
    m_way[t] = m_lid[t] % SF_WAYS;
    m_way_valid[t] = 1'b1;
    m_ack_flow[t] = (flow == F_MEM) || (flow == F_FWD);
    case (flow)
      F_MEM: begin
        upd_rd_issued = 1'b1;
        upd_compdata = 1'b1;
        upd_ack_pend = 1'b1;
        upd_dat_state = `GHA_ST_E;
        upd_ack_cnt = rnd(0, 3);
        m_rd_pend[t] = 1'b1;
        m_rd_issued[t] = 1'b1;
        m_compdata[t] = 1'b1;
        m_ack_pend[t] = 1'b1;
        m_state[t] = `GHA_ST_E;
        m_ack_cnt[t] = upd_ack_cnt;
        t_rd[t] = cycle + rnd(3, max_delay);
        // recall of a victim for this miss
        if (((!sweep_mode && chance(p_recall)) || race_miss || lone_miss) && rc_avail && rc_wake_cycle < cycle) begin
          bit chained = race_miss || lone_miss || chance(40);
          // a victim seen busy whose chain is gone by S5
          bit gone = !chained && chance(20);
          // The lone atomic's line has no entry, so only the exit walk could recall it. The chain
          // logic cannot tell the two kinds of recall apart, so a victim recall stands in here.
          int v = lone_miss ? (m_lid[t] ^ 1) : pick_victim(chained, m_lid[t]);
          int r = rc_trk;
          if (v >= 0) begin
            chained = chained || gone;
            if (m_busy[r]) fail($sformatf("recall tracker %0d offered while busy", r));
            if (!(r >= RC_BASE && r < RC_BASE + 4)) begin
              n_rc_shared++;
              for (int k = RC_BASE; k < RC_BASE + 4; k++) begin
                if (!m_busy[k] && m_free_cycle[k] < cycle - 2)
                  fail($sformatf("recall took shared %0d while recall entry %0d was idle", r, k));
              end
            end
            rc_alloc = 1'b1;
            rc_line = line_of[v];
            rc_set = set_of[v];
            rc_way = upd_way + 1;
            rc_miss_trk = t[TRK_W-1:0];
            rc_snp_sent = !chained;
            rc_chain = chained;
            upd_fill_pend = 1'b1;
            m_fill_pend[t] = 1'b1;
            m_busy[r] = 1'b1;
            m_lid[r] = v;
            m_recall[r] = 1'b1;
            m_miss[r] = t;
            m_flow[r] = F_RECALL;
            m_released[r] = 1'b0;
            m_fill_pend[r] = 1'b1;
            m_way_valid[r] = 1'b0;
            m_ack_flow[r] = 1'b0;
            m_with_data[r] = 1'b0;
            m_mw_masked[r] = 1'b0;
            m_ack_manual[r] = 1'b0;
            m_err[r] = `GHA_ERR_OK;
            m_rd_issued[r] = 1'b0;
            clear_stash(r);
            if (chained) begin
              // linked behind the first live member, decided when woken
              int f = first_live(v);
              m_decided[r] = 1'b0;
              m_started[r] = 1'b0;
              if (lone_miss) begin
                lone_rc_trk = r;
                lone_rc_linked = (f >= 0);
                lone_rc_exec_sent = m_exec_sent[lone_atomic_trk];
                lone_rc_b_pending = m_wr_pend[lone_atomic_trk];
              end
              if (f >= 0) begin
                chain_q[v].insert(f + 1, r);
                n_rc_linked++;
              end else begin
                n_rc_alone++;
                chain_q[v].push_back(r);
                rc_wake_trk = r;
                rc_wake_cycle = cycle + 1;
              end
            end else begin
              m_decided[r] = 1'b1;
              m_started[r] = 1'b1;
              m_snp_pend[r] = 1'b1;
              m_rc_done_due[r] = 1'b1;
              m_with_data[r] = chance(50);
              m_snpdata_pend[r] = m_with_data[r];
              m_mw_need[r] = m_with_data[r];
              t_snp[r] = cycle + rnd(4, rc_delay);
              if (m_with_data[r]) t_snpdata[r] = cycle + rnd(4, rc_delay);
              chain_q[v].push_back(r);
            end
          end
        end
      end
      F_FWD: begin
        upd_snp_pend = 1'b1;
        upd_ack_pend = 1'b1;
        upd_final_pend = 1'b1;
        upd_rsp_now = 1'b1;
        upd_fwd = 1'b1;
        m_snp_pend[t] = 1'b1;
        m_ack_pend[t] = 1'b1;
        m_final_pend[t] = 1'b1;
        m_rsp_owed[t]++;
        t_rsp[t] = cycle + rnd(1, 6);
        t_snp[t] = cycle + rnd(4, max_delay);
      end
      F_WB: begin
        upd_wrdata_pend = 1'b1;
        upd_rsp_now = 1'b1;
        m_wrdata_pend[t] = 1'b1;
        m_mw_need[t] = 1'b1;
        m_rsp_owed[t]++;
        t_rsp[t] = cycle + rnd(1, 6);
      end
      F_WUF, F_PTL: begin
        upd_snp_pend = 1'b1;
        upd_wrdata_pend = 1'b1;
        upd_rsp_now = 1'b1;
        upd_comp_deferred = 1'b1;
        upd_final_pend = 1'b1;
        m_snp_pend[t] = 1'b1;
        m_wrdata_pend[t] = 1'b1;
        m_final_pend[t] = 1'b1;
        m_comp_def[t] = 1'b1;
        m_mw_need[t] = 1'b1;
        m_rsp_owed[t]++;
        m_state[t] = 0;
        m_ack_cnt[t] = 0;
        t_rsp[t] = cycle + rnd(1, 6);
        t_snp[t] = cycle + rnd(4, max_delay);
        if (flow == F_PTL) begin
          m_with_data[t] = chance(50);
          m_snpdata_pend[t] = m_with_data[t];
          m_mw_masked[t] = !m_with_data[t];
          if (m_with_data[t]) t_snpdata[t] = cycle + rnd(4, max_delay);
        end
        // A stash the decision accepts; a partial one reads memory in the decision.
        if (req_stash_tgt.exists(m_req[t])) begin
          if (chance(75)) begin
            stash_go(t, 1'b1);
            if (flow == F_PTL) begin
              upd_rd_issued = 1'b1;
              m_rd_pend[t] = 1'b1;
              m_rd_issued[t] = 1'b1;
              t_rd[t] = cycle + rnd(3, max_delay);
            end
          end else begin
            n_stash_dropped++;
          end
        end
      end
      F_SONCE: begin
        // Comp and AR in the decision; a StashOnceUnique may also invalidate sharers.
        upd_rsp_now = 1'b1;
        upd_rd_issued = 1'b1;
        upd_final_pend = 1'b1;
        m_rsp_owed[t]++;
        t_rsp[t] = cycle + rnd(1, 6);
        m_rd_pend[t] = 1'b1;
        m_rd_issued[t] = 1'b1;
        t_rd[t] = cycle + rnd(3, max_delay);
        m_final_pend[t] = 1'b1;
        if (m_opcode[t] == `GHA_REQ_STASH_ONCE_UNIQUE && chance(50)) begin
          upd_snp_pend = 1'b1;
          m_snp_pend[t] = 1'b1;
          t_snp[t] = cycle + rnd(4, max_delay);
        end
        stash_go(t, (m_opcode[t] == `GHA_REQ_STASH_ONCE_UNIQUE) || chance(50));
        n_stash_once++;
      end
      F_CLEAN: begin
        upd_snp_pend = 1'b1;
        upd_final_pend = 1'b1;
        upd_comp_deferred = 1'b1;
        m_snp_pend[t] = 1'b1;
        m_final_pend[t] = 1'b1;
        m_comp_def[t] = 1'b1;
        m_state[t] = 0;
        m_ack_cnt[t] = 0;
        m_with_data[t] = (m_req[t] == written_req) || chance(50);
        m_snpdata_pend[t] = m_with_data[t];
        m_mw_need[t] = m_with_data[t];
        t_snp[t] = cycle + rnd(4, max_delay);
        if (m_with_data[t]) t_snpdata[t] = cycle + rnd(4, max_delay);
      end
      F_RETRY: begin
        upd_retry_pend = 1'b1;
        upd_way_valid = 1'b0;
        m_way_valid[t] = 1'b0;
        m_retry_due[t] = 1'b1;
        m_ack_flow[t] = 1'b0;
      end
      F_WILD: begin
        upd_wildcard = 1'b1;
        upd_snp_pend = 1'b1;
        upd_way_valid = 1'b0;
        m_way_valid[t] = 1'b0;
        m_ack_flow[t] = 1'b0;
        m_wild[t] = 1'b1;
        m_snp_pend[t] = 1'b1;
        m_with_data[t] = (m_req[t] == written_req) || chance(50);
        m_snpdata_pend[t] = m_with_data[t];
        m_mw_need[t] = m_with_data[t];
        t_snp[t] = cycle + rnd(4, max_delay);
        if (m_with_data[t]) t_snpdata[t] = cycle + rnd(4, max_delay);
      end
      F_ATOMIC: begin
        // An appended atomic had its DBIDResp from the tracker at S3.
        if (!m_dbid_given[t]) begin
          upd_wrdata_pend = 1'b1;
          upd_rsp_now = 1'b1;
          m_wrdata_pend[t] = 1'b1;
          m_dbid_given[t] = 1'b1;
          m_rsp_owed[t]++;
          t_rsp[t] = cycle + rnd(1, 6);
        end else begin
          n_atomic_wake++;
        end
        upd_rd_issued = 1'b1;
        m_rd_pend[t] = 1'b1;
        m_rd_issued[t] = 1'b1;
        t_rd[t] = cycle + rnd(3, max_delay);
        if (chance(50)) begin
          upd_snp_pend = 1'b1;
          upd_final_pend = 1'b1;
          m_snp_pend[t] = 1'b1;
          m_final_pend[t] = 1'b1;
          m_with_data[t] = chance(50);
          m_snpdata_pend[t] = m_with_data[t];
          t_snp[t] = cycle + rnd(4, max_delay);
          if (m_with_data[t]) t_snpdata[t] = cycle + rnd(4, max_delay);
        end
        if (m_opcode[t] == `GHA_REQ_ATOMIC_STORE) begin
          upd_comp_deferred = 1'b1;
          m_comp_def[t] = 1'b1;
        end else begin
          upd_compdata = 1'b1;
          m_compdata[t] = 1'b1;
        end
        upd_dat_state = `GHA_ST_I;
        m_state[t] = `GHA_ST_I;
        m_ack_cnt[t] = 0;
        m_exec_wait[t] = 1'b1;
      end
      F_RECALL: begin
        upd_snp_pend = 1'b1;
        m_snp_pend[t] = 1'b1;
        m_rc_done_due[t] = 1'b1;
        m_with_data[t] = chance(50);
        m_snpdata_pend[t] = m_with_data[t];
        m_mw_need[t] = m_with_data[t];
        t_snp[t] = cycle + rnd(4, rc_delay);
        if (m_with_data[t]) t_snpdata[t] = cycle + rnd(4, rc_delay);
      end
      default: begin
        upd_rsp_now = 1'b1;
        m_rsp_owed[t]++;
        t_rsp[t] = cycle + rnd(1, 6);
      end
    endcase
    upd_done_now = !(upd_snp_pend || upd_ack_pend || upd_wrdata_pend || upd_rd_issued || upd_final_pend || upd_stash_go ||
                     upd_fill_pend || upd_comp_deferred || upd_compdata || upd_retry_pend || upd_wildcard);
  endtask

  // ------------------------------------------------------------------
  // S5: decisions and final writes
  task automatic stage5();
    clear_s5_outputs();
    if (!p5.valid) return;
    case (p5.typ)
      `GHA_OP_RETRY: begin
        if (s5_a_wildcard_done != m_wild_done[p5.trk])
          fail($sformatf("wildcard done of %0d not shown at S5", p5.trk));
        if (s5_a_rd_issued != m_rd_issued[p5.trk])
          fail($sformatf("read issued of %0d not shown at S5", p5.trk));
        m_retry_wait[p5.trk] = 1'b0;
        decide(p5.trk, F_NONE);
      end
      `GHA_OP_NEW, `GHA_OP_WAKE: begin
        if (!m_recall[p5.trk] && (s5_a_opcode != m_opcode[p5.trk][`GHA_REQ_OP_W-1:0] || s5_a_src != m_src[p5.trk][REQ_W-1:0] ||
            s5_a_txn_id != m_txn[p5.trk][`GHA_TXN_W-1:0]))
          fail($sformatf("S5 read port of tracker %0d does not hold its request", p5.trk));
        if (s5_a_kind_recall != m_recall[p5.trk])
          fail($sformatf("S5 kind of tracker %0d wrong", p5.trk));
        if (s5_a_rd_issued != m_rd_issued[p5.trk])
          fail($sformatf("read issued of %0d not shown at S5", p5.trk));
        if (s5_a_stash_live) fail($sformatf("tracker %0d shows a live stash before its decision", p5.trk));
        decide(p5.trk, F_NONE);
      end
      `GHA_OP_HANDOFF, `GHA_OP_FINAL: begin
        if (s5_a_stash_live != m_stash[p5.trk] || (m_stash[p5.trk] &&
            (s5_a_stash_pulled != m_st_pulled[p5.trk] || s5_a_stash_grant_e != m_st_grant_e[p5.trk])))
          fail($sformatf("S5 stash state of %0d wrong", p5.trk));
        if (m_stash[p5.trk]) begin
          if (!stash_final_ok(p5.trk)) fail($sformatf("stash FINAL of %0d at S5 before T, memory or the entry", p5.trk));
          if (p5.typ != `GHA_OP_FINAL) fail($sformatf("stash tracker %0d hands off", p5.trk));
          n_stash_final++;
          if (m_st_pulled[p5.trk] && m_st_ack_in[p5.trk] && m_st_ack_before_b[p5.trk]) n_stash_ack_before_b++;
        end
        head_done_valid = 1'b1;
        head_done_trk = p5.trk[TRK_W-1:0];
        m_final_pend[p5.trk] = 1'b0;
        m_hf_wait[p5.trk] = 1'b0;
        if (p5.typ == `GHA_OP_HANDOFF) begin
          if (s5_b_kind_recall != m_recall[p5.trk2]) fail($sformatf("S5 b kind of %0d wrong", p5.trk2));
          if (s5_b_rd_issued != m_rd_issued[p5.trk2])
            fail($sformatf("read issued of successor %0d not shown at S5", p5.trk2));
          if (!m_recall[p5.trk2] && (s5_b_opcode != m_opcode[p5.trk2][`GHA_REQ_OP_W-1:0] ||
                                     s5_b_txn_id != m_txn[p5.trk2][`GHA_TXN_W-1:0]))
            fail($sformatf("S5 b port of successor %0d does not hold its request", p5.trk2));
          decide(p5.trk2, F_NONE);
        end
      end
      `GHA_OP_FILL: begin
        fill_done_valid = 1'b1;
        fill_miss_trk = p5.trk[TRK_W-1:0];
        fill_recall_trk = p5.trk2[TRK_W-1:0];
        m_fill_pend[p5.trk] = 1'b0;
        m_fill_pend[p5.trk2] = 1'b0;
      end
      default: fail("unknown op at S5");
    endcase
  endtask

  // ------------------------------------------------------------------
  // completions from the other units, one a port a cycle
  function automatic int due(ref longint t_arr[N_TRK]);
    for (int i = 0; i < N_TRK; i++) begin
      if (t_arr[i] != 0 && t_arr[i] <= cycle) return i;
    end
    return -1;
  endfunction

  int ack_this;
  int snp_this;
  int resp_this;
  int snp_done_next;
  // SnpResps still to come in a tracker's snoop round
  int m_snp_left[N_TRK];

  task automatic model_hf_request(int t);
    m_hf_wait[t] = 1'b1;
    hf_q.push_back(t);
    hf_due_cycle[t] = cycle;
  endtask

  task automatic drive_events();
    int t;
    bit port_busy;
    snp_done_valid = 1'b0;
    snp_done_trk = '0;
    snp_done_from_buf = 1'b0;
    snp_done_pass_dirty = 1'b0;
    snp_done_with_data = 1'b0;
    ack_valid = 1'b0;
    ack_trk = '0;
    ack_src = '0;
    wrdata_done_valid = 1'b0;
    wrdata_done_trk = '0;
    snpdata_done_valid = 1'b0;
    snpdata_done_trk = '0;
    dat_poison = 1'b0;
    rd_done_valid = 1'b0;
    rd_done_trk = '0;
    rd_done_err = 1'b0;
    wr_done_valid = 1'b0;
    wr_done_trk = '0;
    wr_done_err = 1'b0;
    rsp_sent_valid = 1'b0;
    rsp_sent_trk = '0;
    dat_sent_valid = 1'b0;
    dat_sent_trk = '0;
    stash_rsp_valid = 1'b0;
    stash_rsp_trk = '0;
    stash_rsp_pull = 1'b0;
    stash_rsp_txn = '0;
    ack_this = -1;
    snp_this = -1;
    resp_this = -1;
    resp_valid = 1'b0;
    exec_done_valid = 1'b0;
    exec_done_trk = '0;
    exec_done_err = 1'b0;
    exec_done_dirty = 1'b0;
    exec_done_failed = 1'b0;

    // result of an atomic written; its line goes to memory unless it came from a failed read
    t = due(t_exec);
    if (t >= 0) begin
      t_exec[t] = 0;
      exec_done_valid = 1'b1;
      exec_done_trk = t[TRK_W-1:0];
      exec_done_dirty = m_with_data[t];
      exec_done_failed = m_rd_failed[t];
      // an error the data buffer finds by itself, such as a poisoned line, and a failed read
      // inherited along a run, unless owner data made the whole line
      if (chance(p_err) || (m_rd_failed[t] && !m_with_data[t])) begin
        exec_done_err = 1'b1;
        m_err[t] = `GHA_ERR_DATA;
      end
      m_exec_wait[t] = 1'b0;
      m_exec_done[t] = 1'b1;
      if (m_passed[t]) begin
        // the successor took the line
      end else if (m_with_data[t] || !m_rd_failed[t]) begin
        m_mw_need[t] = 1'b1;
      end else begin
        n_atomic_no_write++;
      end
    end

    // A snoop round is done in the cycle after its last SnpResp.
    if (snp_done_next >= 0) begin
      t = snp_done_next;
      snp_done_next = -1;
      snp_done_valid = 1'b1;
      snp_done_trk = t[TRK_W-1:0];
      snp_done_with_data = m_with_data[t];
      snp_done_from_buf = chance(20);
      snp_done_pass_dirty = chance(20);
      m_snp_pend[t] = 1'b0;
      snp_this = t;
    end

    // answers a round still waits for, as the snoop gather counts them
    if (snp_force_cycle == cycle) m_snp_left[ack_force_trk] = 1;
    for (int k = 0; k < N_TRK; k++) begin
      if (t_snp[k] != 0 && m_snp_left[k] == 0) m_snp_left[k] = sweep_mode ? 1 : rnd(1, 3);
      resp_one_left[k] = (m_snp_left[k] == 1);
    end

    // The response port takes one flit a cycle: a forced or stray CompAck
    // first, then a due SnpResp, then a due CompAck.
    port_busy = (ack_force_cycle == cycle) || (bad_ack_cycle == cycle);
    if (!port_busy) begin
      if (snp_force_cycle == cycle) t = ack_force_trk;
      else t = due(t_snp);
      if (t >= 0) begin
        port_busy = 1'b1;
        resp_valid = 1'b1;
        ack_trk = t[TRK_W-1:0];
        m_snp_left[t]--;
        if (m_snp_left[t] != 0) begin
          t_snp[t] = cycle + rnd(1, 4);
        end else begin
          t_snp[t] = 0;
          snp_done_next = t;
          resp_this = t;
          if (m_final_pend[t] && !m_ack_pend[t] && !m_stash[t]) model_hf_request(t);
        end
      end
    end

    if (ack_force_cycle == cycle) t = ack_force_trk;
    else if (!port_busy) t = due(t_ack);
    else t = -1;
    if (bad_ack_cycle == cycle) begin
      // a CompAck that no tracker waits for
      t = -1;
      ack_valid = 1'b1;
      ack_trk = bad_ack_trk[TRK_W-1:0];
      ack_src = bad_ack_src[REQ_W-1:0];
      err_src_q.push_back(bad_ack_src);
      err_expected++;
    end
    if (t >= 0) begin
      t_ack[t] = 0;
      ack_valid = 1'b1;
      ack_trk = t[TRK_W-1:0];
      ack_src = m_src[t][REQ_W-1:0];
      if (!m_ack_pend[t]) fail($sformatf("test drove CompAck to tracker %0d that waits for none", t));
      m_ack_pend[t] = 1'b0;
      ack_this = t;
      if (m_final_pend[t] && !m_snp_pend[t]) model_hf_request(t);
      else if (!m_final_pend[t] && successor(t) >= 0) model_hf_request(t);
    end

    // T's answer to the stash snoop, on a port of its own
    t = due(t_st_rsp);
    if (t >= 0) begin
      t_st_rsp[t] = 0;
      stash_rsp_valid = 1'b1;
      stash_rsp_trk = t[TRK_W-1:0];
      stash_rsp_pull = chance(65);
      stash_rsp_txn = $urandom;
      m_st_answered[t] = 1'b1;
      m_st_pulled[t] = stash_rsp_pull;
      m_st_txn[t] = stash_rsp_txn;
      if (stash_rsp_pull) begin
        n_stash_pull++;
        // T's CompAck sent before its CompData can have left
        if (chance(15)) t_st_early[t] = cycle + 1;
      end else begin
        n_stash_decline++;
      end
    end

    // CompAcks from T, when the response port is free: one too early, one from another
    // requester, and T's own after its CompData
    if (!ack_valid && !resp_valid) begin
      t = due(t_st_early);
      if (t >= 0) begin
        t_st_early[t] = 0;
        if (!m_st_dat_sent[t]) begin
          ack_valid = 1'b1;
          ack_trk = t[TRK_W-1:0];
          ack_src = m_st_tgt[t][REQ_W-1:0];
          err_src_q.push_back(m_st_tgt[t]);
          err_expected++;
          n_stash_early_ack++;
        end
      end
    end
    if (!ack_valid && !resp_valid) begin
      t = due(t_st_ack);
      if (t >= 0) begin
        ack_valid = 1'b1;
        ack_trk = t[TRK_W-1:0];
        if (chance(10)) begin
          int other = (m_st_tgt[t] + rnd(1, N_REQ - 1)) % N_REQ;
          ack_src = other[REQ_W-1:0];
          err_src_q.push_back(other);
          err_expected++;
          n_stash_wrong_ack++;
          t_st_ack[t] = cycle + rnd(1, 4);
        end else begin
          t_st_ack[t] = 0;
          ack_src = m_st_tgt[t][REQ_W-1:0];
          m_st_ack_in[t] = 1'b1;
          m_st_ack_before_b[t] = m_mw_need[t] || m_wr_pend[t];
          n_stash_ack++;
        end
      end
    end

    t = due(t_wrdata);
    if (t >= 0) begin
      t_wrdata[t] = 0;
      if (!expect_wrdata[t]) fail($sformatf("WrData for tracker %0d not expected by the DUT", t));
      wrdata_done_valid = 1'b1;
      wrdata_done_trk = t[TRK_W-1:0];
      m_wrdata_pend[t] = 1'b0;
    end

    t = due(t_snpdata);
    if (t >= 0) begin
      t_snpdata[t] = 0;
      if (!expect_snpdata[t]) fail($sformatf("snoop data for tracker %0d not expected by the DUT", t));
      snpdata_done_valid = 1'b1;
      snpdata_done_trk = t[TRK_W-1:0];
      m_snpdata_pend[t] = 1'b0;
    end

    // The poison flag is shared by both data completions, so we poison only
    // a cycle with one of them. Poisoned snoop data leaves no error behind.
    if (wrdata_done_valid != snpdata_done_valid && chance(p_err)) begin
      dat_poison = 1'b1;
      if (wrdata_done_valid) begin
        m_err[wrdata_done_trk] = `GHA_ERR_DATA;
        err_trks.push_back(wrdata_done_trk);
      end else begin
        n_poison_snp++;
      end
    end

    t = due(t_rd);
    if (t >= 0) begin
      t_rd[t] = 0;
      rd_done_valid = 1'b1;
      rd_done_trk = t[TRK_W-1:0];
      m_rd_pend[t] = 1'b0;
      if (chance(p_err)) begin
        rd_done_err = 1'b1;
        // the read of a stash leaves the requester's err alone, and an atomic's err comes from
        // the data buffer's execute report
        if (m_stash[t]) n_stash_rd_err++;
        else if (!m_atomic[t]) m_err[t] = `GHA_ERR_DATA;
        m_rd_failed[t] = 1'b1;
        err_trks.push_back(t);
      end
    end

    t = due(t_wr);
    if (t >= 0) begin
      t_wr[t] = 0;
      if (!m_recall[t] && m_req[t] == written_req) written_b_cycle = cycle;
      wr_done_valid = 1'b1;
      wr_done_trk = t[TRK_W-1:0];
      m_wr_pend[t] = 1'b0;
      if (chance(p_err)) begin
        wr_done_err = 1'b1;
        if (!m_atomic[t]) m_err[t] = `GHA_ERR_DATA;
        err_trks.push_back(t);
      end
    end

    t = due(t_rsp);
    if (t < 0) t = due(t_rsp2);
    if (t >= 0) begin
      if (t_rsp[t] != 0 && t_rsp[t] <= cycle) t_rsp[t] = 0;
      else t_rsp2[t] = 0;
      rsp_sent_valid = 1'b1;
      rsp_sent_trk = t[TRK_W-1:0];
      m_rsp_owed[t]--;
      // the requester answers what it received
      if (m_flow[t] == F_FWD && m_ack_pend[t] && !m_ack_manual[t]) t_ack[t] = cycle + rnd(2, max_delay);
      if (m_wrdata_pend[t] && t_wrdata[t] == 0) t_wrdata[t] = cycle + rnd(2, max_delay);
    end

    t = due(t_dat);
    if (t >= 0) begin
      t_dat[t] = 0;
      dat_sent_valid = 1'b1;
      dat_sent_trk = t[TRK_W-1:0];
      m_dat_owed[t]--;
      if (m_ack_pend[t] && !m_ack_manual[t]) t_ack[t] = cycle + rnd(2, max_delay);
    end else begin
      t = due(t_st_dat);
      if (t >= 0) begin
        t_st_dat[t] = 0;
        dat_sent_valid = 1'b1;
        dat_sent_trk = t[TRK_W-1:0];
        m_st_dat_out[t] = 1'b0;
        m_st_dat_sent[t] = 1'b1;
        t_st_ack[t] = cycle + rnd(2, max_delay);
        n_stash_dat++;
      end
    end
  endtask

  // data errors against the decision of the same cycle
  task automatic count_errors();
    foreach (err_trks[i]) begin
      if (!upd_valid) n_err_alone++;
      else if (upd_trk == err_trks[i][TRK_W-1:0]) n_err_upd_same++;
      else n_err_upd_other++;
    end
    err_trks.delete();
  endtask

  // ------------------------------------------------------------------
  // jobs leaving the tracker
  task automatic observe_jobs();
    int t;
    if (exec_valid && m_cmd_cycle[exec_trk] == 0) m_cmd_cycle[exec_trk] = cycle;
    if (exec_valid && exec_ready) begin
      t = exec_trk;
      if (!m_busy[t] || !m_exec_wait[t] || m_exec_sent[t])
        fail($sformatf("execute command for tracker %0d not expected", t));
      else begin
        int p;
        int nxt;
        if (m_wrdata_pend[t] || m_rd_pend[t] || m_snp_pend[t] || m_snpdata_pend[t] || m_final_pend[t])
          fail($sformatf("atomic %0d executes before its operand, read, snoop answers and final write", t));
        p = chain_pos(t);
        nxt = (p >= 0 && p + 1 < chain_q[m_lid[t]].size()) ? chain_q[m_lid[t]][p+1] : -1;
        if (exec_pass) begin
          if (nxt < 0 || exec_pass_trk != nxt[TRK_W-1:0] || !m_atomic[nxt] || m_recall[nxt] || m_started[nxt]) begin
            fail($sformatf("atomic %0d passes its line to %0d, its successor is %0d", t, exec_pass_trk, nxt));
          end else begin
            m_released[t] = 1'b1;
            m_passed[t] = 1'b1;
            model_start(nxt, "pass");
            m_decided[nxt] = 1'b1;
            m_flow[nxt] = F_ATOMIC;
            m_exec_wait[nxt] = 1'b1;
            m_state[nxt] = `GHA_ST_I;
            m_ack_cnt[nxt] = 0;
            if (m_opcode[nxt] == `GHA_REQ_ATOMIC_STORE) m_comp_def[nxt] = 1'b1;
            else m_compdata[nxt] = 1'b1;
            m_with_data[nxt] = m_with_data[t];
            m_rd_failed[nxt] = m_rd_failed[t];
            m_pred_open[nxt] = 1'b1;
            m_pred[nxt] = t;
            n_atomic_pass++;
          end
        end else if (nxt >= 0 && m_atomic[nxt] && !m_recall[nxt] && !m_started[nxt]) begin
          // a successor appended after the head chose to write memory waits for its B
          if (m_append_cycle[nxt] < m_cmd_cycle[t] - 2)
            fail($sformatf("atomic %0d writes memory although its successor %0d is an atomic", t, nxt));
          else n_atomic_no_pass_late++;
        end
        if (exec_opcode != m_opcode[t][`GHA_REQ_OP_W-1:0] || exec_atomic_op != req_atop[m_req[t]][`GHA_ATOP_W-1:0] ||
            exec_size != req_size[m_req[t]][`GHA_ATSIZE_W-1:0] ||
            exec_offset != req_offset[m_req[t]][`GHA_OFFSET_W-1:0])
          fail($sformatf("execute command of %0d carries the wrong fields", t));
        m_exec_sent[t] = 1'b1;
        n_atomic_exec++;
        t_exec[t] = cycle + rnd(3, 8);
      end
    end
    if (mw_valid && mw_ready) begin
      t = mw_trk;
      if (!m_busy[t] || !m_mw_need[t]) fail($sformatf("memory write for tracker %0d not expected", t));
      else begin
        if (m_wrdata_pend[t] || m_snpdata_pend[t]) fail($sformatf("memory write for %0d before its data", t));
        if ((m_flow[t] == F_PTL) && m_snp_pend[t]) fail($sformatf("partial write for %0d before the snoops", t));
        if (m_stash[t] && m_rd_pend[t]) fail($sformatf("partial stash write for %0d before its last R beat", t));
        if (m_stash[t] && m_flow[t] == F_PTL) n_stash_ptl_held++;
        if (mw_masked != m_mw_masked[t]) fail($sformatf("memory write mask of %0d wrong", t));
        if (mw_line != line_of[m_lid[t]]) fail($sformatf("memory write line of %0d wrong", t));
        if (m_atomic[t]) begin
          n_atomic_write++;
          if (!m_exec_done[t]) fail($sformatf("memory write of atomic %0d before its result", t));
        end
        m_mw_need[t] = 1'b0;
        m_wr_pend[t] = 1'b1;
        if (!m_recall[t] && m_req[t] == written_req) t_wr[t] = cycle + 300;
        else if (m_stash[t] && chance(30)) begin
          t_wr[t] = cycle + rnd(60, 200);
          n_stash_late_b++;
        end else t_wr[t] = cycle + rnd(2, max_delay);
      end
    end
    if (egr2_valid && egr2_ready && egr2_stash) begin
      t = egr2_trk;
      if (!m_busy[t] || !stash_dat_ok(t) || m_st_dat_out[t] || m_st_dat_sent[t])
        fail($sformatf("CompData to the stash target of %0d not due", t));
      if (egr2_kind != `GHA_EGR_COMP_DATA || egr2_tgt != m_st_tgt[t][REQ_W-1:0] ||
          egr2_txn_id != m_st_txn[t][`GHA_TXN_W-1:0] || egr2_ack_cnt != 0 || egr2_single ||
          egr2_err != (once_failed(t) ? `GHA_ERR_DATA : `GHA_ERR_OK) ||
          egr2_state != (m_st_grant_e[t] ? `GHA_ST_E : `GHA_ST_S))
        fail($sformatf("CompData to the stash target of %0d carries the wrong fields", t));
      m_st_dat_out[t] = 1'b1;
      t_st_dat[t] = cycle + rnd(1, max_delay);
    end else if (egr2_valid && egr2_ready) begin
      t = egr2_trk;
      if (egr2_kind == `GHA_EGR_DBID) begin
        if (!m_dbid_owed[t]) fail($sformatf("DBIDResp for tracker %0d not owed", t));
        m_dbid_owed[t] = 1'b0;
        m_rsp_owed[t]++;
        t_rsp2[t] = cycle + rnd(1, max_delay);
      end else if (m_atomic[t]) begin
        if (!m_exec_done[t]) fail($sformatf("completion of atomic %0d before its result", t));
        if (m_wrdata_pend[t] || m_snp_pend[t] || m_snpdata_pend[t])
          fail($sformatf("completion of atomic %0d before its operand and snoop answers", t));
        if (m_opcode[t] == `GHA_REQ_ATOMIC_STORE) begin
          if (egr2_kind != `GHA_EGR_COMP || !m_comp_def[t]) fail($sformatf("AtomicStore %0d without its Comp", t));
          m_comp_def[t] = 1'b0;
          m_rsp_owed[t]++;
          t_rsp2[t] = cycle + rnd(1, max_delay);
        end else begin
          if (egr2_kind != `GHA_EGR_COMP_DATA || !m_compdata[t])
            fail($sformatf("atomic %0d without its CompData", t));
          if (!egr2_single || egr2_beat != req_offset[m_req[t]][`GHA_OFFSET_W-1])
            fail($sformatf("CompData of atomic %0d is not the single beat of its operand", t));
          if (egr2_state != `GHA_ST_I || egr2_ack_cnt != 0) fail($sformatf("CompData fields of %0d wrong", t));
          n_atomic_single++;
          m_compdata[t] = 1'b0;
          m_dat_owed[t]++;
          t_dat[t] = cycle + rnd(1, max_delay);
        end
      end else if (egr2_kind == `GHA_EGR_COMP_DATA) begin
        if (egr2_single) fail($sformatf("CompData of %0d marked single", t));
        if (!m_compdata[t]) fail($sformatf("CompData for tracker %0d not owed", t));
        if (m_rd_pend[t] || m_fill_pend[t]) fail($sformatf("CompData for %0d before its read or fill", t));
        if (egr2_state != m_state[t] || egr2_ack_cnt != m_ack_cnt[t])
          fail($sformatf("CompData fields of %0d wrong", t));
        m_compdata[t] = 1'b0;
        m_dat_owed[t]++;
        t_dat[t] = cycle + rnd(1, max_delay);
      end else begin
        if (!m_comp_def[t]) fail($sformatf("deferred Comp for tracker %0d not owed", t));
        if (m_snp_pend[t] || m_wr_pend[t] || m_mw_need[t] || m_wrdata_pend[t])
          fail($sformatf("deferred Comp for %0d before B and the last snoop answer", t));
        m_comp_def[t] = 1'b0;
        m_rsp_owed[t]++;
        t_rsp2[t] = cycle + rnd(1, max_delay);
      end
      if (egr2_tgt != m_src[t][REQ_W-1:0] || egr2_txn_id != m_txn[t][`GHA_TXN_W-1:0])
        fail($sformatf("deferred message of %0d carries the wrong requester", t));
      if (egr2_err != m_err[t][`GHA_ERR_W-1:0])
        fail($sformatf("deferred message (kind %0d) of %0d has err %0d, expected %0d", egr2_kind, t, egr2_err,
                       m_err[t]));
      else if (m_err[t] != `GHA_ERR_OK) n_err_checked++;
    end
    if (retry_valid) begin
      t = retry_trk;
      if (!m_busy[t]) fail($sformatf("retry for idle tracker %0d", t));
      else if (m_retry_due[t]) m_retry_due[t] = 1'b0;
      else if (m_wild[t] && !m_wild_done[t]) begin
        if (m_snp_pend[t] || m_snpdata_pend[t] || m_mw_need[t] || m_wr_pend[t])
          fail($sformatf("wildcard retry for %0d before its broadcast finished", t));
        // the retry is decided afresh, and its own snoop round has no data from the broadcast
        m_wild_done[t] = 1'b1;
        m_with_data[t] = 1'b0;
        m_err[t] = `GHA_ERR_OK;
      end else fail($sformatf("retry for %0d not expected", t));
      m_retry_wait[t] = 1'b1;
      retry_q.push_back(t);
    end
    if (rc_done_valid) begin
      t = rc_done_recall_trk;
      if (!m_recall[t] || !m_rc_done_due[t]) fail($sformatf("recall done for %0d not expected", t));
      if (m_snp_pend[t] || m_snpdata_pend[t] || m_mw_need[t] || m_wr_pend[t])
        fail($sformatf("recall done for %0d before its snoops and write", t));
      if (rc_done_miss_trk != m_miss[t]) fail($sformatf("recall done of %0d names the wrong miss", t));
      m_rc_done_due[t] = 1'b0;
      fill_q.push_back(t);
    end
    if (err_valid) begin
      if (err_expected == 0) fail("unexpected CompAck reported");
      else begin
        int src = err_src_q.pop_front();
        err_expected--;
        err_seen++;
        if (err_class != `GHA_ERRC_UNEXPECTED_RSP) fail("unexpected CompAck logged with the wrong class");
        if (err_src != src[REQ_W-1:0])
          fail($sformatf("unexpected CompAck logged with source %0d, sent by %0d", err_src, src));
      end
    end
  endtask

  // frees, seen on the registered slot clear
  task automatic observe_free(output bit woke);
    int t;
    int s;
    woke = 1'b0;
    if (!slot_clear_valid) return;
    t = slot_clear_trk;
    if (!m_busy[t]) begin
      fail($sformatf("tracker %0d freed while not allocated", t));
      return;
    end
    if (!model_ready(t)) fail($sformatf("tracker %0d freed before it was done", t));
    if (m_pred_open[t]) fail($sformatf("tracker %0d took a passed line and is freed before %0d", t, m_pred[t]));
    for (int k = 0; k < N_TRK; k++) if (m_pred_open[k] && m_pred[k] == t) m_pred_open[k] = 1'b0;
    s = successor(t);
    if (s >= 0 && !m_released[t]) begin
      wake_q.push_back(s);
      woke = 1'b1;
    end
    chain_q[m_lid[t]].delete(chain_pos(t));
    m_busy[t] = 1'b0;
    m_free_cycle[t] = cycle;
    if (!m_recall[t]) begin
      req_done[m_req[t]] = 1;
      reqs_finished++;
    end
  endtask

  // every done tracker must be freed in bounded time
  task automatic check_liveness();
    for (int t = 0; t < N_TRK; t++) begin
      // Every cycle counts, answers on the response port or not.
      if (stash_final_ok(t) && !m_st_fin_raised[t]) begin
        if (m_st_fin_ok_cycle[t] == 0) m_st_fin_ok_cycle[t] = cycle;
        m_st_fin_wait[t]++;
        if (m_st_fin_wait[t] > 16) begin
          fail($sformatf("stash FINAL of %0d due for %0d cycles, not queued", t, m_st_fin_wait[t]));
          m_st_fin_wait[t] = 0;
        end
      end else begin
        if (m_st_fin_ok_cycle[t] != 0 && cycle - m_st_fin_ok_cycle[t] > n_stash_fin_wait_max)
          n_stash_fin_wait_max = cycle - m_st_fin_ok_cycle[t];
        m_st_fin_ok_cycle[t] = 0;
        m_st_fin_wait[t] = 0;
      end
      if (m_busy[t] && m_stash[t] && cycle >= m_st_go_cycle[t] + 2 && !req_live[m_st_tgt[t]])
        fail($sformatf("live stash of %0d does not name its target %0d in req_live", t, m_st_tgt[t]));
    end
    for (int t = 0; t < N_TRK; t++) begin
      if (model_ready(t) && !m_pred_open[t]) begin
        if (m_ready_cycle[t] == 0) m_ready_cycle[t] = cycle;
        else if (cycle - m_ready_cycle[t] > FREE_LIMIT) begin
          fail($sformatf("tracker %0d done but not freed", t));
          $display("  dut: ready %b pass_wait %b closing %b busy %b handed %b flow %0d passed %0d pred_open %0d pred %0d decided %b", dut.ready[t], dut.pass_wait[t], dut.closing[t], dut.busy[t], dut.u_chain.handed_off[t], m_flow[t], m_passed[t], m_pred_open[t], m_pred[t], dut.decided[t]);
          m_ready_cycle[t] = cycle;
        end
      end else begin
        m_ready_cycle[t] = 0;
      end
    end
  endtask

  // ------------------------------------------------------------------
  // S1 issue with the set interlock
  function automatic bit set_held(int set);
    if (p2.valid && set_of[p2.lid] == set) return 1'b1;
    if (p3.valid && set_of[p3.lid] == set) return 1'b1;
    if (p4.valid && set_of[p4.lid] == set) return 1'b1;
    if (p5.valid && set_of[p5.lid] == set) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int lid_of_line(logic [LINE_W-1:0] line);
    for (int l = 0; l < N_LINES; l++) begin
      if (line_of[l] == line) return l;
    end
    return -1;
  endfunction

  task automatic stage1();
    bit blocked;
    int pick;
    int port_this;
    int t;
    s1_op = '{default: 0};
    hf_grant = 1'b0;
    wake_grant = 1'b0;
    blocked = !sweep_mode && chance(p_block);

    // the op source must show the oldest due handoff or finalize
    if (hf_valid) begin
      if (hf_q.size() == 0) fail($sformatf("hf op for %0d not due", hf_trk));
      else if (hf_trk != hf_q[0]) fail($sformatf("hf op for %0d, expected %0d", hf_trk, hf_q[0]));
      if (hf_line != line_of[m_lid[hf_trk]]) fail("hf line wrong");
    end else if (hf_q.size() != 0 && hf_due_cycle[hf_q[0]] < cycle) begin
      fail($sformatf("hf op for %0d due but not shown", hf_q[0]));
    end

    // the queued op is checked at issue, an op raised by an answer now by the tracker itself
    port_this = (ack_this >= 0) ? ack_this : resp_this;
    if (hf_queue_valid && (hf_now || !hf_valid || hf_queue_set != hf_set))
      fail("queued hf op not shown as the op source");
    if (hf_now) begin
      if (!hf_valid || hf_queue_valid || port_this < 0 || hf_trk != port_this)
        fail($sformatf("hf op for %0d offered as raised by its answer, but none is due", hf_trk));
      else if (set_held(hf_set) || !issue_bank_ok[hf_set[1:0]])
        fail($sformatf("answer op of %0d offered while its set or bank is busy", hf_trk));
    end
    if (wake_valid) begin
      if (wake_q.size() == 0) fail($sformatf("wake for %0d not due", wake_trk));
      else if (wake_trk != wake_q[0]) fail($sformatf("wake for %0d, expected %0d", wake_trk, wake_q[0]));
      if (wake_line != line_of[m_lid[wake_trk]]) fail("wake line wrong");
    end

    // handoff timing: due now with nothing ahead of it, so it shows at once
    if (port_this >= 0 && (hf_q.size() == 1 || (spill_swap && hf_q.size() == 2)) && hf_q[0] == port_this) begin
      handoff_checked++;
      if (resp_this >= 0) handoff_by_snp++;
      if (hf_valid && hf_trk == port_this) begin
        bit issue_free = !set_held(hf_set) && issue_bank_ok[hf_set[1:0]];
        handoff_same_cycle++;
        if (issue_free) handoff_issuable++;
        if (hf_now != issue_free)
          fail($sformatf("answer op of %0d ready %0d with its set and bank free %0d", port_this, hf_now,
                         issue_free));
      end else begin
        fail($sformatf("handoff of %0d not requested in its answer's cycle", port_this));
        $display("  model: flow %0d final %0d snp %0d succ %0d pos %0d/%0d wild %0d/%0d", m_flow[port_this],
                 m_final_pend[port_this], m_snp_pend[port_this], successor(port_this), chain_pos(port_this),
                 chain_q[m_lid[port_this]].size(), m_wild[port_this], m_wild_done[port_this]);
        $display("  dut: ack %0d final %0d snp %0d hfw %0d next %0d busy %0d", dut.ack_pend[port_this],
                 dut.final_pend[port_this], dut.snp_pend[port_this], dut.hf_wait[port_this],
                 dut.u_chain.has_next[port_this], dut.busy[port_this]);
      end
    end

    if (blocked) return;

    // Race case: the same-line request issues right behind the miss, past the
    // set interlock, so that its S3 append meets the miss's S5 recall link.
    if (race_late_req >= 0 && p3.valid && p3.typ == `GHA_OP_NEW && p3.req == race_miss_req) begin
      for (int i = 0; i < arrivals.size(); i++) begin
        if (arrivals[i].req == race_late_req) begin
          s1_op.valid = 1'b1;
          s1_op.typ = `GHA_OP_NEW;
          s1_op.lid = arrivals[i].lid;
          s1_op.src = arrivals[i].src;
          s1_op.opcode = arrivals[i].opcode;
          s1_op.txn = arrivals[i].txn;
          s1_op.req = arrivals[i].req;
          arrivals.delete(i);
          reqs_issued++;
          race_late_req = -1;
          return;
        end
      end
    end

    if (hf_valid && !set_held(hf_set) && issue_bank_ok[hf_set[1:0]]) begin
      t = hf_trk;
      if (!hf_queue_valid && !hf_now) fail($sformatf("hf op for %0d free to issue but not offered", t));
      hf_grant = 1'b1;
      s1_op.valid = 1'b1;
      s1_op.typ = hf_type;
      s1_op.trk = t;
      s1_op.trk2 = hf_trk2;
      s1_op.lid = m_lid[t];
      hf_q.pop_front();
      begin
        int s = successor(t);
        if (m_ack_flow[t] && s >= 0) begin
          // a successor starts only after every answer of its head is in
          if (m_wrdata_pend[t] || m_snpdata_pend[t] || m_mw_need[t] || m_wr_pend[t] || m_rd_pend[t])
            fail($sformatf("head %0d hands off while it still waits for data, a memory write or its B", t));
          if (hf_type != `GHA_OP_HANDOFF || hf_trk2 != s)
            fail($sformatf("head %0d with successor %0d not handed off (type %0d trk2 %0d)", t, s, hf_type,
                           hf_trk2));
          else begin
            m_released[t] = 1'b1;
            n_handoff++;
            if (m_recall[s]) n_handoff_recall++;
            model_start(s, "handoff");
          end
        end else if (hf_type == `GHA_OP_FINAL) begin
          n_final++;
        end else begin
          fail($sformatf("head %0d should finalize, type %0d", t, hf_type));
        end
      end
      return;
    end
    if (wake_valid && !set_held(wake_set)) begin
      t = wake_trk;
      wake_grant = 1'b1;
      s1_op.valid = 1'b1;
      s1_op.typ = `GHA_OP_WAKE;
      s1_op.trk = t;
      s1_op.lid = m_lid[t];
      wake_q.pop_front();
      n_wake++;
      model_start(t, "wake");
      return;
    end
    if (fill_q.size() == 0 && retry_q.size() != 0 && !set_held(set_of[m_lid[retry_q[0]]])) begin
      t = retry_q.pop_front();
      s1_op.valid = 1'b1;
      s1_op.typ = `GHA_OP_RETRY;
      s1_op.trk = t;
      s1_op.lid = m_lid[t];
      return;
    end
    if (fill_q.size() != 0 && !set_held(set_of[m_lid[m_miss[fill_q[0]]]])) begin
      t = fill_q.pop_front();
      s1_op.valid = 1'b1;
      s1_op.typ = `GHA_OP_FILL;
      s1_op.trk = m_miss[t];
      s1_op.trk2 = t;
      s1_op.lid = m_lid[m_miss[t]];
      return;
    end

    // oldest request whose line has no older request waiting
    pick = -1;
    for (int i = 0; i < arrivals.size() && i < 16; i++) begin
      bit older_same = 1'b0;
      if (arrivals[i].due > cycle) break;
      for (int j = 0; j < i; j++) begin
        if (arrivals[j].lid == arrivals[i].lid) older_same = 1'b1;
      end
      if (!older_same && trk_can_alloc[arrivals[i].src] && !set_held(set_of[arrivals[i].lid])) begin
        pick = i;
        break;
      end
    end
    if (pick >= 0) begin
      s1_op.valid = 1'b1;
      s1_op.typ = `GHA_OP_NEW;
      s1_op.lid = arrivals[pick].lid;
      s1_op.src = arrivals[pick].src;
      s1_op.opcode = arrivals[pick].opcode;
      s1_op.txn = arrivals[pick].txn;
      s1_op.req = arrivals[pick].req;
      arrivals.delete(pick);
      reqs_issued++;
    end
  endtask

  // ------------------------------------------------------------------
  // S2: allocation checks
  int shared_stable_free;

  task automatic stage2_drive();
    s2_valid = p2.valid;
    s2_type = p2.typ[`GHA_OP_TYPE_W-1:0];
    s2_trk = p2.trk[TRK_W-1:0];
    s2_trk2 = p2.trk2[TRK_W-1:0];
    s2_line = line_of[p2.lid];
    s2_set = set_of[p2.lid];
    s2_opcode = p2.opcode[`GHA_REQ_OP_W-1:0];
    s2_src = p2.src[REQ_W-1:0];
    s2_txn_id = p2.txn[`GHA_TXN_W-1:0];
    s2_qos = 2'd0;
    s2_stash = p2.valid && (p2.typ == `GHA_OP_NEW) && req_stash_tgt.exists(p2.req);
    s2_stash_tgt = s2_stash ? req_stash_tgt[p2.req][`GHA_NODE_W-1:0] : '0;
    s2_atomic_op = req_atop.exists(p2.req) ? req_atop[p2.req][`GHA_ATOP_W-1:0] : '0;
    s2_atomic_size = req_size.exists(p2.req) ? req_size[p2.req][`GHA_ATSIZE_W-1:0] : '0;
    s2_atomic_offset = req_offset.exists(p2.req) ? req_offset[p2.req][`GHA_OFFSET_W-1:0] : '0;
    pipe_set_valid = {p5.valid, p4.valid, p3.valid, p2.valid};
    s4_valid = p4.valid;
    s4_type = p4.typ[`GHA_OP_TYPE_W-1:0];
    s4_trk = p4.trk[TRK_W-1:0];
    s4_trk2 = p4.trk2[TRK_W-1:0];
    s4_set = set_of[p4.lid];
  endtask

  task automatic stage2_alloc();
    int a;
    if (!(p2.valid && p2.typ == `GHA_OP_NEW)) return;
    a = s2_alloc_trk;
    if (m_busy[a]) fail($sformatf("request got tracker %0d, which is busy", a));
    if (!(a >= SH_BASE || a == p2.src)) fail($sformatf("request of %0d got tracker %0d outside its pools", p2.src, a));
    if (a < SH_BASE) begin
      // a shared entry free for two cycles must have been taken first
      int idle = 0;
      int recall_busy = 1;
      n_reserved++;
      // The request's pick was registered last cycle and leaves out the recall pick of that
      // cycle, which was made a cycle earlier still. A shared recall pick can therefore hide one
      // entry while a recall entry freed in the last two cycles is already free here.
      for (int k = RC_BASE; k < RC_BASE + 4; k++) if (!m_busy[k] && m_free_cycle[k] < cycle - 2) recall_busy = 0;
      for (int k = SH_BASE; k < N_TRK; k++) if (!m_busy[k] && m_free_cycle[k] < cycle - 1) idle++;
      if (idle > recall_busy) fail($sformatf("request took reserved %0d with %0d shared entries idle", a, idle));
    end
    m_busy[a] = 1'b1;
    m_lid[a] = p2.lid;
    m_src[a] = p2.src;
    m_opcode[a] = p2.opcode;
    m_txn[a] = p2.txn;
    m_req[a] = p2.req;
    m_recall[a] = 1'b0;
    m_started[a] = 1'b0;
    m_released[a] = 1'b0;
    m_decided[a] = 1'b0;
    m_flow[a] = F_NONE;
    m_way_valid[a] = 1'b0;
    m_ack_flow[a] = 1'b0;
    m_with_data[a] = 1'b0;
    m_mw_masked[a] = 1'b0;
    m_ack_manual[a] = 1'b0;
    m_wild[a] = 1'b0;
    m_wild_done[a] = 1'b0;
    m_rd_issued[a] = 1'b0;
    m_err[a] = `GHA_ERR_OK;
    m_atomic[a] = atomic_opcode(p2.opcode);
    m_dbid_given[a] = 1'b0;
    m_dbid_owed[a] = 1'b0;
    m_exec_wait[a] = 1'b0;
    m_exec_sent[a] = 1'b0;
    m_exec_done[a] = 1'b0;
    m_rd_failed[a] = 1'b0;
    m_passed[a] = 1'b0;
    m_pred_open[a] = 1'b0;
    m_append_cycle[a] = 0;
    m_cmd_cycle[a] = 0;
    clear_stash(a);
    req_trk[p2.req] = a;
    p2.trk = a;
  endtask

  // S3: chain append against the model
  task automatic stage3_check();
    int l;
    int live;
    int holding;
    if (!p3.valid) return;
    if (p3.typ != `GHA_OP_NEW) begin
      if (s3_chained) fail("s3_chained for an op that is not compared");
      return;
    end
    l = p3.lid;
    live = 0;
    holding = 0;
    for (int i = 0; i < chain_q[l].size(); i++) begin
      int a = chain_q[l][i];
      if (a == p3.trk) continue;
      live++;
      if (!model_ready(a)) holding++;
    end
    if (holding > 0 && !s3_chained) fail($sformatf("op for tracker %0d not chained behind a live chain", p3.trk));
    if (live == 0 && s3_chained) fail($sformatf("op for tracker %0d chained on a line with no tracker", p3.trk));
    if (s3_chained) begin
      n_append++;
      if (holding == 0) n_append_closing++;
      if (m_atomic[p3.trk]) begin
        m_dbid_given[p3.trk] = 1'b1;
        m_dbid_owed[p3.trk] = 1'b1;
        m_wrdata_pend[p3.trk] = 1'b1;
        m_append_cycle[p3.trk] = cycle;
        n_atomic_dbid_append++;
      end
    end
    chain_q[l].push_back(p3.trk);
    if (!s3_chained) model_start(p3.trk, "new head");
    p3.chained = s3_chained;
  endtask

  // S4: a way held by a started head shows busy
  task automatic stage4_check();
    if (!p4.valid) return;
    for (int t = 0; t < N_TRK; t++) begin
      if (m_busy[t] && m_started[t] && !m_released[t] && m_way_valid[t] && set_of[m_lid[t]] == set_of[p4.lid] &&
          !(m_fill_pend[t] && !m_recall[t])) begin
        if (!s4_busy_ways[m_way[t]]) fail($sformatf("way %0d of tracker %0d not shown busy (op %0d type %0d lid %0d, mask %b)", m_way[t], t, p4.trk, p4.typ, p4.lid, s4_busy_ways));
      end
    end
  endtask

  // line and set reads for the back-invalidation queue heads: the miss of a
  // recall done now and a retry now, or a random decided request
  task automatic check_lookups();
    int f = rc_done_valid ? int'(rc_done_miss_trk) : rnd(0, N_TRK - 1);
    int r = retry_valid ? int'(retry_trk) : rnd(0, N_TRK - 1);
    fill_look_trk = f[TRK_W-1:0];
    retry_look_trk = r[TRK_W-1:0];
    #1;
    if (m_busy[f] && m_decided[f] && !m_recall[f] &&
        (fill_look_line != line_of[m_lid[f]] || fill_look_set != set_of[m_lid[f]]))
      fail($sformatf("line or set read for tracker %0d wrong", f));
    if (m_busy[r] && m_decided[r] && !m_recall[r] &&
        (retry_look_line != line_of[m_lid[r]] || retry_look_set != set_of[m_lid[r]]))
      fail($sformatf("line or set read for retry tracker %0d wrong", r));
  endtask

  // ------------------------------------------------------------------
  // cycle loop
  task automatic clear_stash(int t);
    m_stash[t] = 0;
    m_st_tgt[t] = 0;
    m_st_grant_e[t] = 0;
    m_st_answered[t] = 0;
    m_st_pulled[t] = 0;
    m_st_txn[t] = 0;
    m_st_dat_out[t] = 0;
    m_st_dat_sent[t] = 0;
    m_st_ack_in[t] = 0;
    m_st_fin_raised[t] = 0;
    m_st_ack_before_b[t] = 0;
    m_st_go_cycle[t] = 0;
    m_st_fin_ok_cycle[t] = 0;
    m_st_fin_wait[t] = 0;
    t_st_rsp[t] = 0;
    t_st_dat[t] = 0;
    t_st_ack[t] = 0;
    t_st_early[t] = 0;
  endtask

  task automatic reset_model();
    for (int t = 0; t < N_TRK; t++) begin
      clear_stash(t);
      m_busy[t] = 0;
      m_started[t] = 0;
      m_released[t] = 0;
      m_decided[t] = 0;
      m_recall[t] = 0;
      m_free_cycle[t] = -10;
      m_ready_cycle[t] = 0;
      m_way_valid[t] = 0;
      m_snp_pend[t] = 0;
      m_ack_pend[t] = 0;
      m_ack_flow[t] = 0;
      m_final_pend[t] = 0;
      m_hf_wait[t] = 0;
      m_wrdata_pend[t] = 0;
      m_rd_pend[t] = 0;
      m_rd_issued[t] = 0;
      m_with_data[t] = 0;
      m_snpdata_pend[t] = 0;
      m_mw_need[t] = 0;
      m_mw_masked[t] = 0;
      m_wr_pend[t] = 0;
      m_comp_def[t] = 0;
      m_compdata[t] = 0;
      m_fill_pend[t] = 0;
      m_rc_done_due[t] = 0;
      m_retry_due[t] = 0;
      m_retry_wait[t] = 0;
      m_wild[t] = 0;
      m_wild_done[t] = 0;
      m_rsp_owed[t] = 0;
      m_dat_owed[t] = 0;
      m_ack_manual[t] = 0;
      m_err[t] = `GHA_ERR_OK;
      m_atomic[t] = 0;
      m_dbid_given[t] = 0;
      m_dbid_owed[t] = 0;
      m_exec_wait[t] = 0;
      m_exec_sent[t] = 0;
      m_exec_done[t] = 0;
      m_rd_failed[t] = 0;
      m_passed[t] = 0;
      m_pred_open[t] = 0;
      m_cmd_cycle[t] = 0;
      t_exec[t] = 0;
      t_snp[t] = 0;
      t_ack[t] = 0;
      t_rd[t] = 0;
      t_wrdata[t] = 0;
      t_snpdata[t] = 0;
      t_wr[t] = 0;
      t_rsp[t] = 0;
      t_rsp2[t] = 0;
      t_dat[t] = 0;
    end
    for (int t = 0; t < N_TRK; t++) m_snp_left[t] = 0;
    snp_done_next = -1;
    for (int l = 0; l < N_LINES; l++) chain_q[l].delete();
    hf_q.delete();
    wake_q.delete();
    fill_q.delete();
    retry_q.delete();
    rc_wake_trk = -1;
    rc_wake_cycle = -1;
    for (int t = 0; t < N_TRK; t++) rc_held[t] = 1'b0;
    arrivals.delete();
    p2 = '{default: 0};
    p3 = '{default: 0};
    p4 = '{default: 0};
    p5 = '{default: 0};
    ack_force_cycle = -1;
    snp_force_cycle = -1;
    bad_ack_cycle = -1;
  endtask

  // bank slots for ops raised by an answer
  always @(negedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 4; b++) issue_bank_ok[b] = sweep_mode || (($urandom % 100) >= p_bank);
    end
  end

  // The wake queue takes one push a cycle: a free's wake, else the lowest
  // held recall wake, else the recall wake due now, which is held otherwise.
  task automatic recall_wakes(bit free_woke);
    int low = -1;
    for (int k = 0; k < N_TRK; k++) begin
      if (rc_held[k]) begin
        low = k;
        break;
      end
    end
    if (!free_woke && low >= 0) begin
      wake_q.push_back(low);
      rc_held[low] = 1'b0;
    end
    if (rc_wake_cycle == cycle) begin
      if (!free_woke && low < 0) begin
        wake_q.push_back(rc_wake_trk);
      end else begin
        rc_held[rc_wake_trk] = 1'b1;
        n_rc_held++;
      end
    end
  endtask

  // The tracker raises a stash's FINAL from its registers. It is queued at once with the port
  // idle, or in the next cycle ahead of that cycle's answer op. When the head is empty, the
  // answer op is offered alone first and the stash op takes the head if the op is not granted.
  // The model takes the queue place from the DUT and checks that the op was due.
  bit spill_swap;
  int spill_answer;
  int n_stash_spill;
  int n_stash_spill_answer;

  task automatic observe_stash_final();
    int t;
    bit answer_raised;
    spill_swap = 1'b0;
    if (!dut.u_chain.stash_push && !dut.u_chain.stash_spill) return;
    t = dut.u_chain.stash_spill ? int'(dut.u_chain.stash_hold_trk_reg) : int'(dut.u_chain.stash_in_trk);
    if (!stash_final_ok(t) || m_hf_wait[t] || m_st_fin_raised[t]) begin
      fail($sformatf("stash FINAL of %0d raised before it was due", t));
      return;
    end
    m_st_fin_raised[t] = 1'b1;
    spill_answer = (ack_this >= 0) ? ack_this : resp_this;
    answer_raised = dut.u_chain.stash_spill && spill_answer >= 0 && hf_q.size() > 0 &&
        hf_q[hf_q.size()-1] == spill_answer && hf_due_cycle[spill_answer] == cycle;
    model_hf_request(t);
    if (dut.u_chain.stash_spill) n_stash_spill++;
    if (answer_raised) n_stash_spill_answer++;
    if (answer_raised) begin
      if (dut.u_chain.hf_head_valid_reg) begin
        hf_q[hf_q.size()-2] = t;
        hf_q[hf_q.size()-1] = spill_answer;
      end else begin
        spill_swap = 1'b1;
      end
    end
  endtask

  task automatic finish_spill();
    if (spill_swap && hf_q.size() == 2 && hf_q[0] == spill_answer) begin
      hf_q[0] = hf_q[1];
      hf_q[1] = spill_answer;
    end
    spill_swap = 1'b0;
  endtask

  task automatic one_cycle();
    bit free_woke;
    @(negedge clk);
    cycle++;
    if (reqs_finished != progress_finished || reqs_finished == reqs_issued) begin
      progress_finished = reqs_finished;
      progress_cycle = cycle;
    end else if (cycle - progress_cycle > STALL_LIMIT) begin
      fail($sformatf("watchdog: no request finished for %0d cycles, %0d of %0d finished", STALL_LIMIT,
                     reqs_finished, reqs_issued));
      $finish;
    end
    // pipeline advance
    p5 = p4;
    p4 = p3;
    if (p4.chained) p4.valid = 1'b0;
    p3 = p2;
    p2 = s1_op;

    observe_free(free_woke);
    if (rc_avail && m_busy[rc_trk]) fail($sformatf("recall tracker %0d offered while busy", rc_trk));
    recall_wakes(free_woke);
    stage2_drive();
    // port events see the chains as registered, before this cycle's S5 link
    drive_events();
    stage5();
    count_errors();
    mw_ready = chance(p_ready);
    egr2_ready = chance(p_ready);
    exec_ready = chance(p_ready);
    #1;
    stage2_alloc();
    if (dut.u_chain.append && |(dut.u_chain.rc_sel & dut.u_chain.tail_hit)) n_race++;
    if (rc_alloc && rc_chain) begin
      int f = first_live(m_lid[rc_trk]);
      if ((chain_pos(rc_trk) > 0) != dut.u_chain.rc_sel_any) begin
        $display("  [%0d] rc %0d lid %0d: model pos %0d, dut sel %b first_live %b", cycle, rc_trk, m_lid[rc_trk],
                 chain_pos(rc_trk), dut.u_chain.rc_sel, dut.u_chain.first_live);
        for (int i = 0; i < chain_q[m_lid[rc_trk]].size(); i++) begin
          int a = chain_q[m_lid[rc_trk]][i];
          $display("    member %0d started %0d released %0d ready %0d | linked %0d closing %0d hoff %0d pv %0d prev %0d pg %0d",
                   a, m_started[a], m_released[a], model_ready(a), dut.u_chain.linked[a], dut.closing[a],
                   dut.u_chain.handed_off[a], dut.u_chain.g_entry[0].prev_valid_reg, 0, 0);
        end
      end
    end
    observe_stash_final();
    stage3_check();
    stage4_check();
    check_lookups();
    observe_jobs();
    stage1();
    finish_spill();
    check_liveness();
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    clear_s5_outputs();
    stash_rsp_valid = 1'b0;
    s1_op = '{default: 0};
    hf_grant = 1'b0;
    wake_grant = 1'b0;
    mw_ready = 1'b0;
    egr2_ready = 1'b0;
    exec_ready = 1'b0;
    exec_done_valid = 1'b0;
    issue_bank_ok = 4'hf;
    snp_done_valid = 1'b0;
    ack_valid = 1'b0;
    resp_valid = 1'b0;
    resp_one_left = '0;
    wrdata_done_valid = 1'b0;
    snpdata_done_valid = 1'b0;
    rd_done_valid = 1'b0;
    wr_done_valid = 1'b0;
    rsp_sent_valid = 1'b0;
    dat_sent_valid = 1'b0;
    reset_model();
    stage2_drive();
    @(posedge clk);
    #1;
    check_quiet("in reset");
    repeat (3) begin
      @(negedge clk);
      check_quiet("in reset");
    end
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    check_quiet("in the first cycle after reset");
  endtask

  // event and op-source outputs stay low through reset
  task automatic check_quiet(string when);
    if (rc_done_valid) fail($sformatf("rc_done_valid high %s", when));
    if (retry_valid) fail($sformatf("retry_valid high %s", when));
    if (hf_valid) fail($sformatf("hf_valid high %s", when));
    if (wake_valid) fail($sformatf("wake_valid high %s", when));
    if (mw_valid) fail($sformatf("mw_valid high %s", when));
    if (egr2_valid) fail($sformatf("egr2_valid high %s", when));
    if (slot_clear_valid) fail($sformatf("slot_clear_valid high %s", when));
  endtask

  task automatic add_request(int req, int lid, int opcode, longint at);
    req_t r;
    r.req = req;
    r.lid = lid;
    r.src = rnd(0, N_REQ - 1);
    r.opcode = opcode;
    r.txn = rnd(0, 255);
    r.due = at;
    if (!sweep_mode && ((opcode == `GHA_REQ_STASH_ONCE_SHARED) || (opcode == `GHA_REQ_STASH_ONCE_UNIQUE) ||
        (((opcode == `GHA_REQ_WRITE_UNIQUE_FULL) || (opcode == `GHA_REQ_WRITE_UNIQUE_PTL)) && chance(p_stash))))
      req_stash_tgt[req] = (r.src + rnd(1, N_REQ - 1)) % N_REQ;
    else req_stash_tgt.delete(req);
    arrivals.push_back(r);
    req_done[req] = 0;
  endtask

  task automatic drain(int limit);
    int spent = 0;
    while ((reqs_finished < reqs_issued || arrivals.size() != 0 || occupancy != 0) && spent < limit) begin
      one_cycle();
      spent++;
    end
    if (spent >= limit) begin
      fail($sformatf("not drained: %0d of %0d requests finished, occupancy %0d", reqs_finished, reqs_issued,
                     occupancy));
      for (int t = 0; t < N_TRK; t++) begin
        if (m_busy[t])
          $display("  trk %0d lid %0d flow %0d rc %0d started %0d released %0d decided %0d pos %0d/%0d snp %0d ack %0d fin %0d hfw %0d wrd %0d rd %0d sd %0d mw %0d wr %0d cd %0d cdat %0d fill %0d rsp %0d dat %0d rcd %0d",
                   t, m_lid[t], m_flow[t], m_recall[t], m_started[t], m_released[t], m_decided[t], chain_pos(t),
                   chain_q[m_lid[t]].size(), m_snp_pend[t], m_ack_pend[t], m_final_pend[t], m_hf_wait[t],
                   m_wrdata_pend[t], m_rd_pend[t], m_snpdata_pend[t], m_mw_need[t], m_wr_pend[t], m_comp_def[t],
                   m_compdata[t], m_fill_pend[t], m_rsp_owed[t], m_dat_owed[t], m_rc_done_due[t]);
      end
      $display("  hf_q %p wake_q %p fill_q %p arrivals %0d", hf_q, wake_q, fill_q, arrivals.size());
      $finish;
    end
    // every stray CompAck sent so far has been logged
    repeat (4) one_cycle();
    if (err_expected != 0) begin
      fail($sformatf("%0d unexpected CompAcks not logged", err_expected));
      err_expected = 0;
      err_src_q.delete();
    end
  endtask

  // Atomics mixed with other requests over four lines, so that many are appended behind a head
  // and get their DBIDResp at S3. The fields are random, since the tracker only carries them.
  task automatic atomic_test(int count);
    int req = 5000;
    int opcodes[11] = '{`GHA_REQ_ATOMIC_STORE, `GHA_REQ_ATOMIC_LOAD, `GHA_REQ_ATOMIC_SWAP,
                        `GHA_REQ_ATOMIC_COMPARE, `GHA_REQ_ATOMIC_LOAD, `GHA_REQ_ATOMIC_SWAP,
                        `GHA_REQ_READ_SHARED, `GHA_REQ_READ_UNIQUE, `GHA_REQ_WRITE_UNIQUE_FULL,
                        `GHA_REQ_CLEAN_SHARED, `GHA_REQ_EVICT};
    sweep_mode = 1'b0;
    do_reset();
    while (req < 5000 + count) begin
      if (arrivals.size() < 24 && chance(p_arrive)) begin
        req_atop[req] = rnd(0, 7);
        req_size[req] = rnd(0, 4);
        req_offset[req] = rnd(0, 63);
        add_request(req, rnd(0, 3), opcodes[rnd(0, 10)], cycle);
        req++;
      end
      one_cycle();
    end
    drain(DONE_LIMIT * 4);
    $display("atomics: %0d executed, %0d DBIDResp at append, %0d woken, %0d single-beat CompData, %0d line writes, %0d without a write after a failed read",
             n_atomic_exec, n_atomic_dbid_append, n_atomic_wake, n_atomic_single, n_atomic_write, n_atomic_no_write);
    $display("atomics: %0d lines passed, %0d successors appended after their head chose its write",
             n_atomic_pass, n_atomic_no_pass_late);
    if (n_atomic_exec == 0 || n_atomic_dbid_append == 0 || n_atomic_wake == 0 || n_atomic_single == 0 ||
        n_atomic_write == 0 || n_atomic_no_write == 0 || n_atomic_pass == 0)
      fail("atomic run left a case unexercised");
  endtask

  // random traffic over a few hot lines
  task automatic random_test();
    int req = 0;
    int opcodes[7] = '{`GHA_REQ_READ_SHARED, `GHA_REQ_READ_UNIQUE, `GHA_REQ_WRITE_BACK, `GHA_REQ_EVICT,
                       `GHA_REQ_WRITE_UNIQUE_FULL, `GHA_REQ_WRITE_UNIQUE_PTL, `GHA_REQ_CLEAN_SHARED};
    int opcode;
    sweep_mode = 1'b0;
    do_reset();
    while (req < n_requests) begin
      if (arrivals.size() < 24 && chance(p_arrive)) begin
        // StashOnce takes a share of its own, so that the mix of the other requests, and with it
        // the recall load of the recall run, stays as it was
        opcode = opcodes[rnd(0, 6)];
        if (p_stash > 0 && chance(p_stash / 4))
          opcode = chance(50) ? `GHA_REQ_STASH_ONCE_SHARED : `GHA_REQ_STASH_ONCE_UNIQUE;
        add_request(req, rnd(0, N_LINES - 1), opcode, cycle);
        req++;
      end
      one_cycle();
    end
    drain(DONE_LIMIT * 4);
    $display("random: %0d requests, %0d handoff and finalize ops timed (%0d on the last SnpResp), %0d in their answer's cycle, %0d of them free to issue",
             n_requests, handoff_checked, handoff_by_snp, handoff_same_cycle, handoff_issuable);
    if (handoff_issuable == 0 || handoff_issuable == handoff_same_cycle || handoff_by_snp == 0 ||
        handoff_by_snp == handoff_checked)
      fail("ops raised by a CompAck and by a SnpResp, with and without a free set and bank, not all covered");
    $display("random: %0d appends (%0d behind a finished tail), %0d wakes, %0d handoffs (%0d to a recall), %0d finalize",
             n_append, n_append_closing, n_wake, n_handoff, n_handoff_recall, n_final);
    $display("random: %0d recalls linked, %0d recalls woken alone (%0d held behind a free wake), %0d on shared trackers, %0d reserved allocations",
             n_rc_linked, n_rc_alone, n_rc_held, n_rc_shared, n_reserved);
    $display("random: %0d data errors (%0d beside another decision, %0d with their own), %0d poisoned snoop data, %0d deferred messages with err DATA",
             n_err_alone + n_err_upd_other + n_err_upd_same, n_err_upd_other, n_err_upd_same, n_poison_snp,
             n_err_checked);
    if (p_err > 0 && (n_err_checked == 0 || n_err_upd_other == 0 || n_err_alone == 0))
      fail("data errors not covered");
    $display("stash: %0d accepted (%0d StashOnce), %0d dropped, %0d pulled, %0d declined, %0d CompData to T, %0d CompAcks from T (%0d before the B)",
             n_stash_go, n_stash_once, n_stash_dropped, n_stash_pull, n_stash_decline, n_stash_dat, n_stash_ack,
             n_stash_ack_before_b);
    $display("stash: %0d FINAL ops, %0d CompAcks from another requester, %0d from T too early, %0d late Bs, %0d failed reads, %0d partial writes",
             n_stash_final, n_stash_wrong_ack, n_stash_early_ack, n_stash_late_b, n_stash_rd_err, n_stash_ptl_held);
    $display("stash: longest wait of a due FINAL for its raise %0d cycles, %0d queued beside an answer (%0d beside its raise)",
             n_stash_fin_wait_max, n_stash_spill, n_stash_spill_answer);
    if (p_stash > 0 && (n_stash_go == 0 || n_stash_once == 0 || n_stash_dropped == 0 || n_stash_pull == 0 ||
        n_stash_decline == 0 || n_stash_dat == 0 || n_stash_ack == 0 || n_stash_ack_before_b == 0 ||
        n_stash_final == 0 || n_stash_wrong_ack == 0 || n_stash_early_ack == 0 || n_stash_late_b == 0 ||
        n_stash_ptl_held == 0 || (p_err > 0 && n_stash_rd_err == 0)))
      fail("stash cases not all covered");
  endtask

  // CompAck to a chain head and a same-line request, offset by off cycles.
  // Modes: 0 a forwarded read, 1 a memory read whose entry was written at
  // S5, 2 a forwarded read whose last SnpResp comes in the cycle before the
  // CompAck, so that its round is done in the CompAck cycle.
  task automatic sweep_case(int off, int mode);
    int h;
    longint t0;
    sweep_mode = 1'b1;
    do_reset();
    repeat (2) one_cycle();
    sweep_head_flow = (mode == 1) ? F_MEM : F_FWD;
    add_request(1000, 0, `GHA_REQ_READ_UNIQUE, cycle);
    // head decided as a forward or a memory read
    while (!(req_trk.exists(1000) && m_decided[req_trk[1000]])) one_cycle();
    h = req_trk[1000];
    if (mode == 2) t_snp[h] = 0;
    // wait for the head's own messages so that only CompAck is left
    t0 = cycle;
    while ((m_snp_pend[h] && mode != 2) || m_rsp_owed[h] != 0 || m_dat_owed[h] != 0 || m_compdata[h] || m_rd_pend[h]) begin
      one_cycle();
      if (cycle - t0 > 500) begin
        fail("sweep: head never reached its CompAck");
        return;
      end
    end
    repeat (3) one_cycle();
    ack_force_trk = h;
    ack_force_cycle = cycle + 8;
    if (mode == 2) snp_force_cycle = ack_force_cycle - 1;
    add_request(1001, 0, `GHA_REQ_READ_UNIQUE, cycle + 8 + off);
    add_request(1002, 0, `GHA_REQ_READ_SHARED, cycle + 8 + off + 3);
    repeat (12) one_cycle();
    sweep_mode = 1'b0;
    drain(DONE_LIMIT);
    if (!req_done[1001] || !req_done[1002]) fail($sformatf("sweep offset %0d: a successor never finished", off));
  endtask

  // A recall linked behind the only member of its victim's chain in the
  // cycle in which a new request for that line is appended to the same
  // member. The request must end up behind the recall.
  task automatic race_case();
    int h;
    longint t0;
    sweep_mode = 1'b1;
    do_reset();
    n_race = 0;
    repeat (2) one_cycle();
    sweep_head_flow = F_FWD;
    add_request(1000, 1, `GHA_REQ_READ_UNIQUE, cycle);
    while (!(req_trk.exists(1000) && m_decided[req_trk[1000]])) one_cycle();
    h = req_trk[1000];
    race_miss_req = 3000;
    race_late_req = 3001;
    add_request(3000, 0, `GHA_REQ_READ_SHARED, cycle);
    add_request(3001, 1, `GHA_REQ_READ_SHARED, cycle + 1000000);
    t0 = cycle;
    while (race_late_req >= 0 && cycle - t0 < 100) one_cycle();
    repeat (10) one_cycle();
    if (n_race != 1) fail($sformatf("race case: append and recall link met %0d times, expected once", n_race));
    ack_force_trk = h;
    ack_force_cycle = cycle + 2;
    repeat (4) one_cycle();
    sweep_mode = 1'b0;
    race_miss_req = -1;
    drain(DONE_LIMIT);
    if (!req_done[3000] || !req_done[3001]) fail("race case: the miss or the appended request never finished");
    else $display("race: append and recall link on one member in one cycle, both served");
  endtask

  // A head that brings dirty data home writes memory, and its B comes 300
  // cycles later. A same-line request behind it starts only after that B,
  // whether the head ends with a finalize (CleanShared) or hands off after
  // its CompAck (a ReadShared whose wildcard broadcast wrote the data).
  task automatic written_case(int flow, int head_req);
    longint t0;
    sweep_mode = 1'b1;
    do_reset();
    written_req = head_req;
    written_flow = flow;
    written_b_cycle = 0;
    written_start_cycle = 0;
    repeat (2) one_cycle();
    add_request(head_req, 2, (flow == F_CLEAN) ? `GHA_REQ_CLEAN_SHARED : `GHA_REQ_READ_SHARED, cycle);
    add_request(head_req + 1, 2, `GHA_REQ_READ_UNIQUE, cycle + 1);
    t0 = cycle;
    while (!req_done[head_req + 1] && cycle - t0 < 2000) one_cycle();
    if (written_b_cycle == 0 || written_start_cycle == 0)
      fail($sformatf("written head, flow %0d: B seen %0d, successor started %0d", flow, written_b_cycle,
                     written_start_cycle));
    else if (written_start_cycle <= written_b_cycle)
      fail($sformatf("written head, flow %0d: successor started in cycle %0d, B came in cycle %0d", flow,
                     written_start_cycle, written_b_cycle));
    else if (written_start_how != ((flow == F_WILD) ? "handoff" : "wake"))
      fail($sformatf("written head, flow %0d: successor started by %s", flow, written_start_how));
    else
      $display("written head, flow %0d: B in cycle %0d, successor started by %s in cycle %0d", flow,
               written_b_cycle, written_start_how, written_start_cycle);
    sweep_mode = 1'b0;
    written_req = -1;
    drain(DONE_LIMIT);
  endtask

  // A lone atomic whose B is held back 300 cycles, and a recall of its line made by a miss of the
  // same set that arrives wait cycles after the atomic's decision. Depending on wait, the recall
  // meets the atomic before or after its execute pick, or with its memory write out. It must be
  // linked behind the atomic and start only after the atomic's B, by the wake of its free. Data
  // errors are off, because a failed read would end the atomic without a memory write.
  task automatic lone_atomic_case(int wait_cycles, int req, inout int started, inout int b_pending);
    longint t0;
    int err_setting = p_err;
    sweep_mode = 1'b1;
    p_err = 0;
    do_reset();
    written_req = req;
    written_flow = F_ATOMIC;
    written_b_cycle = 0;
    lone_miss_req = req + 1;
    lone_rc_trk = -1;
    lone_rc_start_cycle = 0;
    repeat (2) one_cycle();
    req_atop[req] = `GHA_ATOP_ADD;
    req_size[req] = `GHA_ATSIZE_8;
    req_offset[req] = 0;
    add_request(req, 4, `GHA_REQ_ATOMIC_LOAD, cycle);
    while (!(req_trk.exists(req) && m_decided[req_trk[req]])) one_cycle();
    lone_atomic_trk = req_trk[req];
    repeat (wait_cycles) one_cycle();
    add_request(req + 1, 5, `GHA_REQ_READ_SHARED, cycle);
    t0 = cycle;
    while (!(req_done[req] && req_done[req + 1]) && cycle - t0 < 2000) one_cycle();
    if (lone_rc_trk < 0) begin
      fail($sformatf("lone atomic, wait %0d: no recall of its line was made", wait_cycles));
    end else if (!lone_rc_linked) begin
      fail($sformatf("lone atomic, wait %0d: the model found no member to link the recall behind", wait_cycles));
    end else if (written_b_cycle == 0 || lone_rc_start_cycle == 0) begin
      fail($sformatf("lone atomic, wait %0d: B seen %0d, recall started %0d", wait_cycles, written_b_cycle,
                     lone_rc_start_cycle));
    end else if (lone_rc_start_cycle <= written_b_cycle || lone_rc_start_how != "wake") begin
      fail($sformatf("lone atomic, wait %0d: recall started by %s in cycle %0d, the atomic's B came in cycle %0d",
                     wait_cycles, lone_rc_start_how, lone_rc_start_cycle, written_b_cycle));
    end else begin
      if (lone_rc_exec_sent) started++;
      if (lone_rc_b_pending) b_pending++;
    end
    sweep_mode = 1'b0;
    p_err = err_setting;
    written_req = -1;
    lone_miss_req = -1;
    lone_rc_trk = -1;
    drain(DONE_LIMIT);
  endtask

  initial begin
    int lone_cases;
    int lone_started;
    int lone_b_pending;
    errors = 0;
    cycle = 0;
    race_miss_req = -1;
    race_late_req = -1;
    lone_miss_req = -1;
    lone_rc_trk = -1;
    written_req = -1;
    handoff_same_cycle = 0;
    handoff_issuable = 0;
    handoff_by_snp = 0;
    handoff_checked = 0;
    reqs_issued = 0;
    reqs_finished = 0;
    progress_cycle = 0;
    progress_finished = 0;
    n_atomic_exec = 0;
    n_atomic_dbid_append = 0;
    n_atomic_single = 0;
    n_atomic_write = 0;
    n_atomic_no_write = 0;
    n_atomic_wake = 0;
    n_atomic_pass = 0;
    n_atomic_no_pass_late = 0;
    if (!$value$plusargs("requests=%d", n_requests)) n_requests = 3000;
    if (!$value$plusargs("block=%d", p_block)) p_block = 15;
    if (!$value$plusargs("arrive=%d", p_arrive)) p_arrive = 40;
    if (!$value$plusargs("recall=%d", p_recall)) p_recall = 50;
    if (!$value$plusargs("retry=%d", p_retry)) p_retry = 6;
    if (!$value$plusargs("ready=%d", p_ready)) p_ready = 70;
    if (!$value$plusargs("bank=%d", p_bank)) p_bank = 10;
    if (!$value$plusargs("err=%d", p_err)) p_err = 10;
    if (!$value$plusargs("stash=%d", p_stash)) p_stash = 40;
    if (!$value$plusargs("delay=%d", max_delay)) max_delay = 30;
    if (!$value$plusargs("rc_delay=%d", rc_delay)) rc_delay = max_delay;
    for (int l = 0; l < N_LINES; l++) begin
      // pairs of lines share a set
      line_of[l] = {26'h0, 4'(l), 12'h000} | LINE_W'(l / 2);
      set_of[l] = SET_W'(l / 2);
    end

    if (!$value$plusargs("sweep=%d", do_sweep)) do_sweep = 1;
    if (!$value$plusargs("min_shared_recalls=%d", min_shared_recalls)) min_shared_recalls = 0;

    random_test();
    if (n_rc_shared < min_shared_recalls) fail($sformatf("only %0d recalls on shared trackers", n_rc_shared));
    if (do_sweep != 0) begin
      for (int off = -4; off <= 6; off++) begin
        sweep_case(off, 0);
        sweep_case(off, 1);
        sweep_case(off, 2);
      end
      $display("sweep: %0d handoff and finalize ops timed, %0d in their answer's cycle, %0d free to issue",
               handoff_checked, handoff_same_cycle, handoff_issuable);
    end

    race_case();
    written_case(F_CLEAN, 4000);
    written_case(F_WILD, 4002);
    lone_cases = 0;
    lone_started = 0;
    lone_b_pending = 0;
    for (int wait_cycles = 0; wait_cycles <= 80; wait_cycles += 4) begin
      lone_atomic_case(wait_cycles, 4100 + 2 * wait_cycles, lone_started, lone_b_pending);
      lone_cases++;
    end
    $display("lone atomic: %0d recalls of its line, %0d made after its execute command, %0d with its B outstanding",
             lone_cases, lone_started, lone_b_pending);
    if (lone_started == 0 || lone_b_pending == 0)
      fail("no recall met a lone atomic that had started, or none met its outstanding B");
    if (!$value$plusargs("atomics=%d", n_atomics)) n_atomics = 1500;
    atomic_test(n_atomics);

    // CompAck to an idle tracker and to one that waits for no CompAck
    sweep_mode = 1'b1;
    do_reset();
    err_expected = 0;
    err_seen = 0;
    err_src_q.delete();
    bad_ack_trk = N_TRK - 1;
    bad_ack_src = N_REQ - 1;
    bad_ack_cycle = cycle + 3;
    repeat (8) one_cycle();
    add_request(2000, 1, `GHA_REQ_WRITE_BACK, cycle);
    while (!(req_trk.exists(2000) && m_decided[req_trk[2000]])) one_cycle();
    bad_ack_trk = req_trk[2000];
    // another requester than the tracker's own, so that the log shows whose CompAck it was
    bad_ack_src = (m_src[bad_ack_trk] + 1) % N_REQ;
    bad_ack_cycle = cycle + 1;
    drain(DONE_LIMIT);
    if (err_seen != 2 || err_expected != 0) fail($sformatf("%0d of 2 stray CompAcks logged", err_seen));

    if (reqs_finished != reqs_issued) fail("requests lost");
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
