// WriteBack by the owner and by a requester that lost ownership, and Evict
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    line_t clean_line;
    done_record_t done;
    line = 42'h5_0100;
    clean_line = 42'h5_0101;
    quiet_mesh(4);
    wait_ready();

    // owner R: DBIDResp, WrData, one memory write
    write_line(0, line);
    clear_logs();
    evict_line(0, line);
    wait_memory_quiet(50);
    done = last_done(0, line);
    expect_equal("owner: not stale", done.stale, 0);
    expect_equal("owner: memory writes", writes_of(line), 1);
    expect_equal("owner: snoops", snoops_seen(line), 0);

    // the line is gone: the next reader gets E from memory
    clear_logs();
    read_line(1, line);
    expect_state(1, line, `GHA_ST_E);
    expect_equal("after write back: snoops", snoops_seen(line), 0);

    // R not owner: CompStale, no memory write (WriteBack crossing a forward)
    write_line(1, line);
    clear_logs();
    do_load(2, line);
    wait_cycles(1);
    do_evict(1, line);
    wait_idle();
    wait_memory_quiet(50);
    done = last_done(1, line);
    expect_equal("not owner: CompStale", done.stale, 1);
    expect_equal("not owner: memory writes", writes_of(line), 0);
    expect_state(2, line, `GHA_ST_O);

    // Evict of an E line: Comp, and the next reader is not snooped
    read_line(3, clean_line);
    expect_state(3, clean_line, `GHA_ST_E);
    clear_logs();
    evict_line(3, clean_line);
    read_line(0, clean_line);
    expect_equal("evict: snoops", snoops_seen(clean_line), 0);
    expect_state(0, clean_line, `GHA_ST_E);

    // Evict of an S line: the owner keeps its place
    read_line(1, clean_line);
    expect_state(1, clean_line, `GHA_ST_S);
    evict_line(1, clean_line);
    clear_logs();
    read_line(2, clean_line);
    expect_equal("evict of S: forward from the owner", snoops_seen(clean_line, `GHA_SNP_FWD_SHARED, 0), 1);
    finish_test();
  endtask
endmodule
