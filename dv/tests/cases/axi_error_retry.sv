// AXI read errors for a miss that waits for a retry, with the R beats returning before, at and after its way
`include "gha_defs.vh"

// Every way of the set is reserved by an earlier miss whose recall waits on
// a slow owner, so the miss under test sends its AR and then waits for a
// retry. Its recall snoop is the first sign that the retry found a way, and
// the memory latency moves the erroneous R beats across that point.
module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int SLOW_ANSWER = 200;
  localparam int OWNER = 0;
  localparam int FILLER = 1;
  localparam int MISSER = 2;
  localparam int READER = 3;
  localparam int NEAR = 4;

  typedef struct {
    longint when;
    logic beat;
    logic poison;
    logic [1:0] err;
    logic [2:0] state;
  } beat_record_t;

  // ports of the miss under test
  bit watching;
  line_t watched_line;
  bit ar_seen;
  longint ar_when;
  logic [`GHA_HTID_W-1:0] ar_id;
  longint r_when[$];
  beat_record_t comp_beats[$];

  always @(posedge gha_tb.clk) begin
    if (gha_tb.rst_n && watching) begin
      if (gha_tb.m_axi_arvalid && gha_tb.m_axi_arready
          && gha_tb.m_axi_araddr[`GHA_ADDR_W-1:`GHA_OFFSET_W] == watched_line) begin
        if (ar_seen) tb_error($sformatf("line %h read from memory twice", watched_line));
        ar_seen = 1;
        ar_when = cycle;
        ar_id = gha_tb.m_axi_arid;
      end
      if (ar_seen && gha_tb.m_axi_rvalid && gha_tb.m_axi_rready && gha_tb.m_axi_rid == ar_id && r_when.size() < 2) begin
        r_when.push_back(cycle);
      end
      if (gha_tb.m_dat_valid && gha_tb.m_dat_opcode == `GHA_DAT_COMP_DATA && gha_tb.m_dat_tgt == MISSER) begin
        comp_beats.push_back('{when: cycle, beat: gha_tb.m_dat_beat, poison: gha_tb.m_dat_poison,
                               err: gha_tb.m_dat_err, state: gha_tb.m_dat_state});
      end
    end
  end

  task automatic expect_reg(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] value;
    gha_tb.u_apb.read(addr, value);
    if (value !== expected) tb_error($sformatf("%s: register %h read %h, expected %h", what, addr, value, expected));
  endtask

  task automatic clear_error_log();
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h103);
    gha_tb.u_apb.write(REG_INT_STATUS, INT_ALL_MASK);
  endtask

  // One miss with a read error behind a full set of reserved ways. Returns
  // the cycle of its last R beat relative to its recall snoop.
  task automatic run_case(int index, int latency, output longint position, output longint gap);
    int ways;
    string tag;
    line_t base;
    line_t line;
    line_data_t memory_before;
    longint recall_when;
    bit seen[2];
    ways = reg_ways();
    tag = $sformatf("latency %0d", latency);
    base = line_t'(index + 1) << 24;
    line = same_set_line(base, 2 * ways);
    position = 0;
    gap = 0;

    // the owner holds every way of the set
    gha_tb.u_axi.read_latency = 20;
    for (int i = 0; i < ways; i++) read_line(OWNER, same_set_line(base, i));

    // One miss for each way, each recall held up by the slow owner. We delay
    // the owner's answers rather than its snoops, because a delayed snoop
    // keeps its mesh credit and only as many recalls start as there are credits.
    mesh.home_extra_lat[CLS_RSP][OWNER] = SLOW_ANSWER;
    clear_logs();
    for (int k = 0; k < ways; k++) do_load(FILLER, same_set_line(base, ways + k));
    for (int i = 0; i < ways; i++) begin
      while (snoops_seen(same_set_line(base, i), `GHA_SNP_CLEAN_INV, OWNER) == 0) wait_cycles(1);
    end
    while (gha_tb.u_axi.reads_in_flight > 0) wait_cycles(1);

    // the miss under test, with SLVERR on both beats
    memory_before = mem_read_line(line);
    mem_read_err[line] = `GHA_AXI_RESP_SLVERR;
    unchecked[line] = 1'b1;
    clear_error_log();
    gha_tb.u_axi.read_latency = latency;
    watched_line = line;
    ar_seen = 0;
    r_when.delete();
    comp_beats.delete();
    watching = 1;
    read_line(MISSER, line);
    watching = 0;
    mesh.home_extra_lat[CLS_RSP][OWNER] = 0;
    wait_idle();
    wait_memory_quiet(20);

    // the miss waited for a retry after its read had left
    recall_when = -1;
    foreach (snoop_log[k]) begin
      if (snoop_log[k].opcode != `GHA_SNP_CLEAN_INV || snoop_log[k].tgt != FILLER || recall_when >= 0) continue;
      recall_when = snoop_log[k].when;
    end
    if (!ar_seen || r_when.size() != 2 || recall_when < 0) begin
      tb_error($sformatf("%s: AR %0d, R beats %0d, recall snoop %0d", tag, ar_seen, r_when.size(), recall_when));
      return;
    end
    if (recall_when - ar_when < SLOW_ANSWER / 2) begin
      tb_error($sformatf("%s: AR in cycle %0d and recall snoop in cycle %0d, so the miss did not wait for a way", tag, ar_when,
                         recall_when));
    end
    position = r_when[1] - recall_when;
    gap = recall_when - ar_when;

    // both CompData beats poisoned with err DATA
    expect_equal($sformatf("%s: CompData beats", tag), comp_beats.size(), 2);
    seen = '{0, 0};
    foreach (comp_beats[b]) begin
      if (seen[comp_beats[b].beat]) tb_error($sformatf("%s: CompData beat %0d twice", tag, comp_beats[b].beat));
      seen[comp_beats[b].beat] = 1;
      if (comp_beats[b].poison !== 1'b1 || comp_beats[b].err !== `GHA_ERR_DATA) begin
        tb_error($sformatf("%s: CompData beat %0d in cycle %0d has poison %0d err %0d, expected poison 1 err DATA %s", tag,
                           comp_beats[b].beat, comp_beats[b].when, comp_beats[b].poison, comp_beats[b].err,
                           $sformatf("(R beats in cycles %0d and %0d, recall snoop in cycle %0d)", r_when[0], r_when[1],
                                     recall_when)));
      end
      expect_equal($sformatf("%s: CompData beat %0d grant", tag, comp_beats[b].beat), comp_beats[b].state, `GHA_ST_E);
    end
    expect_state(MISSER, line, `GHA_ST_E);

    // two AXI_READ events, the first one captured
    expect_reg(REG_ERR_STATUS, 32'h3, {tag, ": ERR_STATUS"});
    expect_reg(REG_ERR_INFO, {24'h0, 4'(MISSER), ERRC_AXI_READ}, {tag, ": ERR_INFO"});
    expect_reg(REG_ERR_ADDR_LO, line[31:0], {tag, ": ERR_ADDR_LO"});
    expect_reg(REG_ERR_ADDR_HI, 32'(line[41:32]), {tag, ": ERR_ADDR_HI"});
    expect_reg(REG_ERR_COUNT, 32'd2, {tag, ": ERR_COUNT"});
    clear_error_log();

    // memory is untouched, and a later read sees it
    evict_line(MISSER, line);
    mem_read_err.delete(line);
    unchecked.delete(line);
    gha_tb.u_axi.read_latency = 20;
    read_line(READER, line);
    expect_equal($sformatf("%s: memory writes of the line", tag), writes_of(line), 0);
    expect_equal($sformatf("%s: memory reads of the line", tag), reads_of(line), 2);
    expect_equal($sformatf("%s: later read err", tag), last_done(READER, line).err, `GHA_ERR_OK);
    expect_equal($sformatf("%s: later read poison", tag), last_done(READER, line).poison, 0);
    if (mem_read_line(line) !== memory_before) tb_error($sformatf("%s: memory of line %h changed", tag, line));
    if (caches[READER].data[line] !== memory_before) tb_error($sformatf("%s: later read of line %h differs from memory", tag, line));

    // leave the caches empty
    for (int i = 0; i <= 2 * ways; i++) begin
      for (int r = 0; r < cfg.n_req; r++) begin
        if (caches[r].get_state(same_set_line(base, i)) != `GHA_ST_I) evict_line(r, same_set_line(base, i));
      end
    end
    wait_idle();
  endtask

  task automatic run();
    int cases;
    int early;
    int near;
    int after;
    int index;
    longint position;
    longint gap;
    int latencies[$];
    quiet_mesh(3);
    cfg.capacity = 1000;
    cfg.miss_queue = 2 * reg_ways();
    gha_tb.u_axi.latency_jitter = 0;
    wait_ready();

    // The first case finds how long the miss waits, and the sweep is
    // centred on that wait.
    index = 0;
    run_case(index++, 0, position, gap);
    note($sformatf("miss waits %0d cycles from its AR to its recall snoop", gap));
    latencies.push_back(0);
    latencies.push_back(10);
    for (longint l = gap - 40; l <= gap + 40; l += 2) if (l > 10) latencies.push_back(int'(l));
    latencies.push_back(int'(gap) + 120);

    cases = 0;
    early = 0;
    near = 0;
    after = 0;
    foreach (latencies[i]) begin
      run_case(index++, latencies[i], position, gap);
      if (position < -NEAR) early++;
      else if (position > NEAR) after++;
      else near++;
      cases++;
    end
    note($sformatf("%0d misses: last R beat before the recall snoop %0d, within %0d cycles %0d, after %0d",
                   cases, early, NEAR, near, after));
    if (early == 0 || near == 0 || after == 0) tb_error("the sweep does not reach every side of the retry");
    gha_tb.u_axi.read_latency = 20;
    finish_test();
  endtask
endmodule
