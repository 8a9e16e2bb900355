// Errors of a stash: a failed memory read of a StashOnce, poisoned WrData of
// a write stash and a poisoned SnpRespData beat of a partial one
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int REQUESTER = 1;
  localparam int OWNER = 2;
  localparam int TARGET = 3;

  task automatic expect_target_poison(string what, line_t line, logic [1:0] poisoned);
    stash_answer_t a;
    expect_stash(what, line, TARGET, last_stash_snoop(line), 1);
    if (last_answer(line, a)) begin
      expect_equal({what, ": poisoned beats of the target's CompData"}, a.poison_beats, poisoned);
      expect_equal({what, ": err of the target's CompData"}, a.err, poisoned != 0 ? `GHA_ERR_DATA : `GHA_ERR_OK);
    end
  endtask

  function automatic logic [2:0] last_stash_snoop(line_t line);
    port_stash_t st;
    void'(last_stash(line, st));
    return st.snoop;
  endfunction

  task automatic run();
    line_t line;
    logic [31:0] value;
    line_data_t sent;
    line_data_t owner_line;
    string what;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    caches[TARGET].pull_pct = 100;
    line = 42'h5_D000;

    // failed read of a StashOnce: both beats poisoned, AXI_READ logged, the requester's Comp clean
    for (int kind = STASH_ONCE_SHARED; kind <= STASH_ONCE_UNIQUE; kind++) begin
      what = {"AXI read error of a ", stash_kind_name(kind)};
      mem_read_err[line] = `GHA_AXI_RESP_DECERR;
      clear_error_log();
      stash_request(REQUESTER, line, kind, TARGET);
      wait_stash_done(line);
      mem_read_err.delete(line);
      expect_equal({what, ": requester's err"}, last_done(REQUESTER, line).err, `GHA_ERR_OK);
      expect_logged(what, ERRC_AXI_READ);
      expect_target_poison(what, line, 2'b11);
      evict_if_held(TARGET, line);
      line++;
    end

    // poisoned WrData on one beat: err DATA to the writer, memory as sent, the same beat poisoned at the target
    for (int kind = STASH_WRITE_FULL; kind <= STASH_WRITE_PTL; kind++) begin
      for (int beat = 0; beat < 2; beat++) begin
        what = $sformatf("poisoned WrData beat %0d of a %s", beat, stash_kind_name(kind));
        mesh.poison_wrdata[REQUESTER] = 1;
        mesh.poison_beats[REQUESTER] = 2'b01 << beat;
        caches[REQUESTER].ptl_strobe = 64'hFFFF_FFFF_FFFF_FFFF >> 8;
        clear_error_log();
        send_stash(REQUESTER, line, kind, TARGET);
        sent = caches[REQUESTER].pending[line].write_data;
        wait_stash_done(line);
        wait_memory_quiet(20);
        mesh.poison_wrdata[REQUESTER] = 0;
        mesh.poison_beats[REQUESTER] = 2'b11;
        caches[REQUESTER].ptl_strobe = '0;
        expect_equal({what, ": writer's err"}, last_done(REQUESTER, line).err, `GHA_ERR_DATA);
        expect_nothing_logged(what);
        expect_target_poison(what, line, 2'b01 << beat);
        if (kind == STASH_WRITE_FULL && mem_read_line(line) !== sent) begin
          tb_error($sformatf("%s: memory\n  expected %h\n  seen     %h", what, sent, mem_read_line(line)));
        end
        evict_if_held(TARGET, line);
        line++;
      end
    end

    // poisoned SnpRespData beat of the owner under a partial write: memory as received, that beat poisoned
    for (int beat = 0; beat < 2; beat++) begin
      what = $sformatf("poisoned SnpRespData beat %0d of a partial write", beat);
      write_line(OWNER, line);
      owner_line = caches[OWNER].data[line];
      mesh.poison_snpdata[OWNER] = 1;
      mesh.poison_beats[OWNER] = 2'b01 << beat;
      caches[REQUESTER].ptl_strobe = 64'hFF;
      clear_error_log();
      send_stash(REQUESTER, line, STASH_WRITE_PTL, TARGET);
      sent = caches[REQUESTER].pending[line].write_data;
      wait_stash_done(line);
      wait_memory_quiet(20);
      mesh.poison_snpdata[OWNER] = 0;
      mesh.poison_beats[OWNER] = 2'b11;
      caches[REQUESTER].ptl_strobe = '0;
      expect_equal({what, ": writer's err"}, last_done(REQUESTER, line).err, `GHA_ERR_OK);
      expect_nothing_logged(what);
      expect_target_poison(what, line, 2'b01 << beat);
      if (mem_read_line(line) !== merge_bytes(owner_line, sent, 64'hFF)) begin
        tb_error($sformatf("%s: memory\n  expected %h\n  seen     %h", what, merge_bytes(owner_line, sent, 64'hFF),
                           mem_read_line(line)));
      end
      evict_if_held(TARGET, line);
      line++;
    end

    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    stash_counters_check("stash errors", 0, 8);
    finish_test();
  endtask
endmodule
