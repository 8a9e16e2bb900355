// Wildcard cases: every way of the case's set turned into a wildcard. The including case sets set,
// ways and line_of.

// Turn way w of the set into a wildcard with the row write of a read of a
// new line, for every way in turn. With one good way left the set still
// holds the read's entry.
task automatic wildcard_every_way();
  logic [31:0] value;
  line_t line;
  int reader;
  sf_wildcard_sets[set] = 1'b1;
  for (int w = 0; w < ways; w++) begin
    line = line_of(10 + w);
    reader = w % cfg.n_req;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, w, 1));
    read_line(reader, line);
    gha_tb.u_apb.read(REG_SF_INJECT, value);
    expect_equal($sformatf("injection into way %0d applied", w), value[0], 0);
    evict_line(reader, line);
  end
endtask
