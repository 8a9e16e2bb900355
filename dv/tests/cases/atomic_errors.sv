// Atomics with a poisoned operand, with poisoned owner data and with a
// memory read that fails: err DATA to the right members and the line
// left as it was
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    line_data_t original;
    logic [31:0] value;
    int txn;
    flit_t rogue;
    quiet_mesh(4);
    wait_ready();

    // poisoned operand: that atomic alone, the next one still applies
    line = 42'ha_1000;
    mesh.poison_wrdata[0] = 1;
    do_atomic_arrived(0, `GHA_REQ_ATOMIC_LOAD, line, 6'h4, `GHA_ATOP_ADD, `GHA_ATSIZE_4, 32'h55);
    do_atomic(1, `GHA_REQ_ATOMIC_LOAD, line, 6'h4, `GHA_ATOP_ADD, `GHA_ATSIZE_4, 32'h1);
    wait_atomics(0);
    mesh.poison_wrdata[0] = 0;
    wait_atomics(1);
    expect_equal("poisoned operand: err", last_atomic(0, line).err, `GHA_ERR_DATA);
    expect_equal("after the poisoned operand: err", last_atomic(1, line).err, `GHA_ERR_OK);
    expect_equal("after the poisoned operand: old value", last_atomic(1, line).old_value, last_atomic(0, line).old_value);
    read_line(2, line);

    // poisoned owner data: every member of the run, and memory takes the owner's line as sent
    line = 42'ha_1100;
    write_line(2, line);
    original = image_get(line);
    atomic_poisoned_lines[line] = 1'b1;
    mesh.poison_snpdata[2] = 1;
    do_atomic_arrived(0, `GHA_REQ_ATOMIC_SWAP, line, 6'h30, 0, `GHA_ATSIZE_8, 64'h1);
    do_atomic(1, `GHA_REQ_ATOMIC_STORE, line, 6'h30, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 64'h1);
    wait_atomics(0);
    wait_atomics(1);
    mesh.poison_snpdata[2] = 0;
    expect_equal("poisoned owner data: first err", last_atomic(0, line).err, `GHA_ERR_DATA);
    expect_equal("poisoned owner data: second err", last_atomic(1, line).err, `GHA_ERR_DATA);
    wait_memory_quiet(50);
    atomic_poisoned_lines.delete(line);
    if (mem_read_line(line) !== original) tb_error("memory does not hold the owner's line as sent");
    read_line(3, line);

    // SLVERR on the read: every member gets DATA and memory is not written
    line = 42'ha_1200;
    mem_read_err[line] = `GHA_AXI_RESP_SLVERR;
    unchecked[line] = 1'b1;
    original = mem_read_line(line);
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h3);
    clear_logs();
    do_atomic_arrived(0, `GHA_REQ_ATOMIC_LOAD, line, 6'h0, `GHA_ATOP_ADD, `GHA_ATSIZE_1, 8'h1);
    do_atomic(1, `GHA_REQ_ATOMIC_COMPARE, line, 6'h20, 0, `GHA_ATSIZE_16, 0, '1);
    wait_atomics(0);
    wait_atomics(1);
    expect_equal("failed read: first err", last_atomic(0, line).err, `GHA_ERR_DATA);
    expect_equal("failed read: second err", last_atomic(1, line).err, `GHA_ERR_DATA);
    wait_memory_quiet(50);
    expect_equal("failed read: memory writes", writes_of(line), 0);
    if (mem_read_line(line) !== original) tb_error("memory changed after a failed read");
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal("failed read: logged class", value[3:0], ERRC_AXI_READ);
    mem_read_err.delete(line);

    // a failed write of the run is only logged, the completions have left with OK
    line = 42'ha_1300;
    mem_write_err[line] = `GHA_AXI_RESP_SLVERR;
    unchecked[line] = 1'b1;
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h3);
    do_atomic_arrived(2, `GHA_REQ_ATOMIC_LOAD, line, 6'h10, `GHA_ATOP_SET, `GHA_ATSIZE_2, 16'h1);
    do_atomic(3, `GHA_REQ_ATOMIC_STORE, line, 6'h10, `GHA_ATOP_SET, `GHA_ATSIZE_2, 16'h2);
    wait_atomics(2);
    wait_atomics(3);
    expect_equal("failed write: first err", last_atomic(2, line).err, `GHA_ERR_OK);
    expect_equal("failed write: second err", last_atomic(3, line).err, `GHA_ERR_OK);
    wait_memory_quiet(50);
    expect_equal("failed write: memory writes", writes_of(line), 1);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal("failed write: logged class", value[3:0], ERRC_AXI_WRITE);
    mem_write_err.delete(line);

    // a second operand beat for a waiting atomic is dropped and logged
    line = 42'ha_1400;
    write_line(2, line);
    mesh.cache_extra_lat[CLS_SNP][2] = 200;
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h3);
    do_atomic(0, `GHA_REQ_ATOMIC_LOAD, line, 6'h20, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 64'h3);
    txn = (caches[0].next_txn + 255) % 256;
    for (int waited = 0; waited < 1000 && caches[0].atomics.exists(txn) && !caches[0].atomics[txn].got_dbid; waited++) begin
      wait_cycles(1);
    end
    if (!caches[0].atomics.exists(txn) || !caches[0].atomics[txn].got_dbid) begin
      tb_error("no DBIDResp for the atomic while its owner is slow");
    end else begin
      rogue = '0;
      rogue.cls = CLS_DAT;
      rogue.opcode = {2'b0, `GHA_DAT_WR_DATA};
      rogue.src = 4'd0;
      rogue.htid = caches[0].atomics[txn].htid;
      rogue.beat = 1'b1;
      rogue.data = '1;
      rogue.be = '1;
      wait_cycles(20);
      mesh.rogue[CLS_DAT].push_back(rogue);
    end
    wait_atomics(0);
    mesh.cache_extra_lat[CLS_SNP][2] = 0;
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal("second operand beat: logged class", value[3:0], ERRC_UNEXPECTED_DAT);
    expect_equal("second operand beat: err", last_atomic(0, line).err, `GHA_ERR_OK);
    finish_test();
  endtask
endmodule
