// Stashes dropped for their target: the requester itself, an offline target,
// a target whose DomainExit was accepted, and a target beyond the build
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  task automatic run();
    int requester;
    int reader;
    int offline;
    int leaving;
    int drops;
    line_t base;
    line_t line;
    logic [31:0] value;
    longint drops_before;
    longint drops_after;
    requester = 1;
    reader = 0;
    offline = cfg.n_req - 1;
    leaving = cfg.n_req - 2;
    base = 42'h5_1000;
    drops = 0;
    cfg.online_mask[offline] = 1'b0;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    clear_error_log();

    // target is the requester, which then reads the line itself
    for (int kind = 0; kind < 4; kind++) begin
      expect_dropped("target is the requester", requester, base + kind, kind, requester, requester);
      drops++;
    end

    // a StashOnce carries a stash whatever its stash_valid
    expect_dropped("stash_valid clear", requester, base + 4, STASH_ONCE_UNIQUE, requester, requester, 0);
    drops++;

    // target offline
    for (int kind = 0; kind < 4; kind++) begin
      expect_dropped("target offline", requester, base + 8 + kind, kind, offline, reader);
      drops++;
    end

    // none of these is logged
    expect_reg(REG_ERR_COUNT, 32'h0, "drops for the requester and an offline target");

    // Target whose DomainExit was accepted. The four requests go out
    // together, so that the walk is still running at their decisions.
    start_exit(leaving, 0);
    while (mesh.exit_on_port[leaving] < 0 || cycle <= mesh.exit_on_port[leaving] + 1) wait_cycles(1);
    gha_tb.u_apb.read(REG_DOM_EXIT, value);
    expect_equal("DOM_EXIT of the leaving target", value[leaving], 1);
    read_drops(drops_before);
    clear_logs();
    for (int kind = 0; kind < 4; kind++) begin
      line = base + 16 + kind;
      case (kind)
        STASH_ONCE_SHARED: while (!caches[kind % 2].stash_once(line, 0, 4'(leaving))) wait_cycles(1);
        STASH_ONCE_UNIQUE: while (!caches[kind % 2].stash_once(line, 1, 4'(leaving))) wait_cycles(1);
        STASH_WRITE_FULL: while (!caches[kind % 2].write_unique(line, 1, 1, 4'(leaving))) wait_cycles(1);
        default: while (!caches[kind % 2].write_unique(line, 0, 1, 4'(leaving))) wait_cycles(1);
      endcase
    end
    for (int kind = 0; kind < 4; kind++) wait_line(kind % 2, base + 16 + kind);
    gha_tb.u_apb.read(REG_DOM_EXIT, value);
    if (value[leaving] !== 1'b1) tb_error("the exit ended before the stashes to the leaving target were done");
    wait_memory_quiet(40);
    read_drops(drops_after);
    expect_equal("target leaving: STASH_DROP added", drops_after - drops_before, 4);
    expect_equal("target leaving: stash snoops", stash_snoops_in_log(), 0);
    for (int kind = 0; kind < 4; kind++) begin
      line = base + 16 + kind;
      expect_equal($sformatf("target leaving, %s: snoops", stash_kind_name(kind)), snoops_seen(line), 0);
      expect_equal($sformatf("target leaving, %s: memory reads", stash_kind_name(kind)), reads_of(line), 0);
      expect_equal($sformatf("target leaving, %s: memory writes", stash_kind_name(kind)), writes_of(line),
                   (kind >= STASH_WRITE_FULL) ? 1 : 0);
      expect_equal($sformatf("target leaving, %s: err", stash_kind_name(kind)), last_done(kind % 2, line).err,
                   `GHA_ERR_OK);
    end
    drops += 4;
    wait_exit(leaving);
    for (int kind = 0; kind < 4; kind++) begin
      line = base + 16 + kind;
      clear_logs();
      read_line(reader, line);
      expect_equal($sformatf("target leaving, %s: snoops of the later read", stash_kind_name(kind)), snoops_seen(line), 0);
      expect_state(reader, line, `GHA_ST_E);
      evict_line(reader, line);
    end
    expect_reg(REG_ERR_COUNT, 32'h0, "drops for a leaving target");

    // A target at or above N_REQ exists only in the small build. It is
    // logged, also when STASH_CTRL.EN would drop the stash anyway.
    if (cfg.n_req < 16) begin
      line = base + 24;
      expect_dropped("target beyond the build", requester, line, STASH_ONCE_SHARED, 7, reader);
      drops++;
      expect_reg(REG_ERR_STATUS, 32'h1, "STASH_TARGET: VALID");
      expect_reg(REG_ERR_INFO, {24'h0, 4'(requester), ERRC_STASH_TARGET}, "STASH_TARGET: ERR_INFO");
      expect_reg(REG_ERR_SET, 32'h0, "STASH_TARGET: ERR_SET");
      expect_reg(REG_ERR_ADDR_LO, line[31:0], "STASH_TARGET: ERR_ADDR_LO");
      expect_reg(REG_ERR_ADDR_HI, 32'(line[41:32]), "STASH_TARGET: ERR_ADDR_HI");
      expect_reg(REG_ERR_COUNT, 32'h1, "STASH_TARGET: ERR_COUNT");
      gha_tb.u_apb.read(REG_INT_RAW, value);
      expect_equal("STASH_TARGET: PROTOCOL_ERROR raw bit", value[INT_PROTOCOL_ERROR], 1);

      expect_dropped("target beyond the build", 0, base + 25, STASH_WRITE_PTL, 15, requester);
      drops++;
      expect_reg(REG_ERR_STATUS, 32'h3, "second STASH_TARGET: VALID and OVERFLOW");
      expect_reg(REG_ERR_INFO, {24'h0, 4'(requester), ERRC_STASH_TARGET}, "second STASH_TARGET: captured ERR_INFO");
      expect_reg(REG_ERR_COUNT, 32'h2, "second STASH_TARGET: ERR_COUNT");

      clear_error_log();
      gha_tb.u_apb.write(REG_STASH_CTRL, 32'h0);
      line = base + 26;
      expect_dropped("target beyond the build with EN 0", 0, line, STASH_ONCE_UNIQUE, 4, requester);
      drops++;
      gha_tb.u_apb.write(REG_STASH_CTRL, 32'h1);
      expect_reg(REG_ERR_STATUS, 32'h1, "STASH_TARGET with EN 0: VALID");
      expect_reg(REG_ERR_INFO, {24'h0, 4'd0, ERRC_STASH_TARGET}, "STASH_TARGET with EN 0: ERR_INFO");
      expect_reg(REG_ERR_ADDR_LO, line[31:0], "STASH_TARGET with EN 0: ERR_ADDR_LO");
      expect_reg(REG_ERR_COUNT, 32'h1, "STASH_TARGET with EN 0: ERR_COUNT");
    end

    stash_counters_check("drops for the target", drops, 0);
    finish_test();
  endtask
endmodule
