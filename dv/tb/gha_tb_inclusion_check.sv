// Inclusion: every line valid in a cache is in the snoop filter with its bit set
`include "gha_defs.vh"

module gha_tb_inclusion_check #(
    parameter N_REQ = 16,
    parameter SF_WAYS = 16,
    parameter SF_SETS = 4096
) (
    input logic clk,
    input logic rst_n
);
  import gha_tb_pkg::*;

  localparam SET_W = $clog2(SF_SETS);
  localparam TAG_W = `GHA_LINE_W - SET_W;
  localparam REQ_W = $clog2(N_REQ);
  localparam EN_W = 1 + TAG_W + N_REQ + 1 + REQ_W;
  localparam EW = EN_W + `GHA_ECC_W;
  localparam ROW_W = SF_WAYS * EW + SF_WAYS - 1;
  localparam DEPTH = SF_SETS / `GHA_SF_BANKS;

  typedef logic [ROW_W-1:0] row_t;

  bit enable = 1;
  longint checks;

  function automatic row_t read_row(int bank, int row);
    case (bank)
      0: return gha_tb.u_dut.u_sf.g_bank[0].u_ram.u_shadow.rows[row];
      1: return gha_tb.u_dut.u_sf.g_bank[1].u_ram.u_shadow.rows[row];
      2: return gha_tb.u_dut.u_sf.g_bank[2].u_ram.u_shadow.rows[row];
      default: return gha_tb.u_dut.u_sf.g_bank[3].u_ram.u_shadow.rows[row];
    endcase
  endfunction

  function automatic void check_line(int cache, line_t line);
    int set;
    row_t value;
    logic [TAG_W-1:0] tag;
    set = set_of(line);
    if (sf_wildcard_sets.exists(set)) return;
    tag = TAG_W'(line >> SET_W);
    value = read_row(set % `GHA_SF_BANKS, set / `GHA_SF_BANKS);
    checks++;
    for (int w = 0; w < SF_WAYS; w++) begin
      logic [EW-1:0] way;
      way = value[w*EW+:EW];
      if (way[0] && way[1+:TAG_W] == tag && way[1+TAG_W+cache]) return;
    end
    tb_error($sformatf("inclusion: cache %0d holds line %h in %s, snoop filter set %0d has no entry with its bit",
                       cache, line, state_name(state_of(cache, line)), set));
  endfunction

  // way of the line's set that holds it, -1 when none
  function automatic int way_of(line_t line);
    int set;
    row_t value;
    logic [TAG_W-1:0] tag;
    set = set_of(line);
    tag = TAG_W'(line >> SET_W);
    value = read_row(set % `GHA_SF_BANKS, set / `GHA_SF_BANKS);
    for (int w = 0; w < SF_WAYS; w++) begin
      logic [EW-1:0] way;
      way = value[w*EW+:EW];
      if (way[0] === 1'b1 && way[1+:TAG_W] == tag) return w;
    end
    return -1;
  endfunction

  // ways of the line's set that hold it, which must never be more than one
  function automatic int ways_holding(line_t line);
    int set;
    int count;
    row_t value;
    logic [TAG_W-1:0] tag;
    set = set_of(line);
    tag = TAG_W'(line >> SET_W);
    value = read_row(set % `GHA_SF_BANKS, set / `GHA_SF_BANKS);
    count = 0;
    for (int w = 0; w < SF_WAYS; w++) begin
      logic [EW-1:0] way;
      way = value[w*EW+:EW];
      if (way[0] === 1'b1 && way[1+:TAG_W] == tag) count++;
    end
    return count;
  endfunction

  // presence and owner of the line's entry, for the final entry of a stash
  function automatic bit entry_of(line_t line, output logic [MAX_REQ-1:0] present, output bit owned, output int owner);
    int w;
    row_t value;
    logic [EW-1:0] way;
    present = '0;
    owned = 0;
    owner = -1;
    w = way_of(line);
    if (w < 0) return 0;
    value = read_row(set_of(line) % `GHA_SF_BANKS, set_of(line) / `GHA_SF_BANKS);
    way = value[w*EW+:EW];
    present = MAX_REQ'(way[1+TAG_W+:N_REQ]);
    owned = way[1+TAG_W+N_REQ];
    owner = owned ? int'(way[2+TAG_W+N_REQ+:REQ_W]) : -1;
    return 1;
  endfunction

  function automatic void check_set(int set);
    line_set_t lines;
    if (!set_lines.exists(set)) return;
    lines = set_lines[set];
    foreach (lines[line]) begin
      for (int r = 0; r < N_REQ; r++) if (state_of(r, line) != `GHA_ST_I) check_line(r, line);
    end
  endfunction

  // No way may name a requester that is offline. Ways of a set with an
  // injected uncorrectable error are skipped, because their bits are corrupt.
  function automatic void check_offline_row(int set, logic [N_REQ-1:0] offline);
    row_t value;
    if (offline == '0 || sf_wildcard_sets.exists(set)) return;
    value = read_row(set % `GHA_SF_BANKS, set / `GHA_SF_BANKS);
    for (int w = 0; w < SF_WAYS; w++) begin
      logic [EW-1:0] way;
      logic [N_REQ-1:0] present;
      way = value[w*EW+:EW];
      present = way[1+TAG_W+:N_REQ];
      if (way[0] === 1'b1 && (present & offline) != '0) begin
        tb_error($sformatf("snoop filter set %0d way %0d (tag %h) holds presence %b with offline requesters %b", set, w,
                           way[1+:TAG_W], present, offline));
      end
    end
  endfunction

  logic [3:0] bank_written;
  logic [$clog2(DEPTH)-1:0] bank_row[4];

  assign bank_written[0] = gha_tb.u_dut.u_sf.g_bank[0].u_ram.u_shadow.written;
  assign bank_written[1] = gha_tb.u_dut.u_sf.g_bank[1].u_ram.u_shadow.written;
  assign bank_written[2] = gha_tb.u_dut.u_sf.g_bank[2].u_ram.u_shadow.written;
  assign bank_written[3] = gha_tb.u_dut.u_sf.g_bank[3].u_ram.u_shadow.written;
  assign bank_row[0] = gha_tb.u_dut.u_sf.g_bank[0].u_ram.u_shadow.written_addr;
  assign bank_row[1] = gha_tb.u_dut.u_sf.g_bank[1].u_ram.u_shadow.written_addr;
  assign bank_row[2] = gha_tb.u_dut.u_sf.g_bank[2].u_ram.u_shadow.written_addr;
  assign bank_row[3] = gha_tb.u_dut.u_sf.g_bank[3].u_ram.u_shadow.written_addr;

  // Check after the edge, when rows and cache states have settled.
  always @(negedge clk) begin
    if (!rst_n || !enable) begin
      newly_valid.delete();
    end else begin
      for (int b = 0; b < `GHA_SF_BANKS; b++) begin
        if (bank_written[b]) check_set(int'(bank_row[b]) * `GHA_SF_BANKS + b);
      end
      while (newly_valid.size() > 0) begin
        cache_line_t entry;
        entry = newly_valid.pop_front();
        if (state_of(entry.cache, entry.line) != `GHA_ST_I) check_line(entry.cache, entry.line);
      end
    end
  end

  logic [N_REQ-1:0] online_last;
  logic [N_REQ-1:0] online_now;
  assign online_now = gha_tb.dom_ack;

  always @(negedge clk) begin
    if (!rst_n || !enable || !mesh.home_ready) begin
      online_last <= '0;
    end else begin
      if ((online_last & ~online_now) != '0) begin
        for (int set = 0; set < SF_SETS; set++) check_offline_row(set, online_last & ~online_now);
      end
      for (int b = 0; b < `GHA_SF_BANKS; b++) begin
        if (bank_written[b]) check_offline_row(int'(bank_row[b]) * `GHA_SF_BANKS + b, ~online_now);
      end
      online_last <= online_now;
    end
  end

endmodule
