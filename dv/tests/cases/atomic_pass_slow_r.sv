// A run on an M line whose owner's data comes well before the memory
// read: nothing executes before the R beats, and the head's tracker
// serves the next request cleanly afterwards
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    longint released;
    longint owner_data;
    int id;
    line = 42'h9_c000;
    quiet_mesh(4);
    wait_ready();
    write_line(2, line);

    mesh_hold_reads();
    mesh.clear_port_logs();
    clear_logs();
    do_atomic_arrived(0, `GHA_REQ_ATOMIC_SWAP, line, 6'h20, 0, `GHA_ATSIZE_8, 64'hdead_beef_0000_0001);
    do_atomic_arrived(1, `GHA_REQ_ATOMIC_LOAD, line, 6'h20, `GHA_ATOP_SET, `GHA_ATSIZE_8, 64'h10);
    do_atomic(3, `GHA_REQ_ATOMIC_COMPARE, line, 6'h20, 0, `GHA_ATSIZE_8, 64'hdead_beef_0000_0011, 64'h7);

    // the owner's data is in, the read is held
    owner_data = -1;
    for (int waited = 0; waited < 2000 && owner_data < 0; waited++) begin
      foreach (mesh.home_in_log[i]) begin
        if (mesh.home_in_log[i].flit.cls == CLS_DAT && mesh.home_in_log[i].flit.opcode == `GHA_DAT_SNP_RESP_DATA
            && mesh.home_in_log[i].flit.src == 2) owner_data = mesh.home_in_log[i].when;
      end
      wait_cycles(1);
    end
    if (owner_data < 0) tb_error("no dirty data from the owner");
    wait_cycles(200);
    expect_equal("atomics completed before the read returned", atomics_on(line), 0);
    expect_equal("reads of the line", reads_of(line), 1);

    // let the read go
    released = cycle;
    id = -1;
    foreach (ar_log[i]) if (ar_log[i].line == line) id = int'(ar_log[i].id);
    mem_read_allow[id] = 1;
    mem_read_hold = 0;
    for (int r = 0; r < 4; r++) wait_atomics(r, 2000);
    if (last_atomic(0, line).completed <= released) tb_error("the head completed before its read returned");

    // the trackers go on to other lines
    for (int i = 0; i < 6; i++) write_line(i % cfg.n_req, 42'h9_c100 + i);
    atomic_line(2, `GHA_REQ_ATOMIC_LOAD, line, 6'h20, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 0);
    expect_equal("final value", last_atomic(2, line).old_value, 64'h7);
    finish_test();
  endtask

  function automatic void mesh_hold_reads();
    mem_read_hold = 1;
    mem_read_allow.delete();
  endfunction
endmodule
