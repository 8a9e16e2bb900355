// A read behind an uncorrectable entry writes the dirty line and then reads
// it while its requester still owes CompAck. With a slow B, same-line
// requests of other requesters queue behind it and must not touch memory
// before that B.
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int B_LATENCY = 600;

  // whether the first AR of a line came in a later cycle than a B of that line
  bit first_ar_after_b[line_t];
  int b_settled[line_t];

  // The memory model counts the B of each line at the rising edge, so we
  // copy its count at the falling edge. The AR monitor then sees only the B
  // of earlier cycles, whatever order the two blocks run in.
  always @(negedge gha_tb.clk) b_settled = gha_tb.u_axi.b_seen;

  always @(posedge gha_tb.clk) begin
    if (gha_tb.rst_n && gha_tb.m_axi_arvalid && gha_tb.m_axi_arready) begin
      line_t line;
      line = gha_tb.m_axi_araddr[`GHA_ADDR_W-1:`GHA_OFFSET_W];
      if (!first_ar_after_b.exists(line)) first_ar_after_b[line] = b_settled.exists(line);
    end
  end

  task automatic broadcast(string what, line_t line, bit unique_read);
    int set;
    int waited;
    logic [31:0] value;
    set = set_of(line);
    if (sf_wildcard_sets.exists(set)) tb_error($sformatf("%s: set %0d already holds a wildcard", what, set));

    // the first op of the empty set writes the row of way 0 with a double-bit
    // error, and that row takes the dirty line of cache 1
    gha_tb.u_axi.write_latency = 20;
    sf_wildcard_sets[set] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, 0, 1));
    write_line(1, line);
    gha_tb.u_apb.read(REG_SF_INJECT, value);
    expect_equal({what, ": injection applied"}, value[0], 0);

    gha_tb.u_axi.write_latency = B_LATENCY;
    clear_logs();
    gha_tb.u_axi.b_seen.delete();
    first_ar_after_b.delete();

    // cache 3 reads: broadcast SnpCleanInv, cache 1 sends its dirty line,
    // memory write, then the miss read
    if (unique_read) do_store(3, line);
    else do_load(3, line);
    waited = 0;
    while (writes_of(line) == 0 && waited < 5000) begin
      wait_cycles(1);
      waited++;
    end
    expect_equal({what, ": broadcast read wrote the dirty line"}, writes_of(line), 1);
    expect_equal({what, ": broadcast reached the dirty holder"}, snoops_seen(line, `GHA_SNP_CLEAN_INV, 1, 0), 1);

    // a full write and a read queue behind it on the line
    do_write_unique(2, line, 1);
    waited = 0;
    while (arrival_of(2, line) < 0 && waited < 100) begin
      wait_cycles(1);
      waited++;
    end
    do_load(0, line);
    wait_cycles(40);
    expect_equal({what, ": queued requests at the home before the first B"}, !gha_tb.u_axi.b_seen.exists(line)
                 && arrival_of(2, line) >= 0 && arrival_of(0, line) >= 0, 1);

    wait_line(3, line, 5 * B_LATENCY);
    wait_line(2, line, 5 * B_LATENCY);
    wait_line(0, line, 5 * B_LATENCY);
    expect_equal({what, ": memory writes"}, writes_of(line), 2);
    expect_equal({what, ": memory reads"}, reads_of(line), 2);
    expect_equal({what, ": miss read after the B of the dirty line"}, first_ar_after_b.exists(line)
                 && first_ar_after_b[line] && gha_tb.u_axi.b_seen.exists(line), 1);
    expect_state(0, line, `GHA_ST_E);
  endtask

  task automatic run();
    quiet_mesh(4);
    wait_ready();
    gha_tb.u_axi.latency_jitter = 0;
    broadcast("ReadShared", 42'h31_0457, 0);
    broadcast("ReadUnique", 42'h33_0891, 1);
    finish_test();
  endtask
endmodule
