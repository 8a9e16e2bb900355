// DomainExit from an offline requester, a request after DomainExit and a
// dom_req that falls before dom_ack: each with its outcome and log class
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  // The line is checked only for requests that carry one, because the
  // address of a DomainExit is ignored.
  task automatic expect_log(string what, logic [3:0] expected_class, int requester, line_t line, bit has_line);
    logic [31:0] value;
    gha_tb.u_apb.read(REG_ERR_STATUS, value);
    expect_equal({what, ": error log valid"}, value[0], 1);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal({what, ": class"}, value[3:0], expected_class);
    expect_equal({what, ": requester"}, value[7:4], requester);
    gha_tb.u_apb.read(REG_ERR_ADDR_LO, value);
    if (has_line) expect_equal({what, ": line"}, value, line[31:0]);
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h3);
  endtask

  task automatic expect_bit(string what, logic [11:0] offset, int requester, int expected);
    logic [31:0] value;
    gha_tb.u_apb.read(offset, value);
    expect_equal($sformatf("%s bit %0d", what, requester), value[requester], expected);
  endtask

  function automatic flit_t request_flit(logic [3:0] op, int src, logic [`GHA_TXN_W-1:0] txn, line_t line);
    flit_t f;
    f = '0;
    f.cls = CLS_REQ;
    f.opcode = op;
    f.src = 4'(src);
    f.txn = txn;
    f.addr = {line, 6'h0};
    return f;
  endfunction

  task automatic run();
    int offline;
    line_t line;
    logic [31:0] count_before;
    logic [31:0] value;
    offline = cfg.n_req - 1;
    cfg.online_mask[offline] = 1'b0;
    quiet_mesh(4);
    wait_ready();

    // DomainExit from a requester that is offline: dropped, REQ_OFFLINE
    line = 42'h9_0040;
    gha_tb.u_apb.read(REG_ERR_COUNT, count_before);
    mesh.rogue[CLS_REQ].push_back(request_flit(`GHA_REQ_DOMAIN_EXIT, offline, 8'd7, line));
    wait_cycles(40);
    expect_log("DomainExit while offline", `GHA_ERRC_REQ_OFFLINE, offline, line, 0);
    expect_bit("DOM_EXIT", REG_DOM_EXIT, offline, 0);
    expect_bit("DOM_ONLINE", REG_DOM_ONLINE, offline, 0);
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    expect_equal("errors counted for the offline DomainExit", value - count_before, 1);

    // dom_req falling while online: ignored, the requester is still served
    gha_tb.u_apb.read(REG_ERR_COUNT, count_before);
    cfg.online_mask[1] = 1'b0;
    wait_cycles(20);
    expect_bit("DOM_ONLINE after an early dom_req fall", REG_DOM_ONLINE, 1, 1);
    write_line(1, 42'h9_0100);
    read_line(2, 42'h9_0100);
    expect_equal("dom_ack after an early dom_req fall", dom_ack_pins[1], 1);
    cfg.online_mask[1] = 1'b1;
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    expect_equal("errors counted for the early dom_req fall", value - count_before, 0);

    // dom_req falling during an exit: the exit runs to its end
    write_line(2, 42'h9_0200);
    start_exit(2, 50);
    while (mesh.exit_on_port[2] < 0) wait_cycles(1);
    cfg.online_mask[2] = 1'b0;
    wait_cycles(20);
    expect_bit("DOM_ONLINE while exiting with dom_req low", REG_DOM_ONLINE, 2, 1);
    expect_bit("DOM_EXIT while exiting with dom_req low", REG_DOM_EXIT, 2, 1);
    wait_exit(2);
    expect_bit("DOM_ONLINE after the exit", REG_DOM_ONLINE, 2, 0);
    expect_bit("DOM_EXIT after the exit", REG_DOM_EXIT, 2, 0);
    enter_domain(2);
    read_line(2, 42'h9_0200);

    // requests after DomainExit, a second DomainExit among them: dropped,
    // REQ_OFFLINE, no credit and no answer
    line = 42'h9_0300;
    gha_tb.u_apb.read(REG_ERR_COUNT, count_before);
    clear_logs();
    start_exit(0, 50);
    while (mesh.exit_on_port[0] < 0) wait_cycles(1);
    expect_equal("credits left after DomainExit", mesh.req_credits[0] > 1, 1);
    mesh.req_credits[0]--;
    mesh.rogue[CLS_REQ].push_back(request_flit(`GHA_REQ_READ_SHARED, 0, 8'd200, line));
    wait_cycles(30);
    expect_log("ReadShared after DomainExit", `GHA_ERRC_REQ_OFFLINE, 0, line, 1);
    mesh.req_credits[0]--;
    mesh.rogue[CLS_REQ].push_back(request_flit(`GHA_REQ_DOMAIN_EXIT, 0, 8'd201, line + 1));
    wait_cycles(30);
    expect_log("second DomainExit", `GHA_ERRC_REQ_OFFLINE, 0, line + 1, 0);
    wait_exit(0);
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    expect_equal("errors counted after DomainExit", value - count_before, 2);
    expect_equal("snoops of the dropped request", snoops_seen(line), 0);
    expect_equal("memory reads of the dropped request", reads_of(line), 0);
    enter_domain(0);
    read_line(0, line);
    read_line(1, line);
    finish_test();
  endtask
endmodule
