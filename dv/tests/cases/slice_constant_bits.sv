// Lines whose low address bits are fixed, as the mesh's slice hash can
// leave them, still spread over every set
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  // Inject a single-bit error into the row of the set the specification
  // gives for `line`, let a miss of the line write that row, and read the
  // set back through a second request: the error log must name that set.
  task automatic check_set(line_t line, int reader);
    logic [31:0] value;
    int set;
    set = set_of(line);
    sf_wildcard_sets[set] = 1'b1;
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h103);
    gha_tb.u_apb.write(REG_INT_RAW, 32'h0);
    gha_tb.u_apb.write(REG_INT_STATUS, 32'h1ff);
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, 0, 0));
    read_line(0, line);
    gha_tb.u_apb.read(REG_SF_INJECT, value);
    if (value[0]) begin
      tb_error($sformatf("line %h: the miss wrote no row of set %h, the injection is still armed", line, set));
      gha_tb.u_apb.write(REG_SF_INJECT, 32'h0);
      sf_wildcard_sets.delete(set);
      return;
    end
    read_line(reader, line);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal($sformatf("line %h: logged class", line), value[3:0], ERRC_SF_CORRECTED);
    gha_tb.u_apb.read(REG_ERR_SET, value);
    expect_equal($sformatf("line %h: logged set", line), value[11:0], set);
    sf_wildcard_sets.delete(set);
  endtask

  task automatic run();
    int sets;
    int low_bits;
    int lines;
    line_t example;
    quiet_mesh(3);
    wait_ready();
    sets = 1 << cfg.set_w;

    // the specification's example
    example = 42'h48_D159_E26B;
    expect_equal("set of the example line", set_of(example), (cfg.n_req > 4) ? 'hF20 : 'h025);
    check_set(example, 1);

    // every line below has the same low SET_W bits
    low_bits = 'h2A5 & (sets - 1);
    for (int k = 1; k <= 4; k++) check_set((line_t'(k * 977) << cfg.set_w) | line_t'(low_bits), 1 + k % (cfg.n_req - 1));

    // four lines a way of one set all stay cached: with a low-bit index
    // they would share one set and recall each other
    lines = 4 * ((cfg.n_req > 4) ? 16 : 8);
    cfg.capacity = lines;
    cfg.miss_queue = 8;
    clear_logs();
    for (int k = 0; k < lines; k++) do_load(k % cfg.n_req, (line_t'(k + 100) << cfg.set_w) | line_t'(low_bits));
    wait_idle();
    expect_equal("snoops while filling", snoop_log.size(), 0);
    for (int k = 0; k < lines; k++) expect_state(k % cfg.n_req, (line_t'(k + 100) << cfg.set_w) | line_t'(low_bits), `GHA_ST_E);
    finish_test();
  endtask
endmodule
