// WriteUniquePtl with a stash whose memory read fails: memory takes the
// writer's bytes and the owner's beats alone, and the target's CompData is
// poisoned on the beats that needed the read
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int WRITER = 0;
  localparam int OWNER = 1;
  localparam int TARGET = 2;
  localparam int READER = 3;

  // owner: 0 none, 1 in E (no data), 2 in M (dirty data)
  task automatic one_write(string what, line_t line, int owner, logic [63:0] strobe, bit pull,
                           logic [1:0] poisoned);
    line_data_t old_line;
    line_data_t expected;
    line_data_t sent;
    stash_answer_t a;
    if (owner == 1) read_line(OWNER, line);
    if (owner == 2) write_line(OWNER, line);
    old_line = (owner == 2) ? caches[OWNER].data[line] : mem_read_line(line);
    mem_read_err[line] = `GHA_AXI_RESP_SLVERR;
    caches[WRITER].ptl_strobe = strobe;
    caches[TARGET].pull_pct = pull ? 100 : 0;
    wait_memory_quiet(20);
    clear_logs();
    mesh.clear_port_logs();
    clear_error_log();
    send_stash(WRITER, line, STASH_WRITE_PTL, TARGET);
    sent = caches[WRITER].pending[line].write_data;
    wait_stash_done(line);
    wait_memory_quiet(20);
    mem_read_err.delete(line);
    caches[WRITER].ptl_strobe = '0;

    expected = merge_bytes(old_line, sent, strobe);
    expect_equal({what, ": writer's err"}, last_done(WRITER, line).err, `GHA_ERR_OK);
    expect_equal({what, ": memory reads"}, reads_of(line), 1);
    expect_equal({what, ": memory writes"}, writes_of(line), 1);
    if (mem_read_line(line) !== expected) begin
      tb_error($sformatf("%s: memory after the write\n  expected %h\n  seen     %h", what, expected, mem_read_line(line)));
    end
    expect_logged(what, ERRC_AXI_READ);
    expect_stash(what, line, TARGET, `GHA_SNP_STASH_UNIQUE, pull);
    if (pull && last_answer(line, a)) begin
      expect_equal({what, ": poisoned beats of the target's CompData"}, a.poison_beats, poisoned);
      if (poisoned == 2'b00 && a.data !== expected) begin
        tb_error($sformatf("%s: target's line\n  expected %h\n  seen     %h", what, expected, a.data));
      end
    end

    // a third requester reads the whole line
    read_line(READER, line);
    if (!pull && caches[READER].data[line] !== expected) begin
      tb_error($sformatf("%s: line read afterwards\n  expected %h\n  seen     %h", what, expected,
                         caches[READER].data[line]));
    end
    evict_line(READER, line);
  endtask

  task automatic run();
    line_t line;
    int snoops;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    line = 42'h5_A000;
    snoops = 0;
    for (int pull = 1; pull >= 0; pull--) begin
      // the review's case: the owner's dirty line, bytes 0 to 7, nothing poisoned
      one_write($sformatf("owner in M, %s", pull ? "pulled" : "declined"), line, 2, 64'hFF, pull, 2'b00);
      line++;
      // the owner in E answers without data: both beats needed the read
      one_write($sformatf("owner in E, %s", pull ? "pulled" : "declined"), line, 1, 64'hFF, pull, 2'b11);
      line++;
      // no entry, beat 0 written whole: beat 1 alone needed the read
      one_write($sformatf("no entry, beat 0 whole, %s", pull ? "pulled" : "declined"), line, 0,
                64'h0000_0000_FFFF_FFFF, pull, 2'b10);
      line++;
      snoops += 3;
    end
    stash_counters_check("partial write with a failed read", 0, snoops);
    finish_test();
  endtask
endmodule
