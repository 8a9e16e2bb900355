// StashOnce dropped for the entry it finds: an owner, the target's bit
// set, and a set that holds a wildcard way
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  task automatic run();
    int requester;
    int target;
    int holder;
    int writer;
    int drops;
    int set;
    int way;
    line_t line;
    line_t other;
    logic [31:0] value;
    longint drops_before;
    longint drops_after;
    requester = 1;
    holder = 2;
    target = 3;
    writer = 0;
    drops = 0;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    clear_error_log();

    // owner: the holder keeps E, and a later write snoops the holder alone
    line = 42'h7_2040;
    read_line(holder, line);
    expect_state(holder, line, `GHA_ST_E);
    for (int kind = STASH_ONCE_SHARED; kind <= STASH_ONCE_UNIQUE; kind++) begin
      read_drops(drops_before);
      clear_logs();
      stash_request(requester, line, kind, target);
      read_drops(drops_after);
      expect_equal({"owner, ", stash_kind_name(kind), ": STASH_DROP added"}, drops_after - drops_before, 1);
      expect_equal({"owner, ", stash_kind_name(kind), ": snoops"}, snoops_seen(line), 0);
      expect_equal({"owner, ", stash_kind_name(kind), ": memory reads"}, reads_of(line), 0);
      expect_equal({"owner, ", stash_kind_name(kind), ": err"}, last_done(requester, line).err, `GHA_ERR_OK);
      expect_state(holder, line, `GHA_ST_E);
      drops++;
    end
    clear_logs();
    do_write_unique(writer, line, 1);
    wait_line(writer, line);
    expect_equal("owner: SnpInv of the later write to the owner", snoops_seen(line, `GHA_SNP_INV, holder, 0), 1);
    expect_equal("owner: snoops of the later write", snoops_seen(line), 1);

    // Target's bit set with no owner: the holder's WriteBack leaves P = {target}.
    line = 42'h7_2080;
    read_line(holder, line);
    read_line(target, line);
    expect_state(holder, line, `GHA_ST_O);
    expect_state(target, line, `GHA_ST_S);
    evict_line(holder, line);
    for (int kind = STASH_ONCE_SHARED; kind <= STASH_ONCE_UNIQUE; kind++) begin
      read_drops(drops_before);
      clear_logs();
      stash_request(requester, line, kind, target);
      read_drops(drops_after);
      expect_equal({"target's bit, ", stash_kind_name(kind), ": STASH_DROP added"}, drops_after - drops_before, 1);
      expect_equal({"target's bit, ", stash_kind_name(kind), ": snoops"}, snoops_seen(line), 0);
      expect_equal({"target's bit, ", stash_kind_name(kind), ": memory reads"}, reads_of(line), 0);
      expect_equal({"target's bit, ", stash_kind_name(kind), ": err"}, last_done(requester, line).err, `GHA_ERR_OK);
      expect_state(target, line, `GHA_ST_S);
      drops++;
    end

    // the entry is still P = {target}: a ReadUnique invalidates the target alone
    clear_logs();
    write_line(writer, line);
    expect_equal("target's bit: SnpInv of the later ReadUnique", snoops_seen(line, `GHA_SNP_INV, target, 1), 1);
    expect_equal("target's bit: snoops of the later ReadUnique", snoops_seen(line), 1);
    expect_state(target, line, `GHA_ST_I);

    // wildcard: a double-bit error in the way of one line of the set
    line = 42'h9_0311;
    other = same_set_line(line, 1);
    set = set_of(line);
    read_line(holder, line);
    way = gha_tb.u_inclusion.way_of(line);
    if (way < 0) tb_error($sformatf("line %h not found in set %0d", line, set));
    sf_wildcard_sets[set] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, way, 1));
    read_line(holder, other);
    gha_tb.u_apb.read(REG_SF_INJECT, value);
    expect_equal("injection applied", value[0], 0);
    line = same_set_line(line, 2);
    for (int kind = STASH_ONCE_SHARED; kind <= STASH_ONCE_UNIQUE; kind++) begin
      read_drops(drops_before);
      clear_logs();
      stash_request(requester, line, kind, target);
      read_drops(drops_after);
      expect_equal({"wildcard set, ", stash_kind_name(kind), ": STASH_DROP added"}, drops_after - drops_before, 1);
      expect_equal({"wildcard set, ", stash_kind_name(kind), ": snoops"}, snoops_seen(line), 0);
      expect_equal({"wildcard set, ", stash_kind_name(kind), ": memory reads"}, reads_of(line), 0);
      expect_equal({"wildcard set, ", stash_kind_name(kind), ": err"}, last_done(requester, line).err, `GHA_ERR_OK);
      drops++;
    end
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal("wildcard set: logged class", value[3:0], ERRC_SF_UNCORRECTABLE);

    stash_counters_check("drops for the entry", drops, 0);
    finish_test();
  endtask
endmodule
