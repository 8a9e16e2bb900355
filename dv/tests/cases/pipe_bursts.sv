// Request bursts on one set, one bank, one line and a full set, checked by the models and bounded by the counters
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int C_REQ_ACCEPT = 0;
  localparam int C_OP_ISSUE = 1;
  localparam int C_BANK_BLOCK = 2;
  localparam int C_CHAIN_APPEND = 3;
  localparam int C_HANDOFF = 4;
  localparam int C_SF_HIT = 5;
  localparam int C_SF_MISS = 6;
  localparam int C_SF_VICTIM = 7;
  localparam int C_RECALL = 8;
  localparam int C_CYCLE = 9;

  int selection[10] = '{EVT_REQ_ACCEPT, EVT_OP_ISSUE, EVT_BANK_BLOCK, EVT_CHAIN_APPEND, EVT_HANDOFF, EVT_SF_HIT,
                        EVT_SF_MISS, EVT_SF_VICTIM, EVT_RECALL, EVT_CYCLE};

  function automatic void expect_at_most(string what, longint seen, longint limit);
    if (seen > limit) tb_error($sformatf("%s: %0d, expected at most %0d", what, seen, limit));
  endfunction

  // Bounds that hold over any stretch that starts and ends idle
  task automatic check_bounds(string what, int requests);
    logic [31:0] count[10];
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h1);
    for (int n = 0; n < 10; n++) gha_tb.u_apb.read(reg_evc_lo(n), count[n]);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h2);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h0);
    note($sformatf("%s: accepted %0d ops %0d bank blocks %0d appends %0d handoffs %0d hits %0d misses %0d victims %0d recalls %0d",
                   what, count[C_REQ_ACCEPT], count[C_OP_ISSUE], count[C_BANK_BLOCK], count[C_CHAIN_APPEND],
                   count[C_HANDOFF], count[C_SF_HIT], count[C_SF_MISS], count[C_SF_VICTIM], count[C_RECALL]));
    if (count[C_REQ_ACCEPT] < requests) begin
      tb_error($sformatf("%s: %0d requests accepted, at least %0d sent", what, count[C_REQ_ACCEPT], requests));
    end
    expect_at_most({what, ": REQ_ACCEPT against OP_ISSUE"}, count[C_REQ_ACCEPT], count[C_OP_ISSUE]);
    expect_at_most({what, ": SF_HIT plus SF_MISS against OP_ISSUE"}, count[C_SF_HIT] + count[C_SF_MISS],
                   count[C_OP_ISSUE]);
    expect_at_most({what, ": CHAIN_APPEND against REQ_ACCEPT"}, count[C_CHAIN_APPEND], count[C_REQ_ACCEPT]);
    expect_at_most({what, ": HANDOFF against OP_ISSUE"}, count[C_HANDOFF], count[C_OP_ISSUE]);
    expect_at_most({what, ": SF_VICTIM against SF_MISS"}, count[C_SF_VICTIM], count[C_SF_MISS]);
    expect_at_most({what, ": BANK_BLOCK against CYCLE"}, count[C_BANK_BLOCK], count[C_CYCLE]);
  endtask

  // Every requester hands its request to the mesh in the same cycle
  task automatic burst(line_t lines[$], bit stores);
    foreach (lines[i]) begin
      int cache;
      cache = i % cfg.n_req;
      if (stores) void'(caches[cache].store(lines[i]));
      else void'(caches[cache].load(lines[i]));
    end
    wait_idle();
    wait_memory_quiet(50);
  endtask

  task automatic run();
    line_t lines[$];
    line_t base;
    int ways;
    ways = reg_ways();
    quiet_mesh(2);
    cfg.capacity = 1000;
    cfg.evict_buffers = 4;
    wait_ready();
    for (int n = 0; n < 10; n++) gha_tb.u_apb.write(reg_evc_sel(n), 32'(selection[n]));
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h2);

    // one set, different lines, a request a cycle
    base = 42'h6_1000;
    lines.delete();
    for (int i = 0; i < cfg.n_req; i++) lines.push_back(same_set_line(base, i));
    burst(lines, 0);
    burst(lines, 1);
    check_bounds("one set", cfg.n_req);

    // one bank, different sets: line addresses 4 apart in the low bits
    base = 42'h6_2000;
    lines.delete();
    for (int i = 0; i < cfg.n_req; i++) lines.push_back(base + line_t'(4 * i));
    burst(lines, 1);
    burst(lines, 0);
    check_bounds("one bank", cfg.n_req);

    // one line from every requester: a chain of reads, then of stores
    base = 42'h6_3000;
    lines.delete();
    for (int i = 0; i < cfg.n_req; i++) lines.push_back(base);
    burst(lines, 0);
    burst(lines, 1);
    check_bounds("one line", cfg.n_req);

    // more lines than ways into one set at once, so that misses wait for victims
    base = 42'h6_4000;
    lines.delete();
    for (int i = 0; i < ways + cfg.n_req; i++) lines.push_back(same_set_line(base, i));
    for (int round = 0; round * cfg.n_req < lines.size(); round++) begin
      line_t group[$];
      for (int i = round * cfg.n_req; i < (round + 1) * cfg.n_req && i < lines.size(); i++) group.push_back(lines[i]);
      burst(group, round % 2);
    end
    check_bounds("full set", ways + cfg.n_req);

    // the same full set read back by every requester, hits and recalls mixed
    lines.delete();
    for (int i = 0; i < ways + cfg.n_req; i++) lines.push_back(same_set_line(base, (i * 7) % (ways + cfg.n_req)));
    for (int round = 0; round * cfg.n_req < lines.size(); round++) begin
      line_t group[$];
      for (int i = round * cfg.n_req; i < (round + 1) * cfg.n_req && i < lines.size(); i++) group.push_back(lines[i]);
      burst(group, 0);
    end
    check_bounds("full set read back", 1);
    finish_test();
  endtask
endmodule
