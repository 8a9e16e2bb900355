// An exit walk under a saturated request port takes at most four times the idle one
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int IDLE_LEAVER = 1;
  localparam int LOADED_LEAVER = 2;
  localparam int SHARE = 4;

  bit counting;
  longint req_busy;
  longint req_cycles;
  longint held_back;

  // a requester with a request ready and no credit left
  function automatic bit starved(int r);
    return mesh.req_credits[r] == 0 && (caches[r].out_req.size() > 0 || mesh.to_home[CLS_REQ][r].size() > 0);
  endfunction

  always @(posedge gha_tb.clk) begin
    if (gha_tb.rst_n && counting) begin
      req_cycles++;
      if (gha_tb.s_req_valid) req_busy++;
      for (int r = 0; r < cfg.n_req; r++) begin
        if (r != LOADED_LEAVER && starved(r)) begin
          held_back++;
          break;
        end
      end
    end
  end

  // Neither leaver holds a line, so each exit is one pass that finds
  // nothing. Its time from DomainExit on s_req to the fall of dom_ack is
  // the pass and the wait for the transactions still running at its end.
  task automatic run();
    longint idle_exit;
    longint loaded_exit;
    real busy;
    quiet_mesh(1);
    cfg.random_lines = 1;
    cfg.capacity = 16;
    cfg.miss_queue = 16;
    cfg.traffic_pct = 100;
    cfg.pct_evict = 10;
    cfg.pct_io_write = 3;
    cfg.pct_clean = 3;
    keep_done_log = 0;
    caches[IDLE_LEAVER].paused = 1;
    caches[LOADED_LEAVER].paused = 1;
    wait_ready();

    // alone
    exit_domain(IDLE_LEAVER, 0);
    idle_exit = exit_walk_cycles[IDLE_LEAVER];
    enter_domain(IDLE_LEAVER);
    caches[IDLE_LEAVER].paused = 0;

    // every other requester keeps the request port full of random lines
    traffic_on = 1;
    wait_cycles(2000);
    req_busy = 0;
    req_cycles = 0;
    held_back = 0;
    counting = 1;
    exit_domain(LOADED_LEAVER, 0);
    counting = 0;
    loaded_exit = exit_walk_cycles[LOADED_LEAVER];
    busy = 100.0 * real'(req_busy) / real'(req_cycles > 0 ? req_cycles : 1);
    traffic_on = 0;
    wait_idle();

    figure_info("exit_walk_idle", real'(idle_exit), "cycles");
    figure_info("exit_walk_loaded", real'(loaded_exit), "cycles");
    figure_info("exit_walk_ratio", real'(loaded_exit) / real'(idle_exit), "");
    figure_info("exit_walk_req_busy", busy, "%");
    figure_info("exit_walk_held_back", 100.0 * real'(held_back) / real'(req_cycles), "%");
    if (idle_exit <= 0 || loaded_exit <= 0) tb_error("an exit was not measured");
    if (held_back < req_cycles * 9 / 10) begin
      tb_error($sformatf("a requester waited for a request credit in only %0d of the %0d cycles of the loaded exit",
                         held_back, req_cycles));
    end
    if (loaded_exit > SHARE * idle_exit) begin
      tb_error($sformatf("exit under load took %0d cycles, %0.2f times the %0d of the idle one, at most %0d allowed",
                         loaded_exit, real'(loaded_exit) / real'(idle_exit), idle_exit, SHARE * idle_exit));
    end
    enter_domain(LOADED_LEAVER);
    finish_test();
  endtask
endmodule
