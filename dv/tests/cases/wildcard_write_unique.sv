// WriteUniques of a line whose way turned into a wildcard
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int LOST_WAY = 3;
  localparam int WRITER = 1;
  localparam int TARGET = 0;
  localparam int READER = 2;

  int ways;

  `include "gha_tb_wildcard_lost.svh"

  // cycle of the home's Comp to WRITER since the port logs were cleared, -1 when none
  function automatic longint comp_cycle();
    foreach (mesh.home_out_log[i]) begin
      flit_t f;
      f = mesh.home_out_log[i].flit;
      if (f.cls == CLS_RSP && f.opcode == {1'b0, `GHA_RSP_COMP} && f.tgt == WRITER) return mesh.home_out_log[i].when;
    end
    return -1;
  endfunction

  // The lost line is written by WRITER. Memory must end with the owner's
  // line under the written bytes, after two writes when the owner had it
  // dirty: the broadcast's and the miss's own. One access of a line is in
  // flight at a time, so the last one before the Comp must be the write's
  // own, with its B.
  task automatic write_lost_line(string what, line_t base, bit full, bit stash, bit clean = 0);
    line_t lines[$];
    line_t line;
    line_data_t dirty;
    line_data_t written;
    logic [63:0] strobe;
    line_data_t expected;
    done_record_t done;
    int owner;
    fill_set(base, clean, lines);
    lose_line(lines);
    line = lines[LOST_WAY];
    owner = LOST_WAY % cfg.n_req;
    dirty = image_get(line);

    clear_logs();
    mesh.clear_port_logs();
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h3);
    while (!caches[WRITER].write_unique(line, full, stash, 4'(TARGET))) wait_cycles(1);
    written = caches[WRITER].pending[line].write_data;
    strobe = caches[WRITER].pending[line].write_strobe;
    expected = merge_bytes(dirty, written, strobe);
    wait_line(WRITER, line, 3000);
    done = last_done(WRITER, line);
    expect_equal({what, ": err"}, done.err, `GHA_ERR_OK);
    check_broadcast(what, line);
    expect_state(owner, line, `GHA_ST_I);
    expect_equal({what, ": memory writes"}, writes_of(line), clean ? 1 : 2);
    expect_equal({what, ": B responses before the Comp"}, gha_tb.u_axi.b_seen.exists(line) ? gha_tb.u_axi.b_seen[line] : 0,
                 clean ? 1 : 2);
    if (!gha_tb.u_axi.line_last.exists(line) || !gha_tb.u_axi.line_last[line].write
        || gha_tb.u_axi.line_last[line].finish >= comp_cycle()) begin
      tb_error($sformatf("%s: the last memory access of line %h before the Comp in cycle %0d is no write with its B",
                         what, line, comp_cycle()));
    end
    if (mem_read_line(line) !== expected) begin
      tb_error($sformatf("%s: memory of line %h at the Comp\n  expected %h\n  seen     %h", what, line, expected,
                         mem_read_line(line)));
    end
    check_logged(what, set_of(line));

    // a later read sees the written line
    wait_idle();
    if (caches[TARGET].get_state(line) != `GHA_ST_I) evict_line(TARGET, line);
    read_line(READER, line);
    evict_line(READER, line);
  endtask

  task automatic run();
    ways = (cfg.n_req > 4) ? 16 : 8;
    quiet_mesh(4);
    cfg.watchdog = 3000;
    cfg.capacity = 64;
    wait_ready();
    caches[TARGET].pull_pct = 100;

    write_lost_line("WriteUniqueFull", 42'h4_1010, 1, 0);
    write_lost_line("WriteUniquePtl", 42'h4_1020, 0, 0);
    write_lost_line("WriteUniqueFull with a stash", 42'h4_1030, 1, 1);
    write_lost_line("WriteUniquePtl with a stash", 42'h4_1040, 0, 1);
    write_lost_line("WriteUniqueFull of a clean line", 42'h4_1050, 1, 0, 1);
    write_lost_line("WriteUniquePtl of a clean line", 42'h4_1060, 0, 0, 1);
    finish_test();
  endtask
endmodule
