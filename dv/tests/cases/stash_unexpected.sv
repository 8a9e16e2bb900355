// Unexpected answers around a stash: a SnpRespPull to a plain snoop, a
// CompAck for a stash from another requester, a SnpResp with data to a stash
// snoop and the target's CompAck before its CompData. Each is dropped and
// logged, and the transactions end as without it.
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int WRITER = 0;
  localparam int SHARER = 1;
  localparam int TARGET = 2;
  localparam int OTHER = 3;

  // wait for the first snoop of the line to a requester, and return its tracker
  task automatic snoop_tracker(line_t line, int tgt, int opcode, output int htid);
    int waited;
    htid = -1;
    waited = 0;
    while (htid < 0 && waited < 2000) begin
      foreach (snoop_log[i]) begin
        if (snoop_log[i].line == line && snoop_log[i].tgt == tgt && (opcode < 0 || snoop_log[i].opcode == opcode)) begin
          htid = int'(snoop_log[i].htid);
        end
      end
      if (htid < 0) wait_cycles(1);
      waited++;
    end
    if (htid < 0) tb_error($sformatf("no snoop of line %h to requester %0d", line, tgt));
  endtask

  task automatic run();
    line_t line;
    int htid;
    int waited;
    longint pulls_before;
    longint pulls_after;
    logic [31:0] value;
    flit_t f;
    port_stash_t st;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    line = 42'h5_E000;

    // SnpRespPull to the SnpInv of a plain WriteUniqueFull, sent while that snoop is on its way
    read_line(SHARER, line);
    read_counter(STASH_COUNTER + 1, pulls_before);
    clear_error_log();
    clear_logs();
    mesh.cache_extra_lat[CLS_SNP][SHARER] = 100;
    do_write_unique(WRITER, line, 1);
    snoop_tracker(line, SHARER, `GHA_SNP_INV, htid);
    if (htid >= 0) mesh.rogue[CLS_RSP].push_back(rogue_response(`GHA_RSP_SNP_RESP_PULL, SHARER, htid));
    wait_line(WRITER, line);
    mesh.cache_extra_lat[CLS_SNP][SHARER] = 0;
    expect_logged("SnpRespPull to a SnpInv", ERRC_UNEXPECTED_RSP, SHARER);
    expect_equal("SnpRespPull to a SnpInv: writer's err", last_done(WRITER, line).err, `GHA_ERR_OK);
    read_counter(STASH_COUNTER + 1, pulls_after);
    expect_equal("SnpRespPull to a SnpInv: STASH_PULL counts it", pulls_after - pulls_before, 1);
    line++;

    // CompAck for a stash from a requester other than the target, while the CompData is on its way
    caches[TARGET].pull_pct = 100;
    clear_error_log();
    clear_logs();
    mesh.cache_extra_lat[CLS_DAT][TARGET] = 100;
    send_stash(WRITER, line, STASH_WRITE_FULL, TARGET);
    snoop_tracker(line, TARGET, `GHA_SNP_STASH_UNIQUE, htid);
    waited = 0;
    while (htid >= 0 && waited < 2000 && !(port_check.stash_live.exists(htid) && port_check.stash_live[htid].beats == 2'b11)) begin
      wait_cycles(1);
      waited++;
    end
    if (htid >= 0) mesh.rogue[CLS_RSP].push_back(rogue_response(`GHA_RSP_COMP_ACK, OTHER, htid));
    wait_stash_done(line);
    mesh.cache_extra_lat[CLS_DAT][TARGET] = 0;
    expect_logged("CompAck from another requester", ERRC_UNEXPECTED_RSP, OTHER);
    expect_stash("CompAck from another requester", line, TARGET, `GHA_SNP_STASH_UNIQUE, 1);
    line++;

    // SnpResp with data to a stash snoop, then the target's own answer 100 cycles later
    for (int pull = 1; pull >= 0; pull--) begin
      caches[TARGET].pull_pct = pull ? 100 : 0;
      caches[TARGET].stash_delay = 100;
      clear_error_log();
      clear_logs();
      send_stash(WRITER, line, STASH_WRITE_FULL, TARGET);
      snoop_tracker(line, TARGET, `GHA_SNP_STASH_UNIQUE, htid);
      if (htid >= 0) begin
        f = rogue_response(`GHA_RSP_SNP_RESP, TARGET, htid);
        f.with_data = 1'b1;
        f.pass_dirty = 1'b1;
        mesh.rogue[CLS_RSP].push_back(f);
        // the data beats a little later, so that the response is the first error logged
        wait_cycles(4);
        for (int b = 0; b < 2; b++) begin
          f = '0;
          f.cls = CLS_DAT;
          f.opcode = {2'b0, `GHA_DAT_SNP_RESP_DATA};
          f.src = 4'(TARGET);
          f.htid = 7'(htid);
          f.beat = b[0];
          f.data = '1;
          mesh.rogue[CLS_DAT].push_back(f);
        end
      end
      wait_stash_done(line);
      caches[TARGET].stash_delay = 0;
      expect_logged("SnpResp with data to a stash snoop", ERRC_UNEXPECTED_RSP, TARGET);
      gha_tb.u_apb.read(REG_ERR_COUNT, value);
      expect_equal("SnpResp with data to a stash snoop: ERR_COUNT", value, 3);
      expect_stash("SnpResp with data to a stash snoop", line, TARGET, `GHA_SNP_STASH_UNIQUE, pull);
      line++;
    end

    // the target's CompAck before its CompData, which waits for the writer's late WrData
    caches[TARGET].pull_pct = 100;
    clear_error_log();
    clear_logs();
    mesh.home_extra_lat[CLS_DAT][WRITER] = 150;
    send_stash(WRITER, line, STASH_WRITE_FULL, TARGET);
    snoop_tracker(line, TARGET, `GHA_SNP_STASH_UNIQUE, htid);
    waited = 0;
    while (htid >= 0 && waited < 2000 && !(port_check.stash_live.exists(htid) && port_check.stash_live[htid].pulled)) begin
      wait_cycles(1);
      waited++;
    end
    if (htid >= 0) mesh.rogue[CLS_RSP].push_back(rogue_response(`GHA_RSP_COMP_ACK, TARGET, htid));
    wait_stash_done(line);
    mesh.home_extra_lat[CLS_DAT][WRITER] = 0;
    expect_logged("CompAck before the CompData", ERRC_UNEXPECTED_RSP, TARGET);
    if (last_stash(line, st) && st.data_first < 0) tb_error("CompAck before the CompData: no CompData to the target");
    expect_stash("CompAck before the CompData", line, TARGET, `GHA_SNP_STASH_UNIQUE, 1);

    finish_test();
  endtask
endmodule
