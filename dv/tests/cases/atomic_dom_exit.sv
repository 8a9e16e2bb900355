// A requester leaves the domain with atomics in flight behind a slow
// owner: the exit ends only after they have completed, and the requester
// comes back and sends more
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t base;
    int leaving;
    longint last_completion;
    base = 42'ha_6000;
    leaving = 2;
    quiet_mesh(4);
    wait_ready();

    for (int round = 0; round < 3; round++) begin
      // cache 0 owns the lines and answers late
      for (int i = 0; i < 4; i++) write_line(0, base + round * 8 + i);
      mesh.cache_extra_lat[CLS_SNP][0] = 150;
      for (int i = 0; i < 4; i++) begin
        do_atomic(leaving, `GHA_REQ_ATOMIC_STORE + 4'(i), base + round * 8 + i, 6'(i * 8), 0, `GHA_ATSIZE_8, 64'(i));
        do_atomic(1, `GHA_REQ_ATOMIC_LOAD, base + round * 8 + i, 6'(i * 8), `GHA_ATOP_ADD, `GHA_ATSIZE_8, 1);
      end

      // DomainExit goes out while every atomic still waits
      wait_cycles(10);
      if (caches[leaving].atomics.num() == 0) tb_error("the atomics finished before the exit started");
      exit_domain(leaving, 0, 1);
      mesh.cache_extra_lat[CLS_SNP][0] = 0;
      last_completion = -1;
      foreach (atomic_log[i]) begin
        if (atomic_log[i].cache == leaving && atomic_log[i].completed > last_completion) last_completion = atomic_log[i].completed;
      end
      if (last_completion < 0 || last_completion >= dom_ack_fall[leaving]) begin
        tb_error($sformatf("dom_ack fell in cycle %0d, the last atomic completed in cycle %0d", dom_ack_fall[leaving],
                           last_completion));
      end
      wait_atomics(1);
      enter_domain(leaving);
      for (int i = 0; i < 4; i++) begin
        atomic_line(leaving, `GHA_REQ_ATOMIC_LOAD, base + round * 8 + i, 6'(i * 8), `GHA_ATOP_ADD, `GHA_ATSIZE_8, 0);
      end
    end
    finish_test();
  endtask
endmodule
