// Poisoned WrData: a WriteUnique gets err DATA in its Comp and memory takes
// the data as sent; a WriteBack's poison is lost
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic write_unique(line_t line, bit full);
    do_write_unique(0, line, full);
    wait_line(0, line);
    expect_equal($sformatf("line %h: Comp err", line), last_done(0, line).err, `GHA_ERR_DATA);
  endtask

  task automatic run();
    line_t line;
    logic [31:0] value;
    line = 42'h8_5000;
    quiet_mesh(4);
    wait_ready();
    mesh.poison_wrdata[0] = 1;

    // full line, no entry
    write_unique(line, 1);
    read_line(1, line);

    // full line over two sharers
    read_line(2, line + 1);
    read_line(3, line + 1);
    write_unique(line + 1, 1);
    expect_state(2, line + 1, `GHA_ST_I);
    expect_state(3, line + 1, `GHA_ST_I);
    read_line(1, line + 1);

    // partial over a dirty owner, merged, and partial with no entry
    write_line(3, line + 2);
    write_unique(line + 2, 0);
    read_line(1, line + 2);
    write_unique(line + 3, 0);
    read_line(2, line + 3);

    // a WriteBack's poison is lost and its data written
    write_line(0, line + 4);
    evict_line(0, line + 4);
    wait_memory_quiet(50);
    read_line(2, line + 4);

    mesh.poison_wrdata[0] = 0;
    expect_equal("WriteUnique Comps seen", mesh.wrdata_poisoned.num(), 0);
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    expect_equal("errors logged", value, 0);
    finish_test();
  endtask
endmodule
