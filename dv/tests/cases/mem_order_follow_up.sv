// A request waiting only for the B of its line's write: its first message leaves within 16 cycles of that B
`include "gha_defs.vh"

// The first request writes memory with a late B, and the second arrives
// while that B is out. The second request's first message (its AR, snoop
// or DBIDResp) must follow the B by 1 to 16 cycles. The memory model checks
// in every test that no access of a line starts in the cycle of the last
// handshake of the one before.
module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int B_LATENCY = 300;
  localparam int FOLLOW_BOUND = MEM_FOLLOW_BOUND;

  // port cycle of the B of `line` after `from`
  function automatic longint b_cycle(line_t line, longint from);
    logic [6:0] id;
    bit known;
    known = 0;
    for (longint t = from; t < dbg_samples.size(); t++) begin
      logic [63:0] aw;
      logic [63:0] b;
      aw = dbg_samples[t].group[`GHA_PRB_AXI_AW];
      b  = dbg_samples[t].group[`GHA_PRB_AXI_B];
      if (aw[`GHA_LANE_VALID] && aw[`GHA_LANE_LINE] == line) begin
        id = aw[`GHA_LANE_HTID];
        known = 1;
      end
      if (known && b[`GHA_LANE_VALID] && b[`GHA_LANE_HTID] == id) return t;
    end
    return -1;
  endfunction

  // first cycle after `from` with the second request's first message: an
  // AR or a snoop of the line, or a DBIDResp to the requester
  function automatic longint first_message(line_t line, int requester, longint from);
    for (longint t = from; t < dbg_samples.size(); t++) begin
      logic [63:0] ar;
      logic [63:0] snoop;
      logic [63:0] response;
      ar = dbg_samples[t].group[`GHA_PRB_AXI_AR];
      snoop = dbg_samples[t].group[`GHA_PRB_SNP_OUT];
      response = dbg_samples[t].group[`GHA_PRB_RSP_OUT];
      if (ar[`GHA_LANE_VALID] && ar[`GHA_LANE_LINE] == line) return t;
      if (snoop[`GHA_LANE_VALID] && snoop[`GHA_LANE_LINE] == line) return t;
      if (response[`GHA_LANE_VALID] && response[`GHA_LANE_NODE] == requester
          && response[`GHA_LANE_OPCODE] == `GHA_RSP_DBID)
        return t;
    end
    return -1;
  endfunction

  task automatic behind_write(string what, line_t line, int first, int second, bit second_store,
                              bit second_write_unique, bit write_back);
    longint from;
    longint b_at;
    longint next_at;
    int waited;
    from = gha_tb.u_dbg.now();
    if (write_back) do_evict(first, line);
    else do_write_unique(first, line, 1);
    waited = 0;
    while (writes_of(
        line
    ) == 0 && waited < 5000) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(20);
    if (second_write_unique) do_write_unique(second, line, 1);
    else if (second_store) do_store(second, line);
    else do_load(second, line);
    wait_line(first, line, 5 * B_LATENCY);
    wait_line(second, line, 5 * B_LATENCY);
    b_at = b_cycle(line, from);
    if (b_at < 0) begin
      tb_error($sformatf("%s: no B for the line", what));
      return;
    end
    if (arrival_seen(line, second, from) > b_at) tb_error($sformatf("%s: the second request came after the B", what));
    next_at = first_message(line, second, b_at);
    if (next_at <= b_at || next_at > b_at + FOLLOW_BOUND) begin
      tb_error($sformatf("%s: B in cycle %0d, the next request's first message in cycle %0d", what, b_at, next_at));
    end else begin
      note($sformatf("%s: first message %0d cycles after the B", what, next_at - b_at));
    end
  endtask

  // port cycle of the request of `requester` for `line` after `from`
  function automatic longint arrival_seen(line_t line, int requester, longint from);
    for (longint t = from; t < dbg_samples.size(); t++) begin
      logic [63:0] request;
      request = dbg_samples[t].group[`GHA_PRB_REQ_IN];
      if (request[`GHA_LANE_VALID] && request[`GHA_LANE_LINE] == line && request[`GHA_LANE_NODE] == requester) return t;
    end
    return -1;
  endfunction

  task automatic run();
    line_t line;
    int gaps;
    quiet_mesh(4);
    wait_ready();
    gha_tb.u_axi.write_latency = B_LATENCY;
    gha_tb.u_axi.latency_jitter = 0;

    line = 42'h5_4100;
    write_line(1, line);
    behind_write("WriteBack, then ReadShared", line, 1, 2, 0, 0, 1);
    line++;
    write_line(1, line);
    behind_write("WriteBack, then ReadUnique", line, 1, 2, 1, 0, 1);
    line++;
    write_line(1, line);
    behind_write("WriteBack, then WriteUniqueFull", line, 1, 3 % cfg.n_req, 0, 1, 1);
    line++;
    behind_write("WriteUniqueFull, then ReadShared", line, 0, 2, 0, 0, 0);
    line++;
    read_line(3 % cfg.n_req, line);
    behind_write("WriteUniqueFull over a sharer, then ReadUnique", line, 0, 2, 1, 0, 0);

    // no access of a line started in the cycle in which the one before ended
    gaps = 0;
    foreach (gha_tb.u_axi.follow_ups[i]) begin
      if (gha_tb.u_axi.follow_ups[i].gap < 1) begin
        tb_error($sformatf(
                 "line %h: access %0d cycles after the one before",
                 gha_tb.u_axi.follow_ups[i].line,
                 gha_tb.u_axi.follow_ups[i].gap
                 ));
      end
      gaps++;
    end
    if (gaps == 0) tb_error("no line was accessed twice");
    finish_test();
  endtask
endmodule
