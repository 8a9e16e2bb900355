// Raising WI_THROTTLE.LIMIT, or turning the throttle off, returns the withheld credits at once
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int THROTTLED = 1;
  localparam int RETURN_BOUND = THROTTLE_RETURN_BOUND;

  function automatic logic [31:0] throttle_value(bit enable, int limit);
    return 32'(enable) | (32'(THROTTLED) << 4) | (32'(limit) << 8);
  endfunction

  // Write the throttle and check the credit pulses to the requester that
  // follow: `returned` of them, one a cycle, the first within the bound.
  task automatic write_and_count(string what, logic [31:0] value, int returned);
    longint done;
    longint first;
    longint last;
    int seen;
    gha_tb.u_apb.write(REG_WI_THROTTLE, value);
    done = cycle;
    wait_cycles(RETURN_BOUND + returned + 20);
    seen  = 0;
    first = -1;
    last  = -1;
    foreach (mesh.req_credit_log[i]) begin
      if (mesh.req_credit_log[i].when <= done - 2 || mesh.req_credit_log[i].flit.src != THROTTLED) continue;
      if (seen == 0) first = mesh.req_credit_log[i].when;
      else if (mesh.req_credit_log[i].when != last + 1) begin
        tb_error($sformatf(
                 "%s: credit %0d in cycle %0d, not one cycle after the last (%0d)",
                 what,
                 seen + 1,
                 mesh.req_credit_log[i].when,
                 last
                 ));
      end
      last = mesh.req_credit_log[i].when;
      seen++;
    end
    expect_equal({what, ": credits returned"}, seen, returned);
    if (returned > 0 && (first < done || first > done + RETURN_BOUND)) begin
      tb_error($sformatf("%s: write completed in cycle %0d, first credit in cycle %0d", what, done, first));
    end else if (returned > 0) begin
      note($sformatf("%s: first credit %0d cycles after the write", what, first - done));
    end
    expect_equal({what, ": credits held"}, mesh.req_credits[THROTTLED], returned + credits_before);
  endtask

  int credits_before;

  // four reads one after another, which leave the requester at the limit
  task automatic spend(line_t base);
    for (int i = 0; i < `GHA_REQ_CREDITS; i++) read_line(THROTTLED, base + line_t'(i));
    wait_cycles(20);
    credits_before = mesh.req_credits[THROTTLED];
  endtask

  task automatic run();
    quiet_mesh(4);
    cfg.capacity = 1000;
    wait_ready();

    // a limit of 0: the requester spends its four credits and gets none back
    gha_tb.u_apb.write(REG_WI_THROTTLE, throttle_value(1, 0));
    spend(42'h6_1000);
    expect_equal("credits held under a limit of 0", credits_before, 0);

    write_and_count("limit raised from 0 to 3", throttle_value(1, 3), 3);
    credits_before = mesh.req_credits[THROTTLED];
    write_and_count("limit raised from 3 to 4", throttle_value(1, 4), 1);

    // lowered to 1 and spent down to it, then the throttle turned off
    gha_tb.u_apb.write(REG_WI_THROTTLE, throttle_value(1, 1));
    spend(42'h6_2000);
    expect_equal("credits held under a limit of 1", credits_before, 1);
    write_and_count("throttle off", throttle_value(0, 1), 3);

    // a raise above 4 acts as 4
    gha_tb.u_apb.write(REG_WI_THROTTLE, throttle_value(1, 2));
    spend(42'h6_3000);
    expect_equal("credits held under a limit of 2", credits_before, 2);
    write_and_count("limit raised from 2 to 7", throttle_value(1, 7), 2);
    gha_tb.u_apb.write(REG_WI_THROTTLE, WI_THROTTLE_RESET);
    finish_test();
  endtask
endmodule
