// Single handoff latency, shared by the hot line tests

// Worst latency of a lone ReadUnique served by a forward, over four lines
// from `base`. Cache 0 takes each line Modified, then cache 1 asks for it.
task automatic single_handoff_latency(line_t base, output longint latency);
  done_record_t done;
  latency = 0;
  for (int i = 0; i < 4; i++) begin
    write_line(0, base + i);
    write_line(1, base + i);
    done = last_done(1, base + i);
    if (!done.fwd) tb_error("the single handoff was not a forward");
    if (done.done - done.issued > latency) latency = done.done - done.issued;
  end
endtask
