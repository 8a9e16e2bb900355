// Requests from an offline requester and answers nobody expects: dropped,
// logged, and the home carries on
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic check_class(string what, logic [3:0] expected_class, int requester);
    logic [31:0] value;
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal({what, ": class"}, value[3:0], expected_class);
    expect_equal({what, ": requester"}, value[7:4], requester);
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h3);
  endtask

  task automatic run();
    int offline;
    flit_t f;
    logic [31:0] count_before;
    logic [31:0] value;
    offline = cfg.n_req - 1;
    cfg.online_mask[offline] = 1'b0;
    quiet_mesh(4);
    wait_ready();
    gha_tb.u_apb.read(REG_DOM_ONLINE, value);
    expect_equal("online mask", value[15:0], ((1 << cfg.n_req) - 1) & ~(1 << offline));
    gha_tb.u_apb.read(REG_ERR_COUNT, count_before);

    // request from the offline requester: dropped, no credit, no answer
    f = '0;
    f.cls = CLS_REQ;
    f.opcode = `GHA_REQ_READ_SHARED;
    f.src = 4'(offline);
    f.addr = {42'h80_0000, 6'h0};
    mesh.rogue[CLS_REQ].push_back(f);
    wait_cycles(40);
    check_class("offline request", 4'h5, offline);
    expect_equal("offline request: snoops", snoops_seen(42'h80_0000), 0);
    expect_equal("offline request: memory reads", reads_of(42'h80_0000), 0);

    // SnpResp and data beats for a tracker that expects nothing
    f = '0;
    f.cls = CLS_RSP;
    f.opcode = `GHA_RSP_SNP_RESP;
    f.src = 4'd1;
    f.htid = 7'd5;
    mesh.rogue[CLS_RSP].push_back(f);
    wait_cycles(30);
    check_class("unexpected response", 4'h9, 1);
    f = '0;
    f.cls = CLS_DAT;
    f.opcode = `GHA_DAT_SNP_RESP_DATA;
    f.src = 4'd2;
    f.htid = 7'd6;
    mesh.rogue[CLS_DAT].push_back(f);
    wait_cycles(30);
    check_class("unexpected data", 4'hA, 2);
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    expect_equal("errors counted", value - count_before, 3);

    // credits of the rogue flits came back, and traffic goes on
    write_line(0, 42'h80_0000);
    read_line(1, 42'h80_0000);
    expect_equal("response credits back", mesh.rsp_credits <= `GHA_RSP_IN_CREDITS, 1);
    finish_test();
  endtask
endmodule
