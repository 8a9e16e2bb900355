// DomainExit on the port in the cycle after the leaving requester's last WriteBack
`include "gha_defs.vh"

// The first pass of the walk may start only once those WriteBacks have left
// the request buffer. Their lines sit in set 0, which the pass reads first,
// so an early pass would snoop the leaving cache there and turn a WriteBack
// into CompStale. The second exit keeps the WriteBacks in the buffer longer
// by holding the shared tracker pool.
module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int LINES = 3;

  typedef struct {
    longint when;
    int src;
    logic [3:0] opcode;
  } request_record_t;
  request_record_t requests[$];

  typedef struct {
    int tgt;
    int txn;
    logic [2:0] state;
    int ack_cnt;
    logic [1:0] err;
  } comp_t;
  comp_t comps[$];
  longint last_dbid[int];

  always @(posedge gha_tb.clk) begin
    if (gha_tb.rst_n && gha_tb.s_req_valid) begin
      requests.push_back('{when: cycle, src: int'(gha_tb.s_req_src), opcode: gha_tb.s_req_opcode});
    end
    if (gha_tb.rst_n && gha_tb.m_rsp_valid && gha_tb.m_rsp_opcode == `GHA_RSP_DBID) last_dbid[int'(gha_tb.m_rsp_tgt)] = cycle;
    if (gha_tb.rst_n && gha_tb.m_rsp_valid && gha_tb.m_rsp_opcode == `GHA_RSP_COMP) begin
      comps.push_back('{tgt: int'(gha_tb.m_rsp_tgt), txn: int'(gha_tb.m_rsp_txn_id), state: gha_tb.m_rsp_state,
                        ack_cnt: int'(gha_tb.m_rsp_ack_cnt), err: gha_tb.m_rsp_err});
    end
  end

  function automatic line_t set0_line(int leaving, int k);
    return same_set_line(line_t'(0), 16'h40 * leaving + k + 1);
  endfunction

  // shared pool full of WriteUniqueFull whose B is held, none from the leaving cache
  task automatic hold_shared_pool(int leaving, int trackers);
    int writes;
    int source;
    int waited;
    line_t line;
    writes = trackers - first_shared_htid();
    source = 0;
    line = 42'h9_0000;
    mem_write_hold = 1;
    mem_write_allow[leaving] = 1000;
    for (int i = 0; i < writes; i++) begin
      if (set_of(line) == 0) line++;
      if (source == leaving) source = (source + 1) % cfg.n_req;
      do_write_unique(source, line, 1);
      source = (source + 1) % cfg.n_req;
      line++;
    end
    wait_requests_taken();
    waited = 0;
    while (mem_writes_open.num() < writes && waited < 5000) begin
      wait_cycles(1);
      waited++;
    end
    expect_equal("held writes", mem_writes_open.num(), writes);
  endtask

  task automatic leave(string what, int leaving, bit hold, int trackers);
    longint last_write_back;
    longint exit_arrival;
    int found;
    for (int k = 0; k < LINES; k++) write_line(leaving, set0_line(leaving, k));
    if (hold) hold_shared_pool(leaving, trackers);
    clear_logs();
    requests.delete();
    comps.delete();

    start_exit(leaving, 0);
    if (hold) begin
      wait_cycles(300);
      mem_write_hold = 0;
      mem_write_allow.delete();
    end
    wait_exit(leaving);

    last_write_back = -1;
    exit_arrival = -1;
    foreach (requests[i]) begin
      if (requests[i].src != leaving) continue;
      if (requests[i].opcode == `GHA_REQ_WRITE_BACK) last_write_back = requests[i].when;
      if (requests[i].opcode == `GHA_REQ_DOMAIN_EXIT) exit_arrival = requests[i].when;
    end
    expect_equal({what, ": DomainExit one cycle after the last WriteBack"}, exit_arrival - last_write_back, 1);
    note($sformatf("%s: DomainExit in cycle %0d, last DBIDResp in cycle %0d", what, exit_arrival, last_dbid[leaving]));
    if (hold) expect_equal({what, ": WriteBacks still waiting for the tracker"}, last_dbid[leaving] - exit_arrival > 50, 1);
    for (int k = 0; k < LINES; k++) begin
      line_t line;
      line = set0_line(leaving, k);
      expect_equal($sformatf("%s: walk snoops of line %0d", what, k), snoops_seen(line, -1, leaving), 0);
      expect_equal($sformatf("%s: memory writes of line %0d", what, k), writes_of(line), 1);
    end
    expect_equal({what, ": CompStale answers"}, caches[leaving].stale_write_backs, 0);

    found = 0;
    foreach (comps[i]) begin
      if (comps[i].tgt != leaving || comps[i].txn != int'(caches[leaving].exit_txn)) continue;
      found++;
      expect_equal({what, ": DomainExit Comp state"}, comps[i].state, `GHA_ST_I);
      expect_equal({what, ": DomainExit Comp ack_cnt"}, comps[i].ack_cnt, 0);
      expect_equal({what, ": DomainExit Comp err"}, comps[i].err, `GHA_ERR_OK);
    end
    expect_equal({what, ": DomainExit Comp messages"}, found, 1);

    enter_domain(leaving);
    for (int k = 0; k < LINES; k++) read_line(0, set0_line(leaving, k));
  endtask

  task automatic run();
    int trackers;
    trackers = (cfg.n_req > 4) ? 128 : 32;
    cfg.capacity = 256;
    cfg.miss_queue = 64;
    cfg.watchdog = 100000;
    quiet_mesh(4);
    wait_ready();
    leave("free trackers", 1, 0, trackers);
    leave("shared pool held", 2, 1, trackers);
    finish_test();
  endtask
endmodule
