// Exit walk recalls of a wildcard line beside a lone atomic whose B is held
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_atomic_mix.svh"

  localparam int B_LATENCY = 500;
  localparam int SLOW_SNOOP = 200;
  localparam int LEAVING = 0;
  localparam int SENDER = 1;
  localparam int SLOW_CACHE = 3;
  localparam int N_TRK_MAX = 128;
  localparam int SWEEP_BEFORE = 6;
  localparam int SWEEP_AFTER = 40;

  typedef enum int {
    MEET_ARRIVAL,
    MEET_COMPLETION,
    MEET_AW
  } meet_t;

  // memory write of the atomic's allocation, -1 when none
  function automatic int atomic_write(atomic_t a);
    foreach (write_log[i]) begin
      if (write_log[i].line == a.line && write_log[i].id == a.htid && write_log[i].address > a.arrival
          && allocation_at(int'(a.htid), write_log[i].address).serial == atomic_serial(a))
        return i;
    end
    return -1;
  endfunction

  // The recall waits for every live transaction of its line, so none of its
  // snoops and no other memory access of the line may come before the B of
  // the atomic's write. Returns the cycle in which a walk recall of the line
  // was allocated while the atomic was live, -1 for none.
  function automatic longint check_round(string what, line_t line, longint from);
    atomic_t a;
    longint serial;
    longint started;
    longint b;
    int write;
    longint met;
    int recall_snoops;
    bit dumped;
    a = last_atomic(SENDER, line);
    if (a.completed < 0) return -1;
    serial = atomic_serial(a);
    started = -1;
    foreach (allocations[trk]) begin
      for (int i = 0; i < allocations[trk].size(); i++) if (allocations[trk][i].serial == serial) started = allocations[trk][i].when;
    end
    write = atomic_write(a);
    if (serial < 0 || started < 0) begin
      tb_error($sformatf("%s: no tracker allocation found for the atomic of tracker %0d", what, a.htid));
      return -1;
    end
    if (write < 0 || write_log[write].response < 0) begin
      tb_error($sformatf("%s: the lone atomic (tracker %0d) wrote no memory or got no B", what, a.htid));
      return -1;
    end
    b = write_log[write].response;
    note($sformatf("%s: atomic of tracker %0d allocated in cycle %0d, completed in cycle %0d, AW in cycle %0d, B in cycle %0d",
                   what, a.htid, started, a.completed, write_log[write].address, b));
    if (b - write_log[write].address < B_LATENCY) begin
      tb_error($sformatf("%s: B came %0d cycles after the AW, the memory was to hold it %0d", what,
                         b - write_log[write].address, B_LATENCY));
    end

    // the walk's recall met the atomic
    met = -1;
    foreach (allocations[trk]) begin
      for (int i = 0; i < allocations[trk].size(); i++) begin
        allocation_t r;
        r = allocations[trk][i];
        if (!r.recall || !r.walk || r.line != line || r.when < from) continue;
        note($sformatf("%s: walk recall of line %h on tracker %0d allocated in cycle %0d", what, line, trk, r.when));
        if (r.when >= started && r.when <= b) met = r.when;
      end
    end

    // its snoops after the B
    recall_snoops = 0;
    dumped = 0;
    foreach (snoop_log[k]) begin
      allocation_t owner;
      if (snoop_log[k].line != line || snoop_log[k].when < from) continue;
      owner = allocation_at(int'(snoop_log[k].htid), snoop_log[k].when);
      if (owner.serial == serial) continue;
      recall_snoops++;
      if (!owner.recall || owner.line != line) begin
        tb_error($sformatf("%s: snoop of line %h in cycle %0d (tracker %0d) belongs neither to the atomic nor to a recall of the line",
                           what, line, snoop_log[k].when, snoop_log[k].htid));
      end
      if (snoop_log[k].when <= b) begin
        tb_error($sformatf("%s: recall snoop (opcode %0d, tracker %0d, to %0d) of line %h in cycle %0d, before the B of the lone atomic's memory write in cycle %0d (atomic of tracker %0d allocated in cycle %0d, completed in cycle %0d)",
                           what, snoop_log[k].opcode, snoop_log[k].htid, snoop_log[k].tgt, line, snoop_log[k].when, b,
                           a.htid, started, a.completed));
        if (!dumped) dump_line_events(line, started - 20, b + 100);
        dumped = 1;
      end
    end
    if (recall_snoops == 0) tb_error($sformatf("%s: the walk sent no recall snoop of line %h", what, line));

    // no other memory access of the line inside the atomic's
    foreach (ar_log[i]) begin
      if (ar_log[i].line == line && ar_log[i].when >= started && ar_log[i].when <= b
          && allocation_at(int'(ar_log[i].id), ar_log[i].when).serial != serial) begin
        tb_error($sformatf("%s: AR of line %h (id %0d) in cycle %0d, inside the lone atomic's access that ends with its B in cycle %0d",
                           what, line, ar_log[i].id, ar_log[i].when, b));
      end
    end
    foreach (write_log[i]) begin
      if (i != write && write_log[i].line == line && write_log[i].address >= started && write_log[i].address <= b) begin
        tb_error($sformatf("%s: AW of line %h (id %0d) in cycle %0d, before the lone atomic's B in cycle %0d",
                           what, line, write_log[i].id, write_log[i].address, b));
      end
    end
    note($sformatf("%s: %0d recall snoops of line %h", what, recall_snoops, line));
    return met;
  endfunction

  // first cycles in which each tracker showed as executing
  longint exec_rise[int][$];
  logic [N_TRK_MAX-1:0] exec_last;

  always @(posedge gha_tb.clk) begin
    logic [N_TRK_MAX-1:0] exec_now;
    exec_now = N_TRK_MAX'(gha_tb.u_dut.u_trk.u_chain.exec_started);
    if (gha_tb.rst_n === 1'b1) begin
      for (int trk = 0; trk < N_TRK_MAX; trk++) if (exec_now[trk] && !exec_last[trk]) exec_rise[trk].push_back(cycle);
    end
    exec_last = exec_now;
  end

  // execute pick of the atomic's allocation, -1 when none
  function automatic longint exec_of(atomic_t a);
    allocation_t owner;
    int trk;
    trk = int'(a.htid);
    owner = allocation_at(trk, a.completed);
    if (!exec_rise.exists(trk)) return -1;
    for (int i = 0; i < exec_rise[trk].size(); i++) if (exec_rise[trk][i] >= owner.when) return exec_rise[trk][i];
    return -1;
  endfunction

  // The atomic is alone on its line, and the DomainExit leaves `delay`
  // cycles after the named point, so that the walk comes to the set then.
  // Returns the cycle of the walk recall's allocation less that of the
  // atomic's execute pick.
  task automatic meet(meet_t point, int delay, line_t line, string what, output longint recall_to_exec,
                      output longint exit_to_recall);
    int waited;
    int completions;
    longint from;
    longint exit_start;
    longint recall;
    atomic_t a;
    clear_logs();
    from = cycle;
    completions = atomic_log.size();
    mesh.cache_extra_lat[CLS_SNP][SLOW_CACHE] = SLOW_SNOOP;
    do_atomic_arrived(SENDER, `GHA_REQ_ATOMIC_LOAD, line, COUNTER_OFFSET, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 1);
    waited = 0;
    case (point)
      MEET_COMPLETION: while (atomic_log.size() == completions && waited < 5000) begin
        wait_cycles(1);
        waited++;
      end
      MEET_AW: while (writes_of(line) == 0 && waited < 5000) begin
        wait_cycles(1);
        waited++;
      end
      default: ;
    endcase
    if (waited >= 5000) tb_error($sformatf("%s: the atomic did not reach its point", what));
    wait_cycles(delay);
    if (atomic_log.size() > completions + 1) tb_error($sformatf("%s: more than one atomic on line %h", what, line));
    exit_start = cycle;
    exit_domain(LEAVING, 0);
    mesh.cache_extra_lat[CLS_SNP][SLOW_CACHE] = 0;
    wait_atomics(SENDER);
    wait_idle();
    wait_memory_quiet(50);

    recall = check_round(what, line, from);
    if (recall < 0) begin
      tb_error($sformatf("%s: no walk recall of line %h was allocated while the atomic was live", what, line));
    end
    a = last_atomic(SENDER, line);
    if (exec_of(a) < 0) tb_error($sformatf("%s: no execute pick seen for the atomic of tracker %0d", what, a.htid));
    recall_to_exec = recall - exec_of(a);
    exit_to_recall = recall - exit_start;
    note($sformatf("%s: walk recall allocated %0d cycles after the DomainExit started and %0d after the execute pick",
                   what, exit_to_recall, recall_to_exec));
    check_counter(line, what);
    enter_domain(LEAVING);
  endtask

  task automatic run();
    int set;
    line_t line;
    line_t other;
    line_t rebuilt;
    longint recall_to_exec;
    longint exit_to_recall;
    longint recall_delay;
    longint exec_delay;
    int picked;
    picked = 0;
    quiet_mesh(4);
    wait_ready();

    // a set that the walk reaches within a few cycles of a pass start
    line = 42'h61_0000;
    while (set_of(line) != 2) line++;
    set = set_of(line);
    other = same_set_line(line, 2);

    rebuild_wildcard_line(SENDER, LEAVING, line, other, rebuilt);
    if (rebuilt == other) tb_error($sformatf("rebuilt line %h is a line in a good way", rebuilt));
    enter_domain(LEAVING);

    // The lone atomic's B is held back. The first round measures the cycles
    // from the start of an exit to the walk's recall and from the atomic's
    // arrival to its execute pick, and the sweep then puts the recall on
    // every cycle from a few before the pick to past the AW.
    gha_tb.u_axi.write_latency = B_LATENCY;
    gha_tb.u_axi.latency_jitter = 0;
    meet(MEET_ARRIVAL, 0, rebuilt, "walk during the atomic's snoops", recall_to_exec, exit_to_recall);
    exec_delay = recall_to_exec < 0 ? exit_to_recall - recall_to_exec : -1;
    if (exec_delay < exit_to_recall + SWEEP_BEFORE) begin
      tb_error($sformatf("the execute pick came %0d cycles after the arrival, too soon to sweep", exec_delay));
    end else begin
      for (int offset = -SWEEP_BEFORE; offset <= SWEEP_AFTER; offset++) begin
        meet(MEET_ARRIVAL, int'(exec_delay - exit_to_recall) + offset, rebuilt,
             $sformatf("walk %0d cycles from the execute pick", offset), recall_to_exec, recall_delay);
        if (recall_to_exec >= 0 && recall_to_exec <= 2) picked++;
      end
      if (picked == 0) tb_error("no walk recall fell on the cycles of the execute pick");
    end
    meet(MEET_COMPLETION, 0, rebuilt, "walk at the atomic's completion", recall_to_exec, recall_delay);
    meet(MEET_AW, B_LATENCY / 3, rebuilt, "walk while the atomic waits for its B", recall_to_exec, recall_delay);
    gha_tb.u_axi.write_latency = 20;

    // memory and a read of the line against the image
    expect_equal("memory of the rebuilt line against the image", mem_read_line(rebuilt) === image_get(rebuilt), 1);
    read_line(2, rebuilt);
    finish_test();
  endtask
endmodule
