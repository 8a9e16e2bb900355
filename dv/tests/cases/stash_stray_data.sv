// A stash target's SnpResp with data and its stray beats, before and after the data the home awaits
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int WRITER = 0;
  localparam int OWNER = 1;
  localparam int TARGET = 2;
  localparam int READER = 3;

  // bytes of the stray beats, unlike any line of the run
  localparam logic [7:0] STRAY = 8'h9A;

  task automatic snoop_tracker(line_t line, int tgt, output int htid);
    int waited;
    htid = -1;
    waited = 0;
    while (htid < 0 && waited < 2000) begin
      foreach (snoop_log[i]) begin
        if (snoop_log[i].line == line && snoop_log[i].tgt == tgt && is_stash_snoop(5'(snoop_log[i].opcode))) begin
          htid = int'(snoop_log[i].htid);
        end
      end
      if (htid < 0) wait_cycles(1);
      waited++;
    end
    if (htid < 0) tb_error($sformatf("no stash snoop of line %h to requester %0d", line, tgt));
  endtask

  // the line that the home sent to the target as the stash's CompData
  function automatic bit stash_line(int htid, output line_data_t value);
    logic [1:0] beats;
    beats = '0;
    value = '0;
    foreach (mesh.home_out_log[i]) begin
      flit_t f;
      f = mesh.home_out_log[i].flit;
      if (f.cls != CLS_DAT || f.tgt != TARGET || f.htid != htid) continue;
      value[f.beat*256+:256] = f.data;
      beats[f.beat] = 1'b1;
    end
    return beats == 2'b11;
  endfunction

  function automatic void expect_line(string what, line_data_t seen, line_data_t expected);
    for (int b = 0; b < 64; b++) begin
      if (seen[b*8+:8] !== expected[b*8+:8]) begin
        tb_error($sformatf("%s: byte %0d reads %h, expected %h%s", what, b, seen[b*8+:8], expected[b*8+:8],
                           seen[b*8+:8] === STRAY ? " (a stray byte of the target)" : ""));
        return;
      end
    end
  endfunction

  // The data the home awaits: the owner's SnpRespData for a partial write
  // over a dirty owner, else the writer's WrData for a write, else the
  // memory read. `after`
  // sends the stray beats once that data is in, otherwise while it is held back.
  task automatic stray(string what, line_t line, int kind, bit dirty_owner, bit after);
    int htid;
    bit write;
    bit owner_data;
    line_data_t old_line;
    line_data_t written;
    line_data_t expected;
    line_data_t seen;
    logic [63:0] strobe;
    longint stray_in;
    longint awaited_in;
    logic [31:0] value;
    write = (kind == STASH_WRITE_FULL || kind == STASH_WRITE_PTL);
    owner_data = dirty_owner && kind == STASH_WRITE_PTL;
    if (dirty_owner) write_line(OWNER, line);
    caches[TARGET].pull_pct = 100;
    caches[TARGET].stash_delay = 100;
    if (!after) begin
      if (owner_data) begin
        mesh.home_extra_lat[CLS_RSP][OWNER] = 40;
        mesh.home_extra_lat[CLS_DAT][OWNER] = 40;
      end else if (write) begin
        mesh.home_extra_lat[CLS_DAT][WRITER] = 40;
      end else begin
        gha_tb.u_axi.read_latency = 60;
      end
    end
    wait_memory_quiet(20);
    clear_error_log();
    clear_logs();
    mesh.clear_port_logs();
    old_line = image_get(line);
    send_stash(WRITER, line, kind, TARGET);
    written = write ? caches[WRITER].pending[line].write_data : '0;
    strobe = write ? caches[WRITER].pending[line].write_strobe : '0;
    snoop_tracker(line, TARGET, htid);
    if (htid < 0) return;

    // the awaited data first, when asked for
    if (after) begin
      if (owner_data) wait_inbound(CLS_DAT, `GHA_DAT_SNP_RESP_DATA, OWNER, htid, 2, {what, ": owner's SnpRespData"});
      else if (write) wait_inbound(CLS_DAT, `GHA_DAT_WR_DATA, WRITER, htid, 2, {what, ": writer's WrData"});
      else wait_cycles(60);
    end

    send_stray_answer(what, TARGET, htid, STRAY);
    stray_in = inbound_cycle(CLS_DAT, `GHA_DAT_SNP_RESP_DATA, TARGET, htid, 2);
    wait_cycles(2);
    expect_logged({what, ": stray beats"}, ERRC_UNEXPECTED_DAT, TARGET);
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    expect_equal({what, ": ERR_COUNT for the stray beats"}, value, 2);

    wait_stash_done(line);
    caches[TARGET].stash_delay = 0;
    caches[TARGET].pull_pct = -1;
    mesh.home_extra_lat[CLS_RSP][OWNER] = 0;
    mesh.home_extra_lat[CLS_DAT][OWNER] = 0;
    mesh.home_extra_lat[CLS_DAT][WRITER] = 0;
    gha_tb.u_axi.read_latency = 20;

    // the order asked for was the order on the port
    if (owner_data) awaited_in = inbound_cycle(CLS_DAT, `GHA_DAT_SNP_RESP_DATA, OWNER, htid, 1);
    else if (write) awaited_in = inbound_cycle(CLS_DAT, `GHA_DAT_WR_DATA, WRITER, htid, 1);
    else awaited_in = -1;
    if (awaited_in >= 0 && (after ? stray_in < awaited_in : stray_in > awaited_in)) begin
      tb_error($sformatf("%s: stray beats in cycle %0d, awaited data in cycle %0d, not in the order asked for", what,
                         stray_in, awaited_in));
    end

    // W's bytes over X's line, W's line, or memory's line
    case (kind)
      STASH_WRITE_PTL: expected = merge_bytes(old_line, written, strobe);
      STASH_WRITE_FULL: expected = written;
      default: expected = old_line;
    endcase
    if (!stash_line(htid, seen)) tb_error($sformatf("%s: no whole CompData to the target", what));
    else expect_line({what, ": target's CompData"}, seen, expected);
    if (write) expect_line({what, ": memory"}, mem_read_line(line), expected);
    expect_stash(what, line, TARGET, kind == STASH_ONCE_SHARED ? `GHA_SNP_STASH_SHARED : `GHA_SNP_STASH_UNIQUE, 1);
    evict_line(TARGET, line);
  endtask

  // The target is the dirty owner and answers the write's own SnpCleanInv
  // with data whose beats reach the home after the stash snoop has left.
  // Those beats are the owner's line and must be merged, and nothing is logged.
  task automatic own_data_late(string what, line_t line);
    int htid;
    line_data_t old_line;
    line_data_t expected;
    line_data_t seen;
    longint stash_sent;
    longint data_in;
    logic [31:0] value;
    write_line(TARGET, line);
    caches[TARGET].pull_pct = 100;
    mesh.home_extra_lat[CLS_DAT][TARGET] = 40;
    wait_memory_quiet(20);
    clear_error_log();
    clear_logs();
    mesh.clear_port_logs();
    old_line = image_get(line);
    send_stash(WRITER, line, STASH_WRITE_PTL, TARGET);
    expected = merge_bytes(old_line, caches[WRITER].pending[line].write_data, caches[WRITER].pending[line].write_strobe);
    snoop_tracker(line, TARGET, htid);
    wait_stash_done(line);
    mesh.home_extra_lat[CLS_DAT][TARGET] = 0;
    caches[TARGET].pull_pct = -1;
    if (htid < 0) return;

    stash_sent = -1;
    foreach (snoop_log[i]) if (snoop_log[i].line == line && is_stash_snoop(5'(snoop_log[i].opcode))) stash_sent = snoop_log[i].when;
    data_in = inbound_cycle(CLS_DAT, `GHA_DAT_SNP_RESP_DATA, TARGET, htid, 2);
    if (data_in < 0 || stash_sent < 0 || data_in <= stash_sent) begin
      tb_error($sformatf("%s: the owner's last beat in cycle %0d did not follow the stash snoop of cycle %0d", what, data_in,
                         stash_sent));
    end
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    expect_equal({what, ": ERR_COUNT"}, value, 0);
    if (!stash_line(htid, seen)) tb_error($sformatf("%s: no whole CompData to the target", what));
    else expect_line({what, ": target's CompData"}, seen, expected);
    expect_line({what, ": memory"}, mem_read_line(line), expected);
    expect_stash(what, line, TARGET, `GHA_SNP_STASH_UNIQUE, 1);
    evict_line(TARGET, line);
  endtask

  task automatic run();
    line_t line;
    quiet_mesh(4);
    wait_ready();
    line = 42'h5_F000;

    for (int after = 0; after < 2; after++) begin
      string order;
      order = after ? "stray beats after the awaited data" : "stray beats before the awaited data";
      stray({"WriteUniquePtl over a dirty owner, ", order}, line, STASH_WRITE_PTL, 1, after);
      stray({"WriteUniquePtl of a line with no entry, ", order}, line + 1, STASH_WRITE_PTL, 0, after);
      stray({"WriteUniqueFull over a dirty owner, ", order}, line + 2, STASH_WRITE_FULL, 1, after);
      stray({"WriteUniqueFull of a line with no entry, ", order}, line + 3, STASH_WRITE_FULL, 0, after);
      stray({"StashOnceUnique, ", order}, line + 4, STASH_ONCE_UNIQUE, 0, after);
      stray({"StashOnceShared, ", order}, line + 5, STASH_ONCE_SHARED, 0, after);
      line = line + 16;
    end
    own_data_late("WriteUniquePtl over the target as dirty owner, its beats after the stash snoop", line);
    finish_test();
  endtask
endmodule
