// Illegal opcodes: Comp with err PROTOCOL, logged; DomainExit: a clean Comp
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic check_log(logic [3:0] expected_class, int requester);
    logic [31:0] value;
    gha_tb.u_apb.read(REG_ERR_STATUS, value);
    expect_equal("error log valid", value[0], 1);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal("error class", value[3:0], expected_class);
    expect_equal("error requester", value[7:4], requester);
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h3);
    gha_tb.u_apb.read(REG_ERR_STATUS, value);
    expect_equal("error log cleared", value[0], 0);
  endtask

  task automatic run();
    line_t line;
    logic [31:0] value;
    line = 42'h8_01c0;
    quiet_mesh(4);
    wait_ready();

    gha_tb.u_apb.read(REG_ID, value);
    expect_equal("ID", value, ID_VALUE);
    gha_tb.u_apb.write(REG_INT_ENABLE, 32'h1ff);

    // illegal opcode
    clear_logs();
    while (!caches[1].raw_request(5'h1E, line)) wait_cycles(1);
    wait_line(1, line);
    expect_equal("illegal opcode: err", last_done(1, line).err, `GHA_ERR_PROTOCOL);
    expect_equal("illegal opcode: snoops", snoops_seen(line), 0);
    check_log(ERRC_ILLEGAL_OPCODE, 1);
    gha_tb.u_apb.read(REG_INT_RAW, value);
    expect_equal("protocol error interrupt", value[INT_PROTOCOL_ERROR], 1);
    expect_equal("irq", gha_tb.irq, 1);
    gha_tb.u_apb.write(REG_INT_STATUS, 32'h1ff);
    wait_cycles(6);
    expect_equal("irq after clear", gha_tb.irq, 0);

    // normal traffic goes on
    write_line(1, line);
    read_line(2, line);

    // DomainExit is no error: the requester leaves the domain
    exit_domain(3);
    gha_tb.u_apb.read(REG_DOM_ONLINE, value);
    expect_equal("requester offline", value[3], 0);
    gha_tb.u_apb.read(REG_DOM_EXIT, value);
    expect_equal("exit over", value[3], 0);
    finish_test();
  endtask
endmodule
