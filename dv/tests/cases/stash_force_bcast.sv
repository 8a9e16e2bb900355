// Forced broadcast, target not present: one snoop at a time to the target
// whatever its answer delay, and a write with no entry that offers the line
// in its decision
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int WRITER = 0;
  localparam int SHARER = 1;
  localparam int TARGET = 2;
  localparam int READER = 3;

  task automatic run();
    line_t line;
    int snoops;
    string what;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    clear_error_log();
    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h1);
    line = 42'h5_4000;
    snoops = 0;
    for (int kind = STASH_WRITE_FULL; kind <= STASH_WRITE_PTL; kind++) begin
      for (int pull = 1; pull >= 0; pull--) begin
        for (int slow = 0; slow <= 100; slow += 50) begin
          what = $sformatf("%s, %s, answer delay %0d", stash_kind_name(kind), pull ? "pulled" : "declined", slow);
          read_line(SHARER, line);
          read_line(READER, line);
          stash_after_own_snoop(what, line, WRITER, TARGET, kind, pull, `GHA_SNP_INV, slow);
          expect_state(SHARER, line, `GHA_ST_I);
          expect_state(READER, line, `GHA_ST_I);
          line++;
          snoops++;
        end
      end
    end

    // no entry: a full write sends no SnpInv, so the stash snoop is the target's only snoop
    for (int pull = 1; pull >= 0; pull--) begin
      what = $sformatf("full write with no entry, %s", pull ? "pulled" : "declined");
      caches[TARGET].pull_pct = pull ? 100 : 0;
      clear_logs();
      send_stash(WRITER, line, STASH_WRITE_FULL, TARGET);
      wait_stash_done(line);
      expect_equal({what, ": snoops"}, snoops_seen(line), 1);
      expect_equal({what, ": stash snoop to the target"}, snoops_seen(line, `GHA_SNP_STASH_UNIQUE, TARGET, 0), 1);
      expect_stash(what, line, TARGET, `GHA_SNP_STASH_UNIQUE, pull);
      line++;
      snoops++;
    end

    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h0);
    expect_nothing_logged("forced broadcast");
    stash_counters_check("forced broadcast", 0, snoops);
    finish_test();
  endtask
endmodule
