// WriteUnique of a dirty line behind a wildcard way, plain, with a stash, and with stray target beats
`include "gha_defs.vh"

// The broadcast brings the owner's dirty line home, and the write is then
// served as a miss, so memory and a stash target both end with the
// writer's bytes over the owner's line.
module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int WRITER = 0;
  localparam int OWNER = 1;
  localparam int TARGET = 2;

  localparam logic [7:0] STRAY = 8'h9A;

  function automatic void expect_line(string what, line_data_t seen, line_data_t expected);
    for (int b = 0; b < 64; b++) begin
      if (seen[b*8+:8] !== expected[b*8+:8]) begin
        tb_error($sformatf("%s: byte %0d reads %h, expected %h", what, b, seen[b*8+:8], expected[b*8+:8]));
        return;
      end
    end
  endfunction

  // kind: 0 plain, 1 with a stash, 2 with a stash and the target's stray SnpResp and beats
  task automatic full_write(string what, line_t line, int kind, bit full = 1);
    int htid;
    line_data_t owner_line;
    line_data_t written;
    line_data_t seen;
    logic [1:0] beats;
    logic [31:0] value;
    flit_t f;

    // the owner's entry lands in way 0, which takes a double-bit error
    sf_wildcard_sets[set_of(line)] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set_of(line), 0, 1));
    write_line(OWNER, line);
    caches[TARGET].pull_pct = 100;
    caches[TARGET].stash_delay = (kind == 2) ? 100 : 0;
    wait_memory_quiet(20);
    clear_logs();
    mesh.clear_port_logs();
    owner_line = image_get(line);
    if (kind == 0) do_write_unique(WRITER, line, full);
    else send_stash(WRITER, line, full ? STASH_WRITE_FULL : STASH_WRITE_PTL, TARGET);
    written = merge_bytes(owner_line, caches[WRITER].pending[line].write_data, caches[WRITER].pending[line].write_strobe);

    // the stray answer once the owner's data is in, while the stash snoop waits for the target
    if (kind == 2) begin
      htid = -1;
      for (int waited = 0; htid < 0 && waited < 2000; waited++) begin
        foreach (snoop_log[i]) if (snoop_log[i].line == line && is_stash_snoop(5'(snoop_log[i].opcode))) htid = snoop_log[i].htid;
        if (htid < 0) wait_cycles(1);
      end
      if (htid < 0) begin
        tb_error($sformatf("%s: no stash snoop", what));
      end else begin
        wait_inbound(CLS_DAT, `GHA_DAT_SNP_RESP_DATA, OWNER, htid, 2, {what, ": owner's SnpRespData"});
        clear_error_log();
        send_stray_answer(what, TARGET, htid, STRAY);
        wait_cycles(2);
        expect_logged({what, ": stray beats"}, ERRC_UNEXPECTED_DAT, TARGET);
        gha_tb.u_apb.read(REG_ERR_COUNT, value);
        expect_equal({what, ": ERR_COUNT for the stray beats"}, value, 2);
      end
    end

    if (kind == 0) wait_line(WRITER, line);
    else wait_stash_done(line);
    caches[TARGET].stash_delay = 0;
    caches[TARGET].pull_pct = -1;

    for (int r = 0; r < cfg.n_req; r++) begin
      if (snoops_seen(line, `GHA_SNP_CLEAN_INV, r, 0) == 0) begin
        tb_error($sformatf("%s: no broadcast SnpCleanInv to requester %0d, so the line missed the wildcard", what, r));
      end
    end
    expect_equal({what, ": writer's err"}, last_done(WRITER, line).err, `GHA_ERR_OK);
    expect_line({what, ": memory"}, mem_read_line(line), written);
    if (kind != 0) begin
      beats = '0;
      seen = '0;
      foreach (mesh.home_out_log[i]) begin
        f = mesh.home_out_log[i].flit;
        if (f.cls != CLS_DAT || f.tgt != TARGET) continue;
        seen[f.beat*256+:256] = f.data;
        beats[f.beat] = 1'b1;
      end
      if (beats != 2'b11) tb_error($sformatf("%s: no whole CompData to the target", what));
      else expect_line({what, ": target's CompData"}, seen, written);
      expect_stash(what, line, TARGET, `GHA_SNP_STASH_UNIQUE, 1);
      evict_line(TARGET, line);
    end
  endtask

  task automatic run();
    // The broadcasts also show unlisted snoop fields, so we let the run go past the usual error limit.
    error_limit = 1000;
    quiet_mesh(4);
    wait_ready();
    full_write("WriteUniqueFull behind a wildcard", 42'h6_E000, 0);
    full_write("WriteUniqueFull with a stash behind a wildcard", 42'h6_E001, 1);
    full_write("WriteUniqueFull with a stash behind a wildcard, stray target beats after the owner's data", 42'h6_E002, 2);
    full_write("WriteUniquePtl behind a wildcard", 42'h6_E003, 0, 0);
    full_write("WriteUniquePtl with a stash behind a wildcard", 42'h6_E004, 1, 0);
    finish_test();
  endtask
endmodule
