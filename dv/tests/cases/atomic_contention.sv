// Every requester mixes atomics with reads and writes on two lines at once
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_atomic_mix.svh"

  task automatic run();
    line_t lines[2];
    int kinds[string];
    int sizes[int];
    int hits;
    int misses;
    lines[0] = 42'h5c_1234;
    lines[1] = 42'h5c_1235;
    cfg.capacity = 8;
    cfg.miss_queue = 4;
    cfg.pct_silent_drop = 30;
    cfg.snp_delay_min = 5;
    cfg.snp_delay_max = 60;
    cfg.home_in_stall_pct = 10;
    cfg.crd_stall_pct = 10;
    cfg.out_credits = 4;
    gha_tb.u_axi.reorder = 1;
    gha_tb.u_axi.interleave = 1;
    gha_tb.u_axi.read_latency = 30;
    gha_tb.u_axi.latency_jitter = 40;
    gha_tb.u_axi.ready_stall_pct = 15;
    keep_done_log = 0;
    wait_ready();

    // S lines are kept a while so that stores become Upgrades
    for (int step = 0; step < 25000; step++) begin
      for (int r = 0; r < cfg.n_req; r++) begin
        line_t line;
        int roll;
        if (!chance(20)) continue;
        line = lines[$urandom % 2];
        roll = $urandom % 100;
        if (roll < 45) begin
          if (atomic_allowed(r, line)) void'(send_mixed_atomic(r, line, 0));
        end else if (roll < 52) begin
          void'(caches[r].evict(line, 0));
        end else if (roll < 58) begin
          void'(caches[r].write_unique(line, chance(50)));
        end else if (roll < 78) begin
          void'(caches[r].store(line));
        end else begin
          void'(caches[r].load(line));
        end
      end
      wait_cycles(1);
    end
    wait_idle();

    // Every requester races a compare of one field from the same old value,
    // so exactly one of them swaps on each line, at every compare size.
    for (int size = 0; size <= 4; size++) begin
      int bytes;
      int first;
      logic [5:0] offset;
      bytes = atomic_bytes(3'(size));
      offset = 6'(($urandom % (64 / bytes)) * bytes);
      for (int r = 0; r < cfg.n_req; r++) begin
        for (int l = 0; l < 2; l++) if (caches[r].get_state(lines[l]) != `GHA_ST_I) evict_line(r, lines[l]);
      end
      first = atomic_log.size();
      for (int l = 0; l < 2; l++) begin
        atomic_value_t current;
        current = line_field(image_get(lines[l]), int'(offset), bytes);
        for (int r = 0; r < cfg.n_req; r++) begin
          do_atomic(r, `GHA_REQ_ATOMIC_COMPARE, lines[l], offset, 0, 3'(size), current,
                    (current + atomic_value_t'(r + 1)) & atomic_mask(3'(size)));
        end
      end
      for (int r = 0; r < cfg.n_req; r++) wait_atomics(r);
      for (int l = 0; l < 2; l++) begin
        int swapped;
        swapped = 0;
        for (int i = first; i < atomic_log.size(); i++) begin
          if (atomic_log[i].line == lines[l]
              && atomic_log[i].old_value == beat_field(atomic_log[i].operand, int'(offset[4:0]), bytes)) swapped++;
        end
        expect_equal($sformatf("compares of size %0d on line %h that swapped", bytes, lines[l]), swapped, 1);
      end
    end

    // every kind, size and compare outcome took part
    foreach (atomic_log[i]) begin
      kinds[atomic_name(atomic_log[i].op, atomic_log[i].atop)]++;
      sizes[int'(atomic_log[i].size)]++;
    end
    compare_outcomes(hits, misses);
    note($sformatf("%0d atomics of %0d kinds and %0d sizes, compares %0d hit %0d missed, %0d Upgrades served with data",
                   atomic_log.size(), kinds.num(), sizes.num(), hits, misses, upgrades_with_data()));
    expect_equal("atomic kinds", kinds.num(), 18);
    expect_equal("atomic sizes", sizes.num(), 5);
    if (hits == 0 || misses == 0) tb_error("compares did not both hit and miss");
    finish_test();
  endtask

  function automatic int upgrades_with_data();
    int count;
    count = 0;
    for (int r = 0; r < cfg.n_req; r++) count += caches[r].upgrades_converted;
    return count;
  endfunction
endmodule
