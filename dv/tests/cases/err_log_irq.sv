// Error log and interrupts: first-error capture, overflow, W1C, enables and irq, with the protocol classes
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  logic [31:0] count_expected;

  function automatic flit_t request_flit(logic [3:0] op, int src, line_t line);
    flit_t f;
    f = '0;
    f.cls = CLS_REQ;
    f.opcode = op;
    f.src = 4'(src);
    f.txn = 8'hE5;
    f.addr = {line, 6'h0};
    return f;
  endfunction

  function automatic flit_t response_flit(logic [1:0] cls, logic [3:0] op, int src, int htid);
    flit_t f;
    f = '0;
    f.cls = cls;
    f.opcode = op;
    f.src = 4'(src);
    f.htid = 7'(htid);
    return f;
  endfunction

  task automatic expect_reg(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] value;
    gha_tb.u_apb.read(addr, value);
    if (value !== expected) tb_error($sformatf("%s: %h read %h, expected %h", what, addr, value, expected));
  endtask

  // The captured fields of a class with a requester and a line
  task automatic expect_capture(string what, logic [3:0] error_class, int requester, line_t line, bit has_line = 1);
    logic [31:0] value;
    expect_reg(REG_ERR_INFO, {24'h0, 4'(requester), error_class}, {what, ": ERR_INFO"});
    expect_reg(REG_ERR_SET, 32'h0, {what, ": ERR_SET"});
    if (has_line) begin
      expect_reg(REG_ERR_ADDR_LO, line[31:0], {what, ": ERR_ADDR_LO"});
      expect_reg(REG_ERR_ADDR_HI, 32'(line[41:32]), {what, ": ERR_ADDR_HI"});
    end
    expect_reg(REG_ERR_COUNT, count_expected, {what, ": ERR_COUNT"});
  endtask

  task automatic clear_log();
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h3);
    gha_tb.u_apb.write(REG_INT_STATUS, INT_ALL_MASK);
  endtask

  function automatic longint irq_level_from(longint from, bit level);
    for (longint t = from; t < dbg_samples.size(); t++) if (dbg_samples[t].irq == level) return t;
    return -1;
  endfunction

  task automatic run();
    int offline;
    longint irq_at;
    longint done_at;
    line_t line;
    logic [31:0] value;
    offline = cfg.n_req - 1;
    cfg.online_mask[offline] = 1'b0;
    quiet_mesh(4);
    wait_ready();
    count_expected = 0;
    expect_reg(REG_ERR_STATUS, 32'h0, "log empty after reset");

    // first error: a request from the offline requester, captured with its line
    line = 42'h2AB_1234_5040;
    mesh.rogue[CLS_REQ].push_back(request_flit(`GHA_REQ_READ_SHARED, offline, line));
    wait_cycles(30);
    count_expected++;
    expect_reg(REG_ERR_STATUS, 32'h1, "REQ_OFFLINE: VALID");
    expect_capture("REQ_OFFLINE", ERRC_REQ_OFFLINE, offline, line);
    expect_reg(REG_INT_RAW, 32'h8, "REQ_OFFLINE: INT_RAW");
    expect_reg(REG_INT_STATUS, 32'h0, "REQ_OFFLINE: INT_STATUS at reset enables");
    expect_equal("irq with PROTOCOL_ERROR not enabled", gha_tb.irq, 0);
    expect_equal("no credit for the offline requester", credit_pulses(offline, 0), 0);

    // a second error is counted, sets OVERFLOW and ERR_OVERFLOW, and changes no captured field
    clear_logs();
    while (!caches[1].raw_request(5'h1F, 42'h7_0080)) wait_cycles(1);
    wait_line(1, 42'h7_0080);
    count_expected++;
    expect_equal("ILLEGAL_OPCODE: err", last_done(1, 42'h7_0080).err, `GHA_ERR_PROTOCOL);
    expect_reg(REG_ERR_STATUS, 32'h3, "second error: VALID and OVERFLOW");
    expect_capture("second error", ERRC_REQ_OFFLINE, offline, line);
    expect_reg(REG_INT_RAW, 32'h108, "second error: INT_RAW");

    // enables: INT_STATUS is RAW AND ENABLE, and irq follows it
    gha_tb.u_apb.write(REG_INT_ENABLE, 32'h8);
    wait_cycles(4);
    expect_reg(REG_INT_STATUS, 32'h8, "PROTOCOL_ERROR enabled");
    expect_equal("irq with PROTOCOL_ERROR enabled", gha_tb.irq, 1);
    gha_tb.u_apb.write(REG_INT_ENABLE, 32'h108);
    expect_reg(REG_INT_STATUS, 32'h108, "ERR_OVERFLOW enabled too");
    gha_tb.u_apb.write(REG_INT_STATUS, 32'h8);
    expect_reg(REG_INT_RAW, 32'h100, "W1C of PROTOCOL_ERROR");
    wait_cycles(6);
    expect_equal("irq held by ERR_OVERFLOW", gha_tb.irq, 1);
    gha_tb.u_apb.write(REG_INT_STATUS, 32'h100);
    done_at = gha_tb.u_dbg.now();
    wait_cycles(8);
    irq_at = irq_level_from(done_at, 0);
    if (irq_at < 0 || irq_at > done_at + 4) begin
      tb_error($sformatf("irq fell in cycle %0d after the W1C completing in cycle %0d, expected within 4", irq_at,
                         done_at));
    end
    expect_reg(REG_ERR_STATUS, 32'h3, "W1C of INT_STATUS leaves ERR_STATUS");

    // W1C of VALID alone opens the log and zeroes the captured fields, OVERFLOW stays
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h1);
    expect_reg(REG_ERR_STATUS, 32'h2, "VALID cleared alone");
    expect_reg(REG_ERR_INFO, 32'h0, "ERR_INFO zeroed");
    expect_reg(REG_ERR_ADDR_LO, 32'h0, "ERR_ADDR_LO zeroed");
    expect_reg(REG_ERR_ADDR_HI, 32'h0, "ERR_ADDR_HI zeroed");
    expect_reg(REG_ERR_COUNT, count_expected, "ERR_COUNT kept");

    // next error captured: an unexpected data beat
    gha_tb.u_apb.write(REG_INT_ENABLE, INT_ALL_MASK);
    mesh.rogue[CLS_DAT].push_back(response_flit(CLS_DAT, `GHA_DAT_SNP_RESP_DATA, 2, first_shared_htid() + 3));
    wait_cycles(30);
    count_expected++;
    expect_equal("irq for UNEXPECTED_DAT with every source enabled", gha_tb.irq, 1);
    expect_reg(REG_ERR_STATUS, 32'h3, "UNEXPECTED_DAT: VALID, OVERFLOW kept");
    expect_capture("UNEXPECTED_DAT", ERRC_UNEXPECTED_DAT, 2, 0, 0);
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h2);
    expect_reg(REG_ERR_STATUS, 32'h1, "OVERFLOW cleared alone");
    expect_reg(REG_ERR_INFO, {24'h0, 4'h2, ERRC_UNEXPECTED_DAT}, "capture kept by W1C of OVERFLOW");

    // count clear
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h100);
    count_expected = 0;
    expect_reg(REG_ERR_COUNT, 32'h0, "ERR_COUNT after COUNT_CLR");
    expect_reg(REG_ERR_STATUS, 32'h1, "COUNT_CLR leaves VALID");
    clear_log();

    // unexpected response: a CompAck nobody waits for
    mesh.rogue[CLS_RSP].push_back(response_flit(CLS_RSP, `GHA_RSP_COMP_ACK, 1, first_shared_htid() + 5));
    wait_cycles(30);
    count_expected++;
    expect_reg(REG_ERR_STATUS, 32'h1, "UNEXPECTED_RSP: VALID");
    expect_capture("UNEXPECTED_RSP", ERRC_UNEXPECTED_RSP, 1, 0, 0);
    expect_reg(REG_INT_RAW, 32'h8, "UNEXPECTED_RSP: INT_RAW");
    clear_log();

    // read from the recorded owner
    line = 42'h3FF_0000_40C0;
    write_line(1, line);
    while (!caches[1].raw_request(`GHA_REQ_READ_UNIQUE, line)) wait_cycles(1);
    wait_line(1, line);
    count_expected++;
    expect_equal("READ_FROM_OWNER: err", last_done(1, line).err, `GHA_ERR_PROTOCOL);
    expect_reg(REG_ERR_STATUS, 32'h1, "READ_FROM_OWNER: VALID");
    expect_capture("READ_FROM_OWNER", ERRC_READ_FROM_OWNER, 1, line);
    clear_log();

    // a request beyond the credits: throttle requester 0 to no credit
    // returns, spend its four, then send one more
    gha_tb.u_apb.write(REG_WI_THROTTLE, 32'h0000_0001);
    for (int i = 0; i < 4; i++) read_line(0, 42'h6_0100 + line_t'(i));
    wait_cycles(20);
    expect_equal("credits of requester 0 under a zero limit", mesh.req_credits[0], 0);
    line = 42'h1C0_0000_5100;
    mesh.rogue[CLS_REQ].push_back(request_flit(`GHA_REQ_READ_SHARED, 0, line));
    wait_cycles(30);
    count_expected++;
    expect_reg(REG_ERR_STATUS, 32'h1, "REQ_CREDIT: VALID");
    expect_capture("REQ_CREDIT", ERRC_REQ_CREDIT, 0, line);
    expect_reg(REG_INT_RAW, 32'h8, "REQ_CREDIT: INT_RAW");
    expect_equal("REQ_CREDIT: no snoop or read of the dropped request", snoops_seen(line) + reads_of(line), 0);
    gha_tb.u_apb.write(REG_WI_THROTTLE, WI_THROTTLE_RESET);
    wait_cycles(30);
    expect_equal("credits of requester 0 after the throttle", mesh.req_credits[0], `GHA_REQ_CREDITS);
    clear_log();

    // every interrupt bit off, the log empty
    wait_cycles(6);
    expect_equal("irq at the end", gha_tb.irq, 0);
    expect_reg(REG_ERR_STATUS, 32'h0, "log empty at the end");
    read_line(2, 42'h6_0100);
    finish_test();
  endtask
endmodule
