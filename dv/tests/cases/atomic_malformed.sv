// Malformed atomics of each kind: Comp with err PROTOCOL, no DBIDResp,
// nothing sent to memory or to a cache, and the class ATOMIC_MALFORMED
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam logic [3:0] ERRC_ATOMIC_MALFORMED = `GHA_ERRC_ATOMIC_MALFORMED;

  int count;

  task automatic malformed(int cache, logic [3:0] op, logic [2:0] atop, logic [2:0] size, logic [5:0] offset);
    line_t line;
    logic [31:0] value;
    line = 42'ha_2000 + count;
    count++;
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h3);
    clear_logs();
    if (!atomic_malformed(op, atop, size, offset)) tb_error("the request under test is well formed");
    atomic_line(cache, op, line, offset, atop, size, '1, '1);
    expect_equal($sformatf("%s size %0d offset %0d: err", atomic_name(op, atop), size, offset),
                 last_atomic(cache, line).err, `GHA_ERR_PROTOCOL);
    expect_equal("snoops", snoops_seen(line), 0);
    expect_equal("memory reads", reads_of(line), 0);
    wait_cycles(20);
    expect_equal("memory writes", writes_of(line), 0);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal("logged class", value[3:0], ERRC_ATOMIC_MALFORMED);
    expect_equal("logged requester", value[7:4], cache);
  endtask

  task automatic run();
    line_t held;
    quiet_mesh(4);
    wait_ready();
    count = 0;

    // size out of range
    malformed(0, `GHA_REQ_ATOMIC_STORE, `GHA_ATOP_ADD, 3'd4, 6'h0);
    malformed(1, `GHA_REQ_ATOMIC_LOAD, `GHA_ATOP_SET, 3'd7, 6'h0);
    malformed(2, `GHA_REQ_ATOMIC_SWAP, 0, 3'd4, 6'h20);
    malformed(3, `GHA_REQ_ATOMIC_COMPARE, 0, 3'd5, 6'h0);

    // not aligned to the size
    malformed(0, `GHA_REQ_ATOMIC_LOAD, `GHA_ATOP_ADD, `GHA_ATSIZE_4, 6'h2);
    malformed(1, `GHA_REQ_ATOMIC_STORE, `GHA_ATOP_UMIN, `GHA_ATSIZE_8, 6'h1c);
    malformed(2, `GHA_REQ_ATOMIC_SWAP, 0, `GHA_ATSIZE_2, 6'h3f);
    malformed(3, `GHA_REQ_ATOMIC_COMPARE, 0, `GHA_ATSIZE_16, 6'h08);

    // an operation on a swap or compare
    malformed(0, `GHA_REQ_ATOMIC_SWAP, `GHA_ATOP_CLR, `GHA_ATSIZE_4, 6'h0);
    malformed(1, `GHA_REQ_ATOMIC_COMPARE, `GHA_ATOP_UMIN, `GHA_ATSIZE_8, 6'h8);

    // behind a busy line it is answered at once and takes no place in the line's order
    held = 42'ha_2100;
    read_line(2, held);
    mesh.cache_extra_lat[CLS_SNP][2] = 300;
    do_atomic_arrived(0, `GHA_REQ_ATOMIC_LOAD, held, 6'h0, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 1);
    do_atomic(1, `GHA_REQ_ATOMIC_LOAD, held, 6'h3, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 1);
    wait_atomics(1, 200);
    expect_equal("malformed atomic behind a run: completions of the line", atomics_on(held), 1);
    mesh.cache_extra_lat[CLS_SNP][2] = 0;
    wait_atomics(0);
    finish_test();
  endtask
endmodule
