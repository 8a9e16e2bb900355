// Cycle of each error event against its flit: ERROR in the trace, irq and the count of two errors in one cycle
`include "gha_defs.vh"

// Every sample is stored while the trace sees ERROR, so each ERROR sample
// can be set against the flits of the port log.
module gha_tb_test;
  import gha_tb_pkg::*;

  // cycles from the request on the port to the error event of a filter
  // error found at S4 and of a decision at S5
  localparam int PORT_DELAY = ERR_EVENT_DELAY;
  localparam int LOOKUP_DELAY = 4 + ERR_EVENT_DELAY;
  localparam int DECIDE_DELAY = 5 + ERR_EVENT_DELAY;
  localparam int IRQ_BOUND = 4;

  int offline;
  longint first;

  `include "gha_tb_event_capture.svh"

  function automatic longint irq_rise(longint from);
    for (longint t = from; t < dbg_samples.size(); t++) if (dbg_samples[t].irq) return t;
    return -1;
  endfunction

  function automatic flit_t rogue_response(int source, int htid);
    flit_t response;
    response = '0;
    response.cls = CLS_RSP;
    response.opcode = `GHA_RSP_SNP_RESP;
    response.src = 4'(source);
    response.htid = 7'(htid);
    return response;
  endfunction

  function automatic flit_t rogue_beat(int source, int htid);
    flit_t beat;
    beat = '0;
    beat.cls = CLS_DAT;
    beat.opcode = `GHA_DAT_SNP_RESP_DATA;
    beat.src = 4'(source);
    beat.htid = 7'(htid);
    return beat;
  endfunction

  function automatic flit_t rogue_request(int source, line_t line);
    flit_t request;
    request = '0;
    request.cls = CLS_REQ;
    request.opcode = `GHA_REQ_READ_SHARED;
    request.src = 4'(source);
    request.addr = {line, 6'h0};
    return request;
  endfunction

  // One error case, after its flits have gone out: an ERROR sample `delay`
  // cycles after each cycle with a flit of `group` or `second_group`, irq
  // within the bound of the first error, and ERR_COUNT at `errors`.
  task automatic error_case(string what, int group, int second_group, int delay, int errors);
    dbg_entry_t entries[$];
    longint seen[$];
    longint flits[$];
    longint second[$];
    longint expected[$];
    longint rise;
    logic [31:0] value;
    close_capture(entries);
    event_cycles(entries, 0, seen);
    port_cycles(group, first, entries[entries.size()-1].when, -1, flits);
    if (second_group >= 0) begin
      port_cycles(second_group, first, entries[entries.size()-1].when, -1, second);
      foreach (second[i]) if (!(second[i] inside {flits})) flits.push_back(second[i]);
      flits.sort();
    end
    foreach (flits[i]) expected.push_back(flits[i] + delay);
    expect_cycles({what, ": ERROR"}, seen, expected);
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    expect_equal({what, ": ERR_COUNT"}, value, errors);
    if (flits.size() > 0) begin
      rise = irq_rise(flits[0]);
      if (rise < 0 || rise > flits[0] + delay + IRQ_BOUND) begin
        tb_error($sformatf("%s: error of cycle %0d, irq rose in cycle %0d", what, flits[0] + delay, rise));
      end else begin
        note($sformatf("%s: irq rose %0d cycles after the error", what, rise - flits[0] - delay));
      end
    end
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h103);
    gha_tb.u_apb.write(REG_INT_STATUS, INT_ALL_MASK);
    wait_cycles(8);
  endtask

  // Errors found at the ports, alone and two in one cycle, and one found by an op
  task automatic error_cases();
    line_t line;
    gha_tb.u_apb.write(REG_INT_ENABLE, INT_ALL_MASK);
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h103);
    gha_tb.u_apb.write(REG_INT_STATUS, INT_ALL_MASK);

    open_capture(`GHA_PRB_RSP_IN, `GHA_EVT_ERROR, `GHA_EVT_SNP_RESP);
    mesh.rogue[CLS_RSP].push_back(rogue_response(1, first_shared_htid() + 2));
    error_case("unexpected SnpResp", `GHA_PRB_RSP_IN, -1, PORT_DELAY, 1);

    open_capture(`GHA_PRB_DAT_IN, `GHA_EVT_ERROR, `GHA_EVT_CYCLE);
    mesh.rogue[CLS_DAT].push_back(rogue_beat(2, first_shared_htid() + 3));
    error_case("unexpected data beat", `GHA_PRB_DAT_IN, -1, PORT_DELAY, 1);

    open_capture(`GHA_PRB_RSP_IN, `GHA_EVT_ERROR, `GHA_EVT_CYCLE);
    mesh.rogue[CLS_RSP].push_back(rogue_response(1, first_shared_htid() + 2));
    mesh.rogue[CLS_DAT].push_back(rogue_beat(2, first_shared_htid() + 4));
    error_case("SnpResp and data beat in one cycle", `GHA_PRB_RSP_IN, `GHA_PRB_DAT_IN, PORT_DELAY, 2);

    open_capture(`GHA_PRB_REQ_IN, `GHA_EVT_ERROR, `GHA_EVT_REQ_ACCEPT);
    mesh.rogue[CLS_REQ].push_back(rogue_request(offline, 42'h3_1000));
    error_case("request from an offline requester", `GHA_PRB_REQ_IN, -1, PORT_DELAY, 1);

    // two error beats of one read, a cycle apart or more
    line = 42'h1A6_0000_0440;
    mem_read_err[line] = `GHA_AXI_RESP_SLVERR;
    unchecked[line] = 1'b1;
    open_capture(`GHA_PRB_AXI_R, `GHA_EVT_ERROR, `GHA_EVT_AXI_R_BEAT);
    read_line(1, line);
    error_case("read with SLVERR on both beats", `GHA_PRB_AXI_R, -1, PORT_DELAY, 2);
    mem_read_err.delete(line);

    // a write with SLVERR in its B
    line = 42'h1A6_0000_0480;
    mem_write_err[line] = `GHA_AXI_RESP_SLVERR;
    unchecked[line] = 1'b1;
    open_capture(`GHA_PRB_AXI_B, `GHA_EVT_ERROR, `GHA_EVT_AXI_B);
    do_write_unique(2, line, 1);
    wait_line(2, line);
    wait_memory_quiet(50);
    error_case("write with SLVERR", `GHA_PRB_AXI_B, -1, PORT_DELAY, 1);
    mem_write_err.delete(line);

    // an illegal opcode, found by its op at S5
    line = 42'h3_1040;
    open_capture(`GHA_PRB_REQ_IN, `GHA_EVT_ERROR, `GHA_EVT_REQ_ACCEPT);
    while (!caches[1].raw_request(5'h1E, line)) wait_cycles(1);
    wait_line(1, line);
    error_case("illegal opcode", `GHA_PRB_REQ_IN, -1, DECIDE_DELAY, 1);

    // a single-bit snoop filter error, found by the next op of the set
    line = 42'h3_2080;
    read_line(1, line);
    sf_wildcard_sets[set_of(line)] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set_of(line), 0, 0));
    evict_line(1, line);
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h103);
    gha_tb.u_apb.write(REG_INT_STATUS, INT_ALL_MASK);
    open_capture(`GHA_PRB_REQ_IN, `GHA_EVT_ERROR, `GHA_EVT_ECC_CORRECTED);
    read_line(2, line);
    error_case("corrected snoop filter error", `GHA_PRB_REQ_IN, -1, LOOKUP_DELAY, 1);
    sf_wildcard_sets.delete(set_of(line));

    write_line(1, 42'h1A6_0000_0440);
    write_line(1, 42'h1A6_0000_0480);
    gha_tb.u_apb.write(REG_INT_ENABLE, INT_ENABLE_RESET);
  endtask

  task automatic run();
    quiet_mesh(4);
    cfg.capacity = 1000;
    offline = cfg.n_req - 1;
    cfg.online_mask[offline] = 1'b0;
    wait_ready();
    error_cases();
    finish_test();
  endtask
endmodule
