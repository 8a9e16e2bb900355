// Request opcodes 0x10 to 0x1F are illegal, with or without stash fields
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  task automatic run();
    int requester;
    line_t base;
    line_t line;
    done_record_t done;
    requester = 1;
    base = 42'h4_4400;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    clear_error_log();

    // odd codes carry stash fields, which change nothing
    for (int op = 'h10; op <= 'h1F; op++) begin
      line = base + op;
      clear_logs();
      if (op % 2 == 1) begin
        while (!caches[requester].send_request(5'(op), line, 0, '0, '0, 1, 4'(2))) wait_cycles(1);
      end else begin
        while (!caches[requester].raw_request(5'(op), line)) wait_cycles(1);
      end
      wait_line(requester, line);
      wait_cycles(10);
      done = last_done(requester, line);
      expect_equal($sformatf("opcode 0x%0h: err", op), done.err, `GHA_ERR_PROTOCOL);
      expect_equal($sformatf("opcode 0x%0h: data", op), done.had_data, 0);
      expect_equal($sformatf("opcode 0x%0h: snoops", op), snoops_seen(line), 0);
      expect_equal($sformatf("opcode 0x%0h: memory reads", op), reads_of(line), 0);
      expect_equal($sformatf("opcode 0x%0h: memory writes", op), writes_of(line), 0);
    end

    // the first one is captured, each one counted
    line = base + 'h10;
    expect_reg(REG_ERR_STATUS, 32'h3, "VALID and OVERFLOW");
    expect_reg(REG_ERR_INFO, {24'h0, 4'(requester), ERRC_ILLEGAL_OPCODE}, "ERR_INFO");
    expect_reg(REG_ERR_ADDR_LO, line[31:0], "ERR_ADDR_LO");
    expect_reg(REG_ERR_ADDR_HI, 32'(line[41:32]), "ERR_ADDR_HI");
    expect_reg(REG_ERR_COUNT, 32'd16, "ERR_COUNT");

    // the requester goes on, and a stash of its own is still only dropped
    expect_dropped("after the illegal opcodes", requester, base + 'h20, STASH_ONCE_SHARED, requester, requester);
    stash_counters_check("illegal opcodes", 1, 0);
    finish_test();
  endtask
endmodule
