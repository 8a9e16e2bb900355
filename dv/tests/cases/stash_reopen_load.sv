// A finished stash reopens its line under a busy response port as fast as a plain read does
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int WRITER = 0;
  localparam int TARGET = 1;
  localparam int READER = 2;
  localparam int ROUNDS = 10;
  localparam int POOL_LINES = 32;
  localparam line_t POOL_BASE = 42'h2_0000;
  localparam line_t PROBE_BASE = 42'h9_0000;
  localparam int RECALL_COUNTER = 0;

  // kinds of the request ahead of the reader
  localparam int KIND_CONTROL = 0;
  localparam int KIND_WRITE = 1;
  localparam int KIND_ONCE = 2;
  localparam int KINDS = 3;

  typedef struct {
    longint when;
    int htid;
    int src;
  } port_event_t;

  // port log of the probe lines
  bit watching;
  bit probe_lines[line_t];
  int reader_txn;
  port_event_t acks[$];
  port_event_t bees[$];
  port_event_t last_beats[$];
  port_event_t snoops[$];
  port_event_t reads[$];
  line_t snoop_lines[$];
  line_t read_lines[$];
  longint reader_messages[$];
  longint accepted[line_t];
  longint rsp_busy;
  longint port_cycles;

  function automatic line_t line_of(logic [`GHA_ADDR_W-1:0] addr);
    return addr[`GHA_ADDR_W-1:`GHA_OFFSET_W];
  endfunction

  always @(posedge gha_tb.clk) begin
    if (gha_tb.rst_n && watching) begin
      longint now;
      now = gha_tb.u_dbg.now();
      port_cycles++;
      if (gha_tb.s_rsp_valid) rsp_busy++;
      if (gha_tb.s_req_valid && probe_lines.exists(line_of(gha_tb.s_req_addr)) && !accepted.exists(line_of(gha_tb.s_req_addr)))
        accepted[line_of(gha_tb.s_req_addr)] = now;
      if (gha_tb.s_rsp_valid && gha_tb.s_rsp_opcode == `GHA_RSP_COMP_ACK && gha_tb.s_rsp_src inside {WRITER, TARGET})
        acks.push_back('{now, int'(gha_tb.s_rsp_htid), int'(gha_tb.s_rsp_src)});
      if (gha_tb.m_axi_bvalid && gha_tb.m_axi_bready) bees.push_back('{now, int'(gha_tb.m_axi_bid), 0});
      if (gha_tb.m_axi_rvalid && gha_tb.m_axi_rready && gha_tb.m_axi_rlast)
        last_beats.push_back('{now, int'(gha_tb.m_axi_rid), 0});
      if (gha_tb.m_snp_valid && probe_lines.exists(line_of(gha_tb.m_snp_addr))) begin
        snoops.push_back('{now, int'(gha_tb.m_snp_htid), int'(gha_tb.m_snp_tgt)});
        snoop_lines.push_back(line_of(gha_tb.m_snp_addr));
      end
      if (gha_tb.m_axi_arvalid && gha_tb.m_axi_arready && probe_lines.exists(line_of(gha_tb.m_axi_araddr))) begin
        reads.push_back('{now, int'(gha_tb.m_axi_arid), 0});
        read_lines.push_back(line_of(gha_tb.m_axi_araddr));
      end
      if (reader_txn >= 0) begin
        if (gha_tb.m_rsp_valid && gha_tb.m_rsp_tgt == READER && int'(gha_tb.m_rsp_txn_id) == reader_txn)
          reader_messages.push_back(now);
        if (gha_tb.m_dat_valid && gha_tb.m_dat_tgt == READER && int'(gha_tb.m_dat_txn_id) == reader_txn)
          reader_messages.push_back(now);
      end
    end
  end

  longint reopen[KINDS][$];
  longint closed_at[KINDS][$];
  longint rsp_busy_in_wait[KINDS];
  longint wait_cycles_total[KINDS];

  function automatic string kind_name(int kind);
    case (kind)
      KIND_CONTROL: return "ReadUnique";
      KIND_WRITE: return "WriteUniqueFull with a stash";
      default: return "StashOnceShared";
    endcase
  endfunction

  function automatic string kind_tag(int kind);
    case (kind)
      KIND_CONTROL: return "read_unique";
      KIND_WRITE: return "write_stash";
      default: return "stash_once";
    endcase
  endfunction

  // the first event of the line from a tracker other than `skip_htid` (-1 for any), and its tracker
  function automatic longint earliest(port_event_t events[$], line_t lines[$], line_t line, int skip_htid, longint after,
                                      output int htid);
    longint first;
    first = -1;
    htid = -1;
    foreach (events[i]) begin
      if (lines[i] != line || events[i].htid == skip_htid || events[i].when < after) continue;
      if (first < 0 || events[i].when < first) begin
        first = events[i].when;
        htid = events[i].htid;
      end
    end
    return first;
  endfunction

  // the first event of one tracker from `after` on, -1 when there is none
  function automatic longint first_of(port_event_t events[$], int htid, int src, longint after);
    foreach (events[i]) if (events[i].htid == htid && (src < 0 || events[i].src == src) && events[i].when >= after) return events[i].when;
    return -1;
  endfunction

  task automatic send_ahead(int kind, line_t line);
    case (kind)
      KIND_CONTROL: while (!caches[WRITER].store(line)) wait_cycles(1);
      KIND_WRITE: while (!caches[WRITER].write_unique(line, 1, 1, 4'(TARGET))) wait_cycles(1);
      default: while (!caches[WRITER].stash_once(line, 0, 4'(TARGET))) wait_cycles(1);
    endcase
  endtask

  // One request of `kind` on a fresh line with the reader's ReadShared queued behind it.
  // The close of the first transaction is the last of the CompAck that ends it (the target's
  // for a stash, the writer's for the ReadUnique), its B and its last R beat.
  task automatic round(int kind, line_t line, bit loaded);
    string what;
    longint start;
    longint first_message;
    longint closed;
    longint candidate;
    int htid;
    int ack_src;
    int where;
    int budget;
    what = $sformatf("%s of line %h%s", kind_name(kind), line, loaded ? " under load" : "");
    probe_lines[line] = 1;
    start = gha_tb.u_dbg.now();
    reader_txn = -1;
    reader_messages.delete();
    snoops.delete();
    snoop_lines.delete();
    reads.delete();
    read_lines.delete();
    acks.delete();
    bees.delete();
    last_beats.delete();
    send_ahead(kind, line);
    while (!accepted.exists(line)) wait_cycles(1);
    wait_cycles(2);
    while (!caches[READER].load(line)) wait_cycles(1);
    reader_txn = int'(caches[READER].pending[line].txn);
    wait_line(READER, line, 50000);
    wait_line(WRITER, line, 50000);
    while (caches[TARGET].stash_on_line(line)) wait_cycles(1);
    wait_cycles(4);

    // the first transaction's tracker is the one of the first snoop or AR of the line
    candidate = earliest(snoops, snoop_lines, line, -1, start, htid);
    closed = earliest(reads, read_lines, line, -1, start, where);
    if (closed >= 0 && (candidate < 0 || closed < candidate)) htid = where;
    if (htid < 0) begin
      tb_error($sformatf("%s: no snoop or AR of the line", what));
      return;
    end
    ack_src = (kind == KIND_CONTROL) ? WRITER : TARGET;
    closed = first_of(acks, htid, ack_src, start);
    if (closed < 0) begin
      tb_error($sformatf("%s: no CompAck from requester %0d for tracker %0d", what, ack_src, htid));
      return;
    end
    if (kind == KIND_WRITE) candidate = first_of(bees, htid, -1, start);
    else candidate = first_of(last_beats, htid, -1, start);
    if (candidate < 0) begin
      tb_error($sformatf("%s: no %s for tracker %0d", what, kind == KIND_WRITE ? "B" : "last R beat", htid));
      return;
    end
    if (candidate > closed) closed = candidate;

    // the reader's first message: a snoop or AR of the line from another tracker, or its own completion
    first_message = earliest(snoops, snoop_lines, line, htid, start, where);
    candidate = earliest(reads, read_lines, line, htid, start, where);
    if (candidate >= 0 && (first_message < 0 || candidate < first_message)) first_message = candidate;
    foreach (reader_messages[i]) if (first_message < 0 || reader_messages[i] < first_message) first_message = reader_messages[i];
    if (first_message < 0) begin
      tb_error($sformatf("%s: the reader got no message", what));
      return;
    end
    if (first_message <= closed) begin
      tb_error($sformatf("%s: the reader's first message in cycle %0d, before the line closed in cycle %0d", what,
                         first_message, closed));
      return;
    end
    if (accepted[line] >= closed) begin
      tb_error($sformatf("%s: the line closed in cycle %0d before the reader arrived", what, closed));
      return;
    end
    if (loaded) begin
      reopen[kind].push_back(first_message - closed);
      closed_at[kind].push_back(closed);
      for (longint t = closed; t < first_message; t++) rsp_busy_in_wait[kind] += dbg_samples[t].group[`GHA_PRB_RSP_IN][0];
      wait_cycles_total[kind] += first_message - closed;
    end
    note($sformatf("%s: closed in cycle %0d, reader's first message %0d cycles later", what, closed,
                   first_message - closed));

    // The quiet budgets: 16 cycles after the last answer or B of a stash, 5 after the CompAck of a read
    if (!loaded) begin
      budget = (kind == KIND_CONTROL) ? 5 : MEM_FOLLOW_BOUND;
      if (first_message - closed > budget) begin
        tb_error($sformatf("%s: reader's first message %0d cycles after the close, budget %0d", what,
                           first_message - closed, budget));
      end
    end
  endtask

  function automatic longint worst(longint values[$]);
    longint most;
    most = 0;
    foreach (values[i]) if (values[i] > most) most = values[i];
    return most;
  endfunction

  function automatic longint worst_close(int kind);
    foreach (reopen[kind][i]) if (reopen[kind][i] == worst(reopen[kind])) return closed_at[kind][i];
    return -1;
  endfunction

  function automatic real mean(longint values[$]);
    longint total;
    total = 0;
    foreach (values[i]) total += values[i];
    return values.size() == 0 ? 0.0 : real'(total) / real'(values.size());
  endfunction

  task automatic run();
    line_t line;
    longint recalls;
    logic [31:0] low;
    longint bound_worst;
    real bound_mean;
    real busy;
    cfg.lat_min = 2;
    cfg.lat_max = 4;
    cfg.snp_delay_min = 0;
    cfg.snp_delay_max = 1;
    cfg.out_credits = 15;
    cfg.line_pool = POOL_LINES;
    cfg.line_base = POOL_BASE;
    cfg.capacity = 1000;
    // the small build has three requesters to load the port, so each keeps more requests open
    cfg.miss_queue = (cfg.n_req > 4) ? 4 : 8;
    cfg.traffic_pct = 100;
    cfg.pct_store = 90;
    cfg.pct_evict = 0;
    cfg.pct_io_write = 0;
    cfg.pct_clean = 0;
    cfg.stash_buffers = 4;
    keep_done_log = 0;
    caches[TARGET].pull_pct = 100;
    caches[READER].paused = 1;
    watching = 1;
    wait_ready();
    gha_tb.u_apb.write(reg_evc_sel(RECALL_COUNTER), EVT_RECALL);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h2);

    // quiet baseline
    line = PROBE_BASE;
    for (int kind = 0; kind < KINDS; kind++) begin
      round(kind, line, 0);
      line = line + 5;
    end

    // the response port kept busy by the other requesters
    traffic_on = 1;
    wait_cycles(2000);
    rsp_busy = 0;
    port_cycles = 0;
    for (int r = 0; r < ROUNDS; r++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        round(kind, line, 1);
        line = line + 5;
      end
    end
    busy = 100.0 * real'(rsp_busy) / real'(port_cycles);
    traffic_on = 0;
    wait_idle();

    gha_tb.u_apb.read(reg_evc_lo(RECALL_COUNTER), low);
    recalls = low;
    figure_info("stash_reopen_rsp_busy", busy, "%");
    if (busy < 90.0) tb_error($sformatf("the other requesters kept s_rsp busy in only %0.1f%% of the loaded cycles", busy));
    for (int kind = 0; kind < KINDS; kind++) begin
      figure_info($sformatf("stash_reopen_mean_%s", kind_tag(kind)), mean(reopen[kind]), "cycles");
      figure_info($sformatf("stash_reopen_worst_%s", kind_tag(kind)), real'(worst(reopen[kind])), "cycles");
      note($sformatf("%s: %0d rounds, reopen mean %0.1f worst %0d, response port busy in %0.1f%% of those cycles",
                     kind_name(kind), reopen[kind].size(), mean(reopen[kind]), worst(reopen[kind]),
                     100.0 * real'(rsp_busy_in_wait[kind]) / real'(wait_cycles_total[kind] > 0 ? wait_cycles_total[kind] : 1)));
    end

    // A stash's close waits for its final entry write, an op like the read's handoff, and
    // then for its turn at the close, at most N_TRK cycles plus 3 for each recall held
    // back. The reader starts in the cycle after the free, with an op like the handoff.
    bound_worst = 2 * worst(reopen[KIND_CONTROL]) + gha_tb.N_TRK + 3 * recalls + 1;
    bound_mean = 2.0 * mean(reopen[KIND_CONTROL]) + real'(gha_tb.N_TRK + 3 * recalls + 1);
    note($sformatf("bounds: worst %0d, mean %0.1f cycles (%0d recalls)", bound_worst, bound_mean, recalls));
    for (int kind = KIND_WRITE; kind < KINDS; kind++) begin
      if (worst(reopen[kind]) > bound_worst) begin
        tb_error($sformatf("%s: line closed in cycle %0d reopened %0d cycles later, bound %0d (ReadUnique worst %0d)",
                           kind_name(kind), worst_close(kind), worst(reopen[kind]), bound_worst,
                           worst(reopen[KIND_CONTROL])));
      end
      if (mean(reopen[kind]) > bound_mean) begin
        tb_error($sformatf("%s: mean reopen %0.1f cycles, bound %0.1f (ReadUnique mean %0.1f)", kind_name(kind),
                           mean(reopen[kind]), bound_mean, mean(reopen[KIND_CONTROL])));
      end
      expect_equal({kind_name(kind), ": rounds measured"}, reopen[kind].size(), ROUNDS);
    end
    expect_equal("ReadUnique: rounds measured", reopen[KIND_CONTROL].size(), ROUNDS);
    watching = 0;
    finish_test();
  endtask
endmodule
