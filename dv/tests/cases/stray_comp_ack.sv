// CompAcks for trackers that expect none: an idle tracker, and a
// WriteUniqueFull waiting for its memory write
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic send_comp_ack(int source, int htid);
    flit_t f;
    f = '0;
    f.cls = CLS_RSP;
    f.opcode = `GHA_RSP_COMP_ACK;
    f.src = 4'(source);
    f.htid = 7'(htid);
    mesh.rogue[CLS_RSP].push_back(f);
  endtask

  task automatic check_logged(string what, int source, logic [31:0] count_before);
    logic [31:0] value;
    wait_cycles(30);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal({what, ": class"}, value[3:0], ERRC_UNEXPECTED_RSP);
    expect_equal({what, ": requester"}, value[7:4], source);
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    expect_equal({what, ": errors counted"}, value - count_before, 1);
    gha_tb.u_apb.read(REG_INT_RAW, value);
    expect_equal({what, ": protocol error interrupt"}, value[INT_PROTOCOL_ERROR], 1);
    expect_equal({what, ": response credits back"}, mesh.rsp_credits, `GHA_RSP_IN_CREDITS);
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h3);
    gha_tb.u_apb.write(REG_INT_STATUS, 32'h1ff);
  endtask

  task automatic run();
    int source;
    line_t line;
    logic [31:0] count;
    int htid;
    source = cfg.n_req - 2;
    line = 42'h8_1000;
    quiet_mesh(4);
    wait_ready();
    read_line(0, line);

    // an idle shared tracker
    gha_tb.u_apb.read(REG_ERR_COUNT, count);
    send_comp_ack(source, cfg.n_req + 9);
    check_logged("idle tracker", source, count);

    // the tracker of a WriteUniqueFull whose B is held
    mem_write_hold = 1;
    do_write_unique(1, line, 1);
    while (!caches[1].pending.exists(line) || !caches[1].pending[line].got_dbid) wait_cycles(1);
    htid = int'(caches[1].pending[line].htid);
    while (mem_writes_open.num() == 0) wait_cycles(1);
    gha_tb.u_apb.read(REG_ERR_COUNT, count);
    send_comp_ack(source, htid);
    check_logged("WriteUniqueFull waiting for B", source, count);
    mem_write_hold = 0;
    wait_line(1, line);
    expect_equal("WriteUniqueFull err", last_done(1, line).err, `GHA_ERR_OK);

    // traffic goes on
    read_line(source, line);
    write_line(0, line);
    finish_test();
  endtask
endmodule
