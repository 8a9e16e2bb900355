// Write stash whose own snoops do not reach the target: the stash snoop
// leaves in the decision, E to the target after a pull, no entry after a
// decline
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int WRITER = 0;
  localparam int OWNER = 1;
  localparam int TARGET = 2;
  localparam int READER = 3;
  localparam int SLOW = 200;

  // holders: 0 none, 1 a sharer, 2 a dirty owner
  task automatic one_write(string what, line_t line, int kind, bit pull, int holders);
    int index;
    longint answer;
    bit full;
    full = (kind == STASH_WRITE_FULL);
    case (holders)
      1: begin
        read_line(READER, line);
        read_line(OWNER, line);
        evict_line(READER, line);
      end
      2: write_line(OWNER, line);
      default: ;
    endcase
    caches[TARGET].pull_pct = pull ? 100 : 0;
    mesh.home_extra_lat[CLS_RSP][OWNER] = SLOW;
    wait_memory_quiet(20);
    clear_logs();
    mesh.clear_port_logs();
    send_stash(WRITER, line, kind, TARGET);
    wait_stash_done(line);
    mesh.home_extra_lat[CLS_RSP][OWNER] = 0;

    expect_own_messages(what, WRITER, kind);
    expect_equal({what, ": err"}, last_done(WRITER, line).err, `GHA_ERR_OK);
    expect_equal({what, ": stash snoops of the line"}, snoops_seen(line, `GHA_SNP_STASH_UNIQUE, TARGET, 0), 1);
    expect_equal({what, ": snoops to the target"}, snoops_seen(line, -1, TARGET), 1);
    expect_equal({what, ": memory reads"}, reads_of(line), full ? 0 : 1);
    expect_equal({what, ": memory writes"}, writes_of(line), 1);
    expect_stash(what, line, TARGET, `GHA_SNP_STASH_UNIQUE, pull);

    // in the decision: ahead of the holder's slow answer
    if (holders != 0) begin
      index = stash_snoop_index(line);
      answer = -1;
      foreach (snoop_log[i]) if (snoop_log[i].line == line && snoop_log[i].tgt == OWNER) answer = response_cycle(OWNER, snoop_log[i].htid);
      if (index < 0 || answer < 0) tb_error($sformatf("%s: no stash snoop or no answer of the holder", what));
      else if (snoop_log[index].when >= answer) begin
        tb_error($sformatf("%s: stash snoop in cycle %0d waited for the holder's answer in cycle %0d", what,
                           snoop_log[index].when, answer));
      end
      expect_state(OWNER, line, `GHA_ST_I);
    end

    if (pull) begin
      expect_entry(what, line, bit_of(TARGET), TARGET);
      expect_forward_from(what, READER, line, TARGET);
    end else begin
      expect_entry(what, line, '0, -1);
      expect_read_miss(what, READER, line);
    end
    evict_line(READER, line);
  endtask

  task automatic run();
    line_t line;
    int snoops;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    clear_error_log();
    line = 42'h5_1000;
    snoops = 0;
    for (int kind = STASH_WRITE_FULL; kind <= STASH_WRITE_PTL; kind++) begin
      for (int holders = 0; holders < 3; holders++) begin
        // a full write over an owner snoops it with SnpInv, a partial one with SnpCleanInv
        for (int pull = 1; pull >= 0; pull--) begin
          one_write($sformatf("%s, %s, holders %0d", stash_kind_name(kind), pull ? "pulled" : "declined", holders), line,
                    kind, pull, holders);
          line = line + 3;
          snoops++;
        end
      end
    end
    expect_nothing_logged("write stashes");
    stash_counters_check("write stashes", 0, snoops);
    finish_test();
  endtask
endmodule
