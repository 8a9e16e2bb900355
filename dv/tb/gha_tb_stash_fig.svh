// Stash flows seen at the ports: a cycle log for the stash figures and random stash cases

// kinds of logged event
localparam int FIG_REQ = 0;
localparam int FIG_SNP = 1;
localparam int FIG_RSP_IN = 2;
localparam int FIG_DAT_IN = 3;
localparam int FIG_RSP_OUT = 4;
localparam int FIG_DAT_OUT = 5;
localparam int FIG_AR = 6;
localparam int FIG_R = 7;
localparam int FIG_AW = 8;
localparam int FIG_B = 9;

// One flit or AXI handshake. `node` is the sender of an inbound flit and
// the target of an outbound one.
typedef struct {
  longint when;
  int kind;
  int opcode;
  int node;
  int txn;
  int htid;
  line_t line;
  bit beat;
  bit last;
  bit stash_valid;
  int stash_tgt;
  logic [`GHA_DATA_W-1:0] data;
} fig_event_t;

fig_event_t fig_log[$];
bit fig_logging;
bit fig_keep_data;

// line of each AXI read ID, for the R beats
line_t fig_ar_line[int];

function automatic fig_event_t fig_event(int kind);
  fig_event_t e;
  e = '{default: 0};
  e.when = cycle;
  e.kind = kind;
  return e;
endfunction

function automatic line_t addr_line(logic [`GHA_ADDR_W-1:0] addr);
  return addr[`GHA_ADDR_W-1:`GHA_OFFSET_W];
endfunction

// Sampled on the same edge as the mesh port, so `cycle` is the port cycle
// of every flit.
always @(posedge gha_tb.clk) begin
  fig_event_t e;
  if (fig_logging && gha_tb.rst_n === 1'b1) begin
    if (gha_tb.s_req_valid) begin
      e = fig_event(FIG_REQ);
      e.opcode = int'(gha_tb.s_req_opcode);
      e.node = int'(gha_tb.s_req_src);
      e.txn = int'(gha_tb.s_req_txn_id);
      e.line = addr_line(gha_tb.s_req_addr);
      e.stash_valid = gha_tb.s_req_stash_valid;
      e.stash_tgt = int'(gha_tb.s_req_stash_tgt);
      fig_log.push_back(e);
    end
    if (gha_tb.m_snp_valid) begin
      e = fig_event(FIG_SNP);
      e.opcode = int'(gha_tb.m_snp_opcode);
      e.node = int'(gha_tb.m_snp_tgt);
      e.htid = int'(gha_tb.m_snp_htid);
      e.line = addr_line(gha_tb.m_snp_addr);
      fig_log.push_back(e);
    end
    if (gha_tb.s_rsp_valid) begin
      e = fig_event(FIG_RSP_IN);
      e.opcode = int'(gha_tb.s_rsp_opcode);
      e.node = int'(gha_tb.s_rsp_src);
      e.htid = int'(gha_tb.s_rsp_htid);
      e.txn = int'(gha_tb.s_rsp_txn_id);
      fig_log.push_back(e);
    end
    if (gha_tb.s_dat_valid) begin
      e = fig_event(FIG_DAT_IN);
      e.opcode = int'(gha_tb.s_dat_opcode);
      e.node = int'(gha_tb.s_dat_src);
      e.htid = int'(gha_tb.s_dat_htid);
      e.beat = gha_tb.s_dat_beat;
      fig_log.push_back(e);
    end
    if (gha_tb.m_rsp_valid) begin
      e = fig_event(FIG_RSP_OUT);
      e.opcode = int'(gha_tb.m_rsp_opcode);
      e.node = int'(gha_tb.m_rsp_tgt);
      e.htid = int'(gha_tb.m_rsp_htid);
      e.txn = int'(gha_tb.m_rsp_txn_id);
      fig_log.push_back(e);
    end
    if (gha_tb.m_dat_valid) begin
      e = fig_event(FIG_DAT_OUT);
      e.opcode = int'(gha_tb.m_dat_opcode);
      e.node = int'(gha_tb.m_dat_tgt);
      e.htid = int'(gha_tb.m_dat_htid);
      e.txn = int'(gha_tb.m_dat_txn_id);
      e.beat = gha_tb.m_dat_beat;
      if (fig_keep_data) e.data = gha_tb.m_dat_data;
      fig_log.push_back(e);
    end
    if (gha_tb.m_axi_arvalid && gha_tb.m_axi_arready) begin
      e = fig_event(FIG_AR);
      e.htid = int'(gha_tb.m_axi_arid);
      e.line = addr_line(gha_tb.m_axi_araddr);
      fig_ar_line[e.htid] = e.line;
      fig_log.push_back(e);
    end
    if (gha_tb.m_axi_rvalid && gha_tb.m_axi_rready) begin
      e = fig_event(FIG_R);
      e.htid = int'(gha_tb.m_axi_rid);
      e.last = gha_tb.m_axi_rlast;
      if (fig_ar_line.exists(e.htid)) e.line = fig_ar_line[e.htid];
      fig_log.push_back(e);
    end
    if (gha_tb.m_axi_awvalid && gha_tb.m_axi_awready) begin
      e = fig_event(FIG_AW);
      e.htid = int'(gha_tb.m_axi_awid);
      e.line = addr_line(gha_tb.m_axi_awaddr);
      fig_log.push_back(e);
    end
    if (gha_tb.m_axi_bvalid && gha_tb.m_axi_bready) begin
      e = fig_event(FIG_B);
      e.htid = int'(gha_tb.m_axi_bid);
      fig_log.push_back(e);
    end
  end
end

function automatic void fig_clear();
  fig_log.delete();
  fig_ar_line.delete();
endfunction

// First event at or after index `from` that matches; -1 for any field
// leaves it free. Returns its index, or -1.
function automatic int fig_find(int kind, int from = 0, int opcode = -1, int node = -1, int htid = -1, int txn = -1,
                                bit match_line = 0, line_t line = '0);
  for (int i = (from < 0 ? 0 : from); i < fig_log.size(); i++) begin
    if (fig_log[i].kind != kind) continue;
    if (opcode >= 0 && fig_log[i].opcode != opcode) continue;
    if (node >= 0 && fig_log[i].node != node) continue;
    if (htid >= 0 && fig_log[i].htid != htid) continue;
    if (txn >= 0 && fig_log[i].txn != txn) continue;
    if (match_line && fig_log[i].line != line) continue;
    return i;
  end
  return -1;
endfunction

// Last matching event, -1 when none.
function automatic int fig_find_last(int kind, int opcode = -1, int node = -1, int htid = -1);
  for (int i = fig_log.size() - 1; i >= 0; i--) begin
    if (fig_log[i].kind != kind) continue;
    if (opcode >= 0 && fig_log[i].opcode != opcode) continue;
    if (node >= 0 && fig_log[i].node != node) continue;
    if (htid >= 0 && fig_log[i].htid != htid) continue;
    return i;
  end
  return -1;
endfunction

function automatic bit fig_is_stash_snoop(int index);
  return fig_log[index].kind == FIG_SNP && is_stash_snoop(5'(fig_log[index].opcode));
endfunction

// One stash traced through the log, from its request to its end.
typedef struct {
  bit found;
  longint request;
  int htid;
  int target;
  longint snoop;
  int snoop_opcode;
  bit pulled;
  longint answer;
  longint last_beat;
  longint compdata;
  longint compack;
  longint last_b;
  longint last_r;
  longint writer_comp;
} stash_trace_t;

// Trace the stash of `writer`'s last request for `line` in the log. The
// line's last beat is the later WrData beat of a write, or the last R beat
// of a StashOnce.
function automatic stash_trace_t stash_trace(int writer, line_t line);
  stash_trace_t st;
  int req;
  int snp;
  int ans;
  int index;
  st = '{default: -1};
  st.found = 0;
  st.pulled = 0;
  req = -1;
  for (int i = 0; i < fig_log.size(); i++) begin
    if (fig_log[i].kind == FIG_REQ && fig_log[i].node == writer && fig_log[i].line == line) req = i;
  end
  if (req < 0) return st;
  st.request = fig_log[req].when;
  st.target = fig_log[req].stash_tgt;
  snp = -1;
  for (int i = req; i < fig_log.size(); i++) begin
    if (fig_is_stash_snoop(i) && fig_log[i].line == line) begin
      snp = i;
      break;
    end
  end
  if (snp < 0) return st;
  st.found = 1;
  st.htid = fig_log[snp].htid;
  st.snoop = fig_log[snp].when;
  st.snoop_opcode = fig_log[snp].opcode;
  ans = fig_find(FIG_RSP_IN, snp, -1, st.target, st.htid);
  while (ans >= 0 && !(fig_log[ans].opcode == int'(`GHA_RSP_SNP_RESP) || fig_log[ans].opcode == int'(`GHA_RSP_SNP_RESP_PULL))) begin
    ans = fig_find(FIG_RSP_IN, ans + 1, -1, st.target, st.htid);
  end
  if (ans >= 0) begin
    st.answer = fig_log[ans].when;
    st.pulled = fig_log[ans].opcode == int'(`GHA_RSP_SNP_RESP_PULL);
  end
  for (int i = req; i < fig_log.size(); i++) begin
    if (fig_log[i].htid != st.htid) continue;
    case (fig_log[i].kind)
      FIG_DAT_IN: if (fig_log[i].opcode == int'(`GHA_DAT_WR_DATA) || fig_log[i].opcode == int'(`GHA_DAT_SNP_RESP_DATA))
        st.last_beat = fig_log[i].when;
      FIG_R: begin
        st.last_r = fig_log[i].when;
        if (fig_log[i].last) st.last_beat = (st.last_beat > fig_log[i].when) ? st.last_beat : fig_log[i].when;
      end
      FIG_B: if (st.last_b < 0) st.last_b = fig_log[i].when;
      FIG_DAT_OUT: if (fig_log[i].node == st.target && fig_log[i].beat == 1'b0 && st.compdata < 0) st.compdata = fig_log[i].when;
      FIG_RSP_IN: if (fig_log[i].opcode == int'(`GHA_RSP_COMP_ACK) && fig_log[i].node == st.target && st.compack < 0)
        st.compack = fig_log[i].when;
      FIG_RSP_OUT: if (fig_log[i].node == writer && fig_log[i].opcode == int'(`GHA_RSP_COMP) && st.writer_comp < 0)
        st.writer_comp = fig_log[i].when;
      default: ;
    endcase
  end
  return st;
endfunction

// A latency figure over several measurements against an upper bound. A
// measurement that could not be made counts as a miss.
function automatic void latency_figure(string name, longint values[$], int missing, longint limit);
  longint worst;
  worst = 0;
  foreach (values[i]) if (values[i] > worst) worst = values[i];
  if (values.size() == 0) begin
    $display("FIGURE %s=none cycles FAIL", name);
    tb_error($sformatf("figure %s: no measurement, %0d missing", name, missing));
    return;
  end
  note($sformatf("%s: %0d measured, %0d missing, worst %0d cycles (limit %0d)", name, values.size(), missing, worst,
                 limit));
  if (missing > 0) tb_error($sformatf("figure %s: %0d measurements missing", name, missing));
  figure(name, real'(worst), "cycles", worst <= limit && missing == 0);
endfunction

// Wait until every stash has ended at the ports and the models are idle.
task automatic wait_stashes_done(int limit = 20000);
  int waited;
  waited = 0;
  while ((port_check.stash_live.num() > 0 || !all_idle() || axi_outstanding > 0 || port_check.live.num() > 0)
         && waited < limit) begin
    wait_cycles(1);
    waited++;
  end
  if (waited >= limit) begin
    tb_error($sformatf("stashes or requests still open %0d cycles on", limit));
    dump_state();
  end
  wait_cycles(10);
endtask

// A line of the given set that no cache holds and no earlier round used.
bit fig_used_lines[line_t];

function automatic line_t fresh_line_in_set(line_t base, int set);
  line_t line;
  int index;
  index = 0;
  do begin
    line = same_set_line(base, index);
    line = line ^ line_t'(set_of(line) ^ set);
    index++;
  end while (global_state.exists(line) || fig_used_lines.exists(line) || set_of(line) != set);
  fig_used_lines[line] = 1'b1;
  return line;
endfunction

function automatic line_t fresh_random_line();
  line_t line;
  do line = line_t'({$urandom, $urandom}) & {`GHA_LINE_W{1'b1}};
  while (global_state.exists(line) || fig_used_lines.exists(line) || image.exists(line));
  fig_used_lines[line] = 1'b1;
  return line;
endfunction

// Stash snoops of the snoop log that went to a target after the
// transaction's own snoop of the same line had reached it, which happens
// when the write's snoops reach T (its bit, a broadcast or a wildcard).
function automatic int stash_snoops_after_own_snoop();
  int count;
  count = 0;
  foreach (snoop_log[i]) begin
    if (!is_stash_snoop(5'(snoop_log[i].opcode))) continue;
    for (int j = i - 1; j >= 0; j--) begin
      if (snoop_log[i].when - snoop_log[j].when > 2000) break;
      if (snoop_log[j].htid != snoop_log[i].htid || snoop_log[j].line != snoop_log[i].line) continue;
      if (is_stash_snoop(5'(snoop_log[j].opcode))) break;
      if (snoop_log[j].tgt == snoop_log[i].tgt) begin
        count++;
        break;
      end
    end
  end
  return count;
endfunction

// The lower bounds a random stash case needs before its checks mean anything.
function automatic void expect_stash_activity(string what, int min_snoops, int min_pulls, int min_declines, int min_fills);
  note($sformatf("%s: %0d stash requests, %0d stash snoops, %0d pulls, %0d declines, %0d fills checked", what,
                 stash_requests, stash_snoops, stash_pulls, stash_declines, stash_fills));
  if (stash_snoops < min_snoops) tb_error($sformatf("%s: %0d stash snoops, at least %0d needed", what, stash_snoops, min_snoops));
  if (stash_pulls < min_pulls) tb_error($sformatf("%s: %0d pulls, at least %0d needed", what, stash_pulls, min_pulls));
  if (stash_declines < min_declines) begin
    tb_error($sformatf("%s: %0d declines, at least %0d needed", what, stash_declines, min_declines));
  end
  if (stash_fills < min_fills) tb_error($sformatf("%s: %0d stash fills, at least %0d needed", what, stash_fills, min_fills));
endfunction
