// A fifth request while a requester's four wait in the request buffer: dropped as REQ_CREDIT
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int SENDER = 2;

  task automatic run();
    flit_t f;
    line_t line;
    logic [31:0] value;
    logic [31:0] count_before;
    int pulses_before;
    quiet_mesh(4);
    cfg.capacity = 1000;
    wait_ready();

    // every tracker the sender could use is held, so its requests stay buffered
    hold_trackers(cfg.n_req > 4 ? 128 : 32, 42'hA_0000, MAX_REQ'(1) << SENDER);
    for (int i = 0; i < 4; i++) do_load(SENDER, 42'hA_8000 + line_t'(i));
    while (mesh.req_credits[SENDER] > 0 || caches[SENDER].out_req.size() > 0 || mesh.to_home[CLS_REQ][SENDER].size() > 0) begin
      wait_cycles(1);
    end
    wait_cycles(20);
    expect_equal("sender credits with four requests buffered", mesh.req_credits[SENDER], 0);
    gha_tb.u_apb.read(REG_ERR_COUNT, count_before);
    pulses_before = credit_pulses(SENDER, 0);

    // the fifth request
    line = 42'h3C5_0000_0180;
    f = '0;
    f.cls = CLS_REQ;
    f.opcode = `GHA_REQ_READ_UNIQUE;
    f.src = 4'(SENDER);
    f.txn = 8'hC1;
    f.addr = {line, 6'h0};
    mesh.rogue[CLS_REQ].push_back(f);
    wait_cycles(30);
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    expect_equal("REQ_CREDIT counted", value - count_before, 1);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal("REQ_CREDIT: ERR_INFO", value, {24'h0, 4'(SENDER), ERRC_REQ_CREDIT});
    gha_tb.u_apb.read(REG_ERR_ADDR_LO, value);
    expect_equal("REQ_CREDIT: ERR_ADDR_LO", value, line[31:0]);
    gha_tb.u_apb.read(REG_ERR_ADDR_HI, value);
    expect_equal("REQ_CREDIT: ERR_ADDR_HI", value, 32'(line[41:32]));
    gha_tb.u_apb.read(REG_INT_RAW, value);
    expect_equal("REQ_CREDIT: PROTOCOL_ERROR", value[INT_PROTOCOL_ERROR], 1);
    expect_equal("no credit for the dropped request", credit_pulses(SENDER, 0), pulses_before);

    // the held writes go, the four buffered requests are served and return four credits
    mem_write_hold = 0;
    for (int i = 0; i < 4; i++) wait_line(SENDER, 42'hA_8000 + line_t'(i));
    wait_idle();
    wait_cycles(20);
    expect_equal("sender credits after the buffer drained", mesh.req_credits[SENDER], `GHA_REQ_CREDITS);
    expect_equal("no memory access for the dropped request", reads_of(line) + writes_of(line), 0);
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h103);
    gha_tb.u_apb.write(REG_INT_STATUS, INT_ALL_MASK);
    finish_test();
  endtask
endmodule
