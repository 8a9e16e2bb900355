// APB access timing seen through the CYCLE counter: reads return the start of the access phase, writes apply a cycle later
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic access_read(logic [11:0] addr, output logic [31:0] value, output longint seen_at);
    bit slverr;
    gha_tb.u_dbg.read_checked(addr, value, slverr, seen_at);
    if (slverr) tb_error($sformatf("read of %h answered PSLVERR", addr));
  endtask

  task automatic access_write(logic [11:0] addr, logic [31:0] data, output longint done_at);
    bit slverr;
    gha_tb.u_dbg.write_strobed(addr, data, 4'hF, slverr);
    done_at = gha_tb.u_dbg.now();
    if (slverr) tb_error($sformatf("write of %h answered PSLVERR", addr));
  endtask

  task automatic run();
    logic [31:0] value;
    logic [31:0] frozen;
    logic [31:0] second;
    longint seen_at;
    longint later_at;
    longint done_at;
    longint unfrozen_at;
    quiet_mesh(4);
    wait_ready();

    // Counter 0 selects CYCLE from reset and has counted cycles 0 to a - 1
    // when a read's access phase begins in cycle a, or 0 to a if the count
    // of cycle a itself is already visible.
    access_read(reg_evc_lo(0), value, seen_at);
    if (value != seen_at && value != seen_at + 1) begin
      tb_error($sformatf("CYCLE counter read %0d in an access phase beginning in cycle %0d, expected %0d or %0d", value,
                         seen_at, seen_at, seen_at + 1));
    end
    access_read(reg_evc_lo(0), second, later_at);
    expect_equal("CYCLE counter between two reads", second - value, later_at - seen_at);

    // A write of FREEZE completing in cycle c applies from c + 1, so an
    // unfreeze and a freeze bracket exactly the cycles between their
    // completions, and a read after the unfreeze sees the cycles counted
    // up to the start of its access phase.
    access_write(REG_EVC_CTRL, 32'h1, done_at);
    access_read(reg_evc_lo(0), frozen, seen_at);
    wait_cycles(7);
    access_read(reg_evc_lo(0), value, seen_at);
    expect_equal("CYCLE counter frozen", value, frozen);
    access_write(REG_EVC_CTRL, 32'h0, unfrozen_at);
    access_read(reg_evc_lo(0), value, seen_at);
    if (value - frozen != seen_at - 1 - unfrozen_at && value - frozen != seen_at - unfrozen_at) begin
      tb_error($sformatf("CYCLE counter: unfrozen by a write completing in cycle %0d, a read beginning in cycle %0d %s %0d",
                         unfrozen_at, seen_at, "saw a count of", value - frozen));
    end
    access_write(REG_EVC_CTRL, 32'h1, done_at);
    access_read(reg_evc_lo(0), second, seen_at);
    expect_equal("CYCLE cycles counted between two freezes", second - frozen, done_at - unfrozen_at);
    access_write(REG_EVC_CTRL, 32'h0, done_at);

    read_line(0, 42'h5_0080);
    finish_test();
  endtask
endmodule
