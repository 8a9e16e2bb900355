// Unit testbench of the snoop filter pipeline
`include "gha_defs.vh"

// The testbench plays ingress, the tracker, back-invalidation, the decision
// and the register block around gha_sf. It keeps its own copy of every RAM
// row, decodes it with its own SECDED model and predicts the S5 record, the
// victim, the row written at S6, the issue pick and the bank and interlock
// rules. The row contents at time zero are random and must be swept away.
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// The testbench is behavioural: it updates its model with blocking assignments at the
// clock edges and mixes int arithmetic with field widths on purpose.
module tb_gha_sf;

`ifdef GHA_SMALL
  localparam N_REQ = 4;
  localparam N_TRK = 32;
  localparam SF_WAYS = 8;
  localparam SF_SETS = 1024;
  localparam TILE_W = 128;
  localparam TILE_ROWS = 1;
  localparam TILE_COLS = 3;
  `define GHA_TB_TILE(b, r, c) dut.g_bank[b].u_ram.g_macros.g_row[r].g_col[c].g_narrow.u_macro
`else
  localparam N_REQ = 16;
  localparam N_TRK = 128;
  localparam SF_WAYS = 16;
  localparam SF_SETS = 4096;
  localparam TILE_W = 256;
  localparam TILE_ROWS = 4;
  localparam TILE_COLS = 4;
  `define GHA_TB_TILE(b, r, c) dut.g_bank[b].u_ram.g_macros.g_row[r].g_col[c].g_wide.u_macro
`endif

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);
  localparam SET_W = $clog2(SF_SETS);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam TAG_W = 42 - SET_W;
  localparam BANKS = 4;
  localparam DEPTH = SF_SETS / BANKS;
  localparam EN_W = 1 + TAG_W + N_REQ + 1 + REQ_W;
  localparam CW = EN_W + 7;
  localparam ROW_BITS = SF_WAYS * CW + SF_WAYS - 1;
  localparam EXPECT_ROW_BITS = (SF_WAYS == 16) ? 959 : 383;

  localparam TRAFFIC_CYCLES = 30000;
  localparam POOL_SETS = 8;
  localparam POOL_LINES = SF_WAYS + 10;

  // clock, reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic             new_valid = 0;
  logic [      3:0] new_opcode = 0;
  logic [REQ_W-1:0] new_src = 0;
  logic [      7:0] new_txn_id = 0;
  logic [      1:0] new_qos = 0;
  logic [     41:0] new_line = 0;
  logic [SET_W-1:0] new_set = 0;
  logic             new_grant;
  logic             hf_valid = 0;
  logic [      2:0] hf_type = 0;
  logic [TRK_W-1:0] hf_trk = 0, hf_trk2 = 0;
  logic [     41:0] hf_line = 0;
  logic [SET_W-1:0] hf_set = 0;
  logic             hf_now = 0;
  logic             hf_queue_valid = 0;
  logic [SET_W-1:0] hf_queue_set = 0;
  logic             hf_from_ack = 0;
  logic             hf_grant;
  logic             wake_valid = 0;
  logic [TRK_W-1:0] wake_trk = 0;
  logic [     41:0] wake_line = 0;
  logic [SET_W-1:0] wake_set = 0;
  logic             wake_grant;
  logic             bi_valid = 0;
  logic [      2:0] bi_type = 0;
  logic [TRK_W-1:0] bi_trk = 0, bi_trk2 = 0;
  logic [       41:0] bi_line = 0;
  logic [  SET_W-1:0] bi_set = 0;
  logic               bi_grant;
  logic [        3:0] issue_bank_ok;
  logic [        3:0] pipe_set_valid;
  logic [4*SET_W-1:0] pipe_set;
  logic               s2_valid;
  logic [        2:0] s2_type;
  logic [TRK_W-1:0] s2_trk, s2_trk2;
  logic [     41:0] s2_line;
  logic [SET_W-1:0] s2_set;
  logic [      3:0] s2_opcode;
  logic [REQ_W-1:0] s2_src;
  logic [      7:0] s2_txn_id;
  logic [      1:0] s2_qos;
  logic [TRK_W-1:0] s2_alloc_trk = 0;
  logic             s3_chained = 0;
  logic             s4_valid;
  logic [      2:0] s4_type;
  logic [TRK_W-1:0] s4_trk, s4_trk2;
  logic [SET_W-1:0] s4_set;
  logic [SF_WAYS-1:0] s4_busy_ways = 0, s4_reserved_ways = 0, way_disable = 0;
  logic force_bcast = 0;
  logic s5_force_bcast;
  logic inj_arm = 0, inj_double = 0;
  logic [SET_W-1:0] inj_set = 0;
  logic [WAY_W-1:0] inj_way = 0;
  logic             inj_done;
  logic             s5_valid;
  logic [      2:0] s5_type;
  logic [TRK_W-1:0] s5_trk, s5_trk2;
  logic [     41:0] s5_line;
  logic [SET_W-1:0] s5_set;
  logic             s5_hit;
  logic [WAY_W-1:0] s5_hit_way;
  logic [N_REQ-1:0] s5_presence;
  logic             s5_owner_valid;
  logic [REQ_W-1:0] s5_owner;
  logic s5_wildcard, s5_no_good_way, s5_way_valid, s5_way_free, s5_victim_busy;
  logic [WAY_W-1:0] s5_way;
  logic [     41:0] s5_victim_line;
  logic [N_REQ-1:0] s5_victim_presence;
  logic             s5_victim_owner_valid;
  logic [REQ_W-1:0] s5_victim_owner;
  logic wr_en = 0, wr_valid = 0, wr_owner_valid = 0;
  logic victim_taken = 0;
  logic [WAY_W-1:0] wr_way = 0;
  logic [N_REQ-1:0] wr_presence = 0;
  logic [REQ_W-1:0] wr_owner = 0;
  logic ecc_corr_valid, ecc_uncorr_valid;
  logic [SET_W-1:0] ecc_set;
  logic [WAY_W-1:0] ecc_way;
  logic [      6:0] ecc_syndrome;
  logic evt_op_issue, evt_hit, evt_miss, evt_victim, evt_bank_block;
  logic sweep_done;
  logic sweep_last;

  gha_sf #(
      .N_REQ  (N_REQ),
      .N_TRK  (N_TRK),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sweep_done           (sweep_done),
      .sweep_last           (sweep_last),
      .new_valid            (new_valid),
      .new_opcode           (new_opcode),
      .new_src              (new_src),
      .new_txn_id           (new_txn_id),
      .new_qos              (new_qos),
      .new_atomic_op        ('0),
      .new_atomic_size      ('0),
      .new_atomic_offset    ('0),
      .new_malformed        (1'b0),
      .new_stash            (1'b0),
      .new_stash_tgt        ('0),
      .new_line             (new_line),
      .new_set              (new_set),
      .new_grant            (new_grant),
      .hf_valid             (hf_valid),
      .hf_type              (hf_type),
      .hf_trk               (hf_trk),
      .hf_trk2              (hf_trk2),
      .hf_line              (hf_line),
      .hf_set               (hf_set),
      .hf_now               (hf_now),
      .hf_queue_valid       (hf_queue_valid),
      .hf_queue_set         (hf_queue_set),
      .hf_grant             (hf_grant),
      .wake_valid           (wake_valid),
      .wake_trk             (wake_trk),
      .wake_line            (wake_line),
      .wake_set             (wake_set),
      .wake_grant           (wake_grant),
      .bi_valid             (bi_valid),
      .bi_type              (bi_type),
      .bi_trk               (bi_trk),
      .bi_trk2              (bi_trk2),
      .bi_line              (bi_line),
      .bi_set               (bi_set),
      .bi_grant             (bi_grant),
      .walk_valid           (1'b0),
      .walk_set             ('0),
      .walk_req             ('0),
      .walk_cursor          ('0),
      .walk_grant           (),
      .issue_bank_ok        (issue_bank_ok),
      .pipe_set_valid       (pipe_set_valid),
      .pipe_set             (pipe_set),
      .s2_valid             (s2_valid),
      .s2_type              (s2_type),
      .s2_trk               (s2_trk),
      .s2_trk2              (s2_trk2),
      .s2_line              (s2_line),
      .s2_set               (s2_set),
      .s2_opcode            (s2_opcode),
      .s2_src               (s2_src),
      .s2_txn_id            (s2_txn_id),
      .s2_qos               (s2_qos),
      .s2_alloc_trk         (s2_alloc_trk),
      .s3_chained           (s3_chained),
      .s4_valid             (s4_valid),
      .s4_type              (s4_type),
      .s4_trk               (s4_trk),
      .s4_trk2              (s4_trk2),
      .s4_set               (s4_set),
      .s4_busy_ways         (s4_busy_ways),
      .s4_reserved_ways     (s4_reserved_ways),
      .way_disable          (way_disable),
      .force_bcast          (force_bcast),
      .stash_en             (1'b1),
      .inj_arm              (inj_arm),
      .inj_double           (inj_double),
      .inj_set              (inj_set),
      .inj_way              (inj_way),
      .inj_done             (inj_done),
      .s5_valid             (s5_valid),
      .s5_type              (s5_type),
      .s5_trk               (s5_trk),
      .s5_trk2              (s5_trk2),
      .s5_line              (s5_line),
      .s5_set               (s5_set),
      .s5_hit               (s5_hit),
      .s5_hit_way           (s5_hit_way),
      .s5_presence          (s5_presence),
      .s5_owner_valid       (s5_owner_valid),
      .s5_owner             (s5_owner),
      .s5_wildcard          (s5_wildcard),
      .s5_no_good_way       (s5_no_good_way),
      .s5_way_valid         (s5_way_valid),
      .s5_way               (s5_way),
      .s5_way_free          (s5_way_free),
      .s5_victim_line       (s5_victim_line),
      .s5_victim_presence   (s5_victim_presence),
      .s5_victim_owner_valid(s5_victim_owner_valid),
      .s5_victim_owner      (s5_victim_owner),
      .s5_victim_busy       (s5_victim_busy),
      .s5_walk_found        (),
      .s5_walk_wild         (),
      .s5_walk_more         (),
      .s5_walk_way          (),
      .s5_walk_line         (),
      .s5_force_bcast       (s5_force_bcast),
      .wr_en                (wr_en),
      .wr_way               (wr_way),
      .wr_valid             (wr_valid),
      .wr_presence          (wr_presence),
      .wr_owner_valid       (wr_owner_valid),
      .wr_owner             (wr_owner),
      .ecc_corr_valid       (ecc_corr_valid),
      .ecc_uncorr_valid     (ecc_uncorr_valid),
      .ecc_set              (ecc_set),
      .ecc_way              (ecc_way),
      .ecc_syndrome         (ecc_syndrome),
      .evt_op_issue         (evt_op_issue),
      .evt_hit              (evt_hit),
      .evt_miss             (evt_miss),
      .evt_victim           (evt_victim),
      .evt_bank_block       (evt_bank_block),
      .victim_taken         (victim_taken)
  );

  // error count
  int errors = 0;
  int checks = 0;
  int cycle = 0;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void expect_eq(input string what, input logic [1023:0] seen,
                                    input logic [1023:0] want);
    checks++;
    if (seen !== want) fail($sformatf("%s: seen %0h, expected %0h", what, seen, want));
  endfunction

  // RAM ports and backdoor
  logic                ram_ce   [BANKS];
  logic                ram_we   [BANKS];
  logic [   SET_W-3:0] ram_addr [BANKS];
  logic [ROW_BITS-1:0] ram_wdata[BANKS];

  int bd_bank, bd_row, bd_bit;
  event bd_flip;

  for (genvar b = 0; b < BANKS; b++) begin : g_mon
    assign ram_ce[b] = dut.g_bank[b].u_ram.ce;
    assign ram_we[b] = dut.g_bank[b].u_ram.we;
    assign ram_addr[b] = dut.g_bank[b].u_ram.addr;
    assign ram_wdata[b] = dut.g_bank[b].u_ram.wdata;
    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_tile_row
      for (genvar c = 0; c < TILE_COLS; c++) begin : g_tile_col
        // garbage before the sweep
        initial begin
          for (int a = 0; a < 256; a++) begin
            for (int k = 0; k < TILE_W; k += 32) begin
              `GHA_TB_TILE(b, r, c).mem[a][k+:32] = $urandom;
            end
          end
        end
        always @(bd_flip) begin
          if (bd_bank == b && bd_row / 256 == r && bd_bit / TILE_W == c) begin
            `GHA_TB_TILE(b, r, c).mem[bd_row%256][bd_bit%TILE_W]
            = ~
            `GHA_TB_TILE(b, r, c).mem[bd_row%256][bd_bit%TILE_W];
          end
        end
      end
    end
  end

  // reference model
  logic [ROW_BITS-1:0] model_row[BANKS][DEPTH];
  logic [6:0] column[EN_W];

  // check matrix: odd-weight columns of weight 3, 5 then 7, ascending
  initial begin
    automatic int n = 0;
    for (int weight = 3; weight <= 7; weight += 2) begin
      for (int value = 1; value < 128; value++) begin
        if ($countones(value) == weight && n < EN_W) begin
          column[n] = value[6:0];
          n++;
        end
      end
    end
  end

  function automatic logic [6:0] ecc_of(input logic [EN_W-1:0] data);
    logic [6:0] check = 0;
    for (int j = 0; j < EN_W; j++) if (data[j]) check ^= column[j];
    return check;
  endfunction

  typedef struct {
    logic [EN_W-1:0] data;
    logic [6:0]      syndrome;
    logic            fixed;
    logic            uncorr;
    logic [CW-1:0]   word;
  } decoded_t;

  function automatic decoded_t decode(input logic [CW-1:0] word);
    decoded_t d;
    logic [EN_W-1:0] data = word[EN_W-1:0];
    logic [6:0] check = word[CW-1:EN_W];
    d.syndrome = ecc_of(data) ^ check;
    d.fixed = 0;
    d.uncorr = 0;
    d.word = word;
    if (d.syndrome != 0) begin
      if ($countones(d.syndrome) == 1) begin
        d.fixed = 1;
        d.word  = {check ^ d.syndrome, data};
      end else begin
        d.uncorr = 1;
        for (int j = 0; j < EN_W; j++) begin
          if (column[j] == d.syndrome) begin
            d.uncorr  = 0;
            d.fixed   = 1;
            d.word[j] = ~d.word[j];
          end
        end
      end
    end
    d.data = d.word[EN_W-1:0];
    return d;
  endfunction

  function automatic logic [SET_W-1:0] set_of(input logic [41:0] line);
    logic [SET_W-1:0] fold = 0;
    logic [TAG_W-1:0] tag = line[41:SET_W];
    for (int k = 0; k < TAG_W; k++) fold[k%SET_W] ^= tag[k];
    return line[SET_W-1:0] ^ fold;
  endfunction

  function automatic logic [41:0] line_of(input logic [TAG_W-1:0] tag, input logic [SET_W-1:0] set);
    logic [SET_W-1:0] fold = 0;
    for (int k = 0; k < TAG_W; k++) fold[k%SET_W] ^= tag[k];
    return {tag, set ^ fold};
  endfunction

  // tree node n: children 2n+1 (lower half) and 2n+2; a 1 sends the search up
  function automatic int plru_pick(input logic [SF_WAYS-2:0] tree, input logic [SF_WAYS-1:0] cand);
    int node = 0;
    int low = 0;
    int size = SF_WAYS;
    if (cand == 0) return -1;
    while (size > 1) begin
      int half = size / 2;
      logic lower_any = 0, upper_any = 0;
      for (int w = low; w < low + half; w++) lower_any |= cand[w];
      for (int w = low + half; w < low + size; w++) upper_any |= cand[w];
      if (upper_any && (tree[node] || !lower_any)) begin
        low += half;
        node = 2 * node + 2;
      end else begin
        node = 2 * node + 1;
      end
      size = half;
    end
    return low;
  endfunction

  function automatic logic [SF_WAYS-2:0] plru_touch(input logic [SF_WAYS-2:0] tree, input int way);
    int node = 0;
    int low = 0;
    int size = SF_WAYS;
    while (size > 1) begin
      int half = size / 2;
      if (way < low + half) begin
        tree[node] = 1'b1;
        node = 2 * node + 1;
      end else begin
        tree[node] = 1'b0;
        low += half;
        node = 2 * node + 2;
      end
      size = half;
    end
    return tree;
  endfunction

  // op records
  typedef struct {
    logic                valid;
    logic                bubble;
    logic [2:0]          op_type;
    logic [TRK_W-1:0]    trk;
    logic [TRK_W-1:0]    trk2;
    logic [41:0]         line;
    logic [SET_W-1:0]    set;
    logic [3:0]          opcode;
    logic [REQ_W-1:0]    src;
    logic [7:0]          txn_id;
    logic [1:0]          qos;
    // overrides as they were at issue
    logic [SF_WAYS-1:0]  way_disable;
    logic                force_bcast;
    // expected record
    logic                hit;
    logic [WAY_W-1:0]    hit_way;
    logic [N_REQ-1:0]    presence;
    logic                owner_valid;
    logic [REQ_W-1:0]    owner;
    logic                wild;
    logic                no_good_way;
    logic                way_valid;
    logic [WAY_W-1:0]    way;
    logic                way_free;
    logic [41:0]         victim_line;
    logic [N_REQ-1:0]    victim_presence;
    logic                victim_owner_valid;
    logic [REQ_W-1:0]    victim_owner;
    logic                victim_busy;
    logic                ecc_corr;
    logic                ecc_uncorr;
    logic [WAY_W-1:0]    ecc_way;
    logic [6:0]          ecc_syndrome;
    logic                any_fixed;
    logic [ROW_BITS-1:0] fixed_row;
    // write at S6
    logic                write;
    logic                inj;
    logic [ROW_BITS-1:0] wrow;
  } op_t;

  op_t st2, st3, st4, st5, st6;
  op_t empty_op;

  // coverage of the interesting cases
  int cov_hit, cov_miss, cov_free, cov_clean, cov_owned, cov_busy, cov_none, cov_wildcard;
  int cov_no_good_way;
  int cov_corr, cov_uncorr, cov_inj_single, cov_inj_double, cov_disable_ignored, cov_chained;
  int cov_override_changed;
  int cov_bank_block, cov_set_block, cov_grant[4], cov_hf_now, cov_reserved_skip, cov_fixed_writeback;

  // expected S5 record of an op at S4
  function automatic void predict(inout op_t op, input logic [SF_WAYS-1:0] busy,
                                  input logic [SF_WAYS-1:0] reserved,
                                  input logic [SF_WAYS-1:0] disable_mask);
    logic [ROW_BITS-1:0] row = model_row[op.set[1:0]][op.set[SET_W-1:2]];
    logic [SF_WAYS-1:0] valid_ways = 0, owned = 0, uncorr = 0, fixed = 0, good, enabled, cand;
    logic [SF_WAYS-1:0] free_ways, clean_ways, idle_ways, live_ways, pick_from;
    logic [SF_WAYS-2:0] tree = row[SF_WAYS*CW+:SF_WAYS-1];
    decoded_t d[SF_WAYS];
    int victim;

    op.fixed_row = row;
    op.hit = 0;
    op.hit_way = 0;
    op.presence = 0;
    op.owner_valid = 0;
    op.owner = 0;
    for (int w = 0; w < SF_WAYS; w++) begin
      d[w] = decode(row[w*CW+:CW]);
      op.fixed_row[w*CW+:CW] = d[w].word;
      uncorr[w] = d[w].uncorr;
      fixed[w] = d[w].fixed;
      valid_ways[w] = d[w].data[0] && !d[w].uncorr;
      owned[w] = d[w].data[1+TAG_W+N_REQ];
      if (valid_ways[w] && d[w].data[1+:TAG_W] == op.line[41:SET_W]) begin
        if (op.hit) fail("model: line held twice in one set");
        op.hit = 1;
        op.hit_way = w;
        op.presence = d[w].data[1+TAG_W+:N_REQ];
        op.owner_valid = d[w].data[1+TAG_W+N_REQ];
        op.owner = d[w].data[2+TAG_W+N_REQ+:REQ_W];
      end
    end
    op.wild = !op.hit && (uncorr != 0);
    op.no_good_way = (uncorr == '1);
    op.any_fixed = (fixed != 0);

    // error report: lowest uncorrectable way, else lowest corrected way
    op.ecc_uncorr = (uncorr != 0);
    op.ecc_corr = !op.ecc_uncorr && (fixed != 0);
    op.ecc_way = 0;
    op.ecc_syndrome = 0;
    for (int w = SF_WAYS - 1; w >= 0; w--) begin
      if (op.ecc_uncorr ? uncorr[w] : fixed[w]) begin
        op.ecc_way = w;
        op.ecc_syndrome = d[w].syndrome;
      end
    end

    // victim
    good = ~uncorr;
    enabled = ((good & ~disable_mask) != 0) ? ~disable_mask : '1;
    if ((good & ~disable_mask) == 0 && disable_mask != 0) cov_disable_ignored++;
    cand = good & enabled & ~reserved;
    if ((good & enabled & reserved) != 0) cov_reserved_skip++;
    free_ways = cand & ~valid_ways;
    idle_ways = cand & valid_ways & ~busy;
    clean_ways = idle_ways & ~owned;
    live_ways = cand & valid_ways & busy;
    op.way_free = (free_ways != 0);
    op.victim_busy = 0;
    if (free_ways != 0) pick_from = free_ways;
    else if (clean_ways != 0) pick_from = clean_ways;
    else if (idle_ways != 0) pick_from = idle_ways;
    else begin
      pick_from = live_ways;
      op.victim_busy = (live_ways != 0);
    end
    victim = plru_pick(tree, pick_from);
    op.way_valid = (victim >= 0);
    op.way = (victim >= 0) ? victim : 0;
    op.victim_line = 0;
    op.victim_presence = 0;
    op.victim_owner_valid = 0;
    op.victim_owner = 0;
    if (victim >= 0 && !op.way_free) begin
      op.victim_line = line_of(d[victim].data[1+:TAG_W], op.set);
      op.victim_presence = d[victim].data[1+TAG_W+:N_REQ];
      op.victim_owner_valid = d[victim].data[1+TAG_W+N_REQ];
      op.victim_owner = d[victim].data[2+TAG_W+N_REQ+:REQ_W];
    end
  endfunction

  // stimulus state
  logic [41:0] pool[POOL_SETS][POOL_LINES];
  logic [SET_W-1:0] pool_set[POOL_SETS];
  int busy_mode = 0;
  logic sweeping_expected = 0;
  int traffic_on = 0;
  int source_rate = 40;

  function automatic logic clean_word(input logic [SET_W-1:0] set, input int way);
    decoded_t d = decode(model_row[set[1:0]][set[SET_W-1:2]][way*CW+:CW]);
    return d.syndrome === 7'd0;
  endfunction

  function automatic logic [41:0] pick_line();
    return pool[$urandom_range(POOL_SETS-1)][$urandom_range(POOL_LINES-1)];
  endfunction

  function automatic logic [SF_WAYS-1:0] random_mask(input int percent);
    logic [SF_WAYS-1:0] m = 0;
    for (int w = 0; w < SF_WAYS; w++) m[w] = ($urandom_range(99) < percent);
    return m;
  endfunction

  initial begin
    for (int s = 0; s < POOL_SETS; s++) begin
      // two sets in each bank, and set 0 beside them
      pool_set[s] = (s == 0) ? '0 : {$urandom} ^ SET_W'(s % 4);
      pool_set[s][1:0] = s % 4;
      for (int l = 0; l < POOL_LINES; l++) begin
        logic [TAG_W-1:0] tag;
        tag = {$urandom, $urandom};
        pool[s][l] = line_of(tag, pool_set[s]);
        if (set_of(pool[s][l]) != pool_set[s]) $fatal(1, "set index model broken");
      end
    end
  end

  // drive at the falling edge
  logic inj_pending_clear = 0;

  always @(negedge clk) begin
    // sources: hold an op until it issues, sometimes swap it
    if (traffic_on) begin
      if (!hf_valid || $urandom_range(9) == 0) begin
        hf_valid = ($urandom_range(99) < source_rate / 2);
        hf_type  = $urandom_range(1) ? `GHA_OP_HANDOFF : `GHA_OP_FINAL;
        hf_trk   = $urandom;
        hf_trk2  = $urandom;
        hf_line  = pick_line();
        hf_set   = set_of(hf_line);
        hf_from_ack = $urandom_range(1);
      end else if (hf_from_ack && !hf_now) begin
        // a CompAck op that could not issue at once waits in the tracker's queue
        hf_from_ack = 0;
      end
      if (!wake_valid || $urandom_range(9) == 0) begin
        wake_valid = ($urandom_range(99) < source_rate / 2);
        wake_trk   = $urandom;
        wake_line  = pick_line();
        wake_set   = set_of(wake_line);
      end
      if (!bi_valid || $urandom_range(9) == 0) begin
        bi_valid = ($urandom_range(99) < source_rate / 2);
        bi_type  = `GHA_OP_RECALL + $urandom_range(2);
        bi_trk   = $urandom;
        bi_trk2  = $urandom;
        bi_line  = pick_line();
        bi_set   = set_of(bi_line);
      end
      if (!new_valid || $urandom_range(3) == 0) begin
        new_valid = ($urandom_range(99) < source_rate);
        new_opcode = $urandom_range(9);
        new_src = $urandom;
        new_txn_id = $urandom;
        new_qos = $urandom;
        new_line = pick_line();
        new_set = set_of(new_line);
      end
    end else begin
      hf_valid   = 0;
      wake_valid = 0;
      bi_valid   = 0;
      new_valid  = 0;
    end

    // The tracker checks the set and bank of a CompAck op itself and offers
    // only its queue head for the checks of the issue stage.
    hf_queue_valid = hf_valid && !hf_from_ack;
    hf_queue_set = hf_set;
    hf_now = hf_valid && hf_from_ack && !sweeping_expected && !lock_clash(hf_set) &&
        !(st5.valid && st5.set[1:0] == hf_set[1:0]);

    // tracker side
    s2_alloc_trk = $urandom;
    s3_chained = st3.valid && (st3.op_type == `GHA_OP_NEW || st3.op_type == `GHA_OP_RECALL) &&
        ($urandom_range(99) < 25);
    if ($urandom_range(99) < 3) busy_mode = $urandom_range(4);
    case (busy_mode)
      0: s4_busy_ways = random_mask(30);
      1: s4_busy_ways = '1;
      2: begin
        s4_busy_ways = '1;
        s4_busy_ways[$urandom_range(SF_WAYS-1)] = 1'b0;
      end
      3: s4_busy_ways = '0;
      default: s4_busy_ways = random_mask(80);
    endcase
    case ($urandom_range(
        19
    ))
      0: s4_reserved_ways = '1;
      1, 2, 3: s4_reserved_ways = random_mask(20);
      default: s4_reserved_ways = '0;
    endcase
    if ($urandom_range(299) == 0) begin
      case ($urandom_range(
          4
      ))
        0: way_disable = '1;
        1: begin
          way_disable = '1;
          way_disable[$urandom_range(SF_WAYS-1)] = 1'b0;
        end
        2: way_disable = random_mask(30);
        default: way_disable = '0;
      endcase
    end
    if ($urandom_range(49) == 0) force_bcast = !force_bcast;

    // decision: a random but legal write command
    wr_en = 0;
    wr_way = 0;
    wr_valid = 0;
    wr_presence = 0;
    wr_owner_valid = 0;
    wr_owner = 0;
    // the decision reserves some of the victims it is offered
    victim_taken = st5.valid && !st5.hit && st5.way_valid && !st5.way_free && $urandom_range(1);
    if (st5.valid) begin
      automatic int r = $urandom_range(99);
      if (st5.hit && r < 60) begin
        wr_en = 1;
        wr_way = st5.hit_way;
        wr_valid = (r >= 12);
      end else if (!st5.hit && st5.way_valid && r < 70) begin
        wr_en = 1;
        wr_way = st5.way;
        wr_valid = 1;
        // a line already hidden in another way must not be written twice
        for (int w = 0; w < SF_WAYS; w++) begin
          automatic decoded_t d = decode(st5.fixed_row[w*CW+:CW]);
          if (w != st5.way && d.data[0] && d.data[1+:TAG_W] == st5.line[41:SET_W]) wr_en = 0;
        end
      end
      if (wr_valid) begin
        wr_presence = {$urandom};
        wr_owner_valid = $urandom_range(1);
        wr_owner = $urandom;
      end
    end

    // error injection
    if (inj_pending_clear) begin
      inj_arm = 0;
      inj_pending_clear = 0;
    end else if (traffic_on && !sweeping_expected && !inj_arm && $urandom_range(199) == 0) begin
      // errors are never stacked on a word that already holds one
      inj_set = pool_set[$urandom_range(POOL_SETS-1)];
      inj_way = $urandom;
      inj_double = ($urandom_range(3) == 0);
      inj_arm = clean_word(inj_set, inj_way);
    end
  end

  // check at the rising edge
  int sweep_cycles = 0;
  int sweep_writes[BANKS];
  int issue_history[BANKS][$];
  logic in_reset = 0;
  logic bank_block_want = 0;

  function automatic logic lock_clash(input logic [SET_W-1:0] set);
    return (st2.valid && st2.set == set) || (st3.valid && st3.set == set) ||
           (st4.valid && st4.set == set) || (st5.valid && st5.set == set);
  endfunction

  always @(posedge clk) begin
    logic [3:0] want_bank_ok;
    logic [3:0] src_valid, src_bank_ok, src_set_ok, cand, grant_want, grant_seen;
    logic [SET_W-1:0] src_set[4];
    op_t next_op;
    logic sweep_now;

    cycle++;
    sweep_now = sweeping_expected;
    if (rst_n) in_reset = 0;
    if (!rst_n) begin
      st2 = empty_op;
      st3 = empty_op;
      st4 = empty_op;
      st5 = empty_op;
      st6 = empty_op;
      sweep_cycles = 0;
      sweeping_expected = 1;
      for (int b = 0; b < BANKS; b++) begin
        sweep_writes[b] = 0;
        issue_history[b].delete();
      end
      // the reset is synchronous, so the state is cleared from the second reset cycle on
      if (in_reset) expect_eq("grant in reset", {hf_grant, wake_grant, bi_grant, new_grant}, 0);
      in_reset = 1;
      bank_block_want = 0;
    end else begin
      // reset sweep
      if (sweeping_expected) begin
        expect_eq("sweep_last", sweep_last, sweep_writes[0] == DEPTH - 1);
        sweep_cycles++;
        for (int b = 0; b < BANKS; b++) begin
          if (ram_ce[b] && ram_we[b]) begin
            expect_eq($sformatf("sweep row order bank %0d", b), ram_addr[b], sweep_writes[b]);
            expect_eq($sformatf("sweep data bank %0d", b), ram_wdata[b], 0);
            model_row[b][ram_addr[b]] = ram_wdata[b];
            sweep_writes[b]++;
          end else if (ram_ce[b]) begin
            fail("read during the sweep");
          end
        end
        expect_eq("sweep_done during the sweep", sweep_done, 0);
        expect_eq("grant before sweep_done", {hf_grant, wake_grant, bi_grant, new_grant}, 0);
        if (sweep_writes[0] == DEPTH) begin
          for (int b = 0; b < BANKS; b++) expect_eq("sweep rows", sweep_writes[b], DEPTH);
          $display("sweep finished after %0d cycles", sweep_cycles);
        end
      end else begin
        expect_eq("sweep_done after the sweep", sweep_done, 1);
        expect_eq("sweep_last after the sweep", sweep_last, 0);
      end

      // issue pick
      for (int b = 0; b < 4; b++) want_bank_ok[b] = !sweep_now && !(st5.valid && st5.set[1:0] == b);
      expect_eq("issue_bank_ok", issue_bank_ok, want_bank_ok);
      expect_eq("pipe_set_valid", pipe_set_valid, {st5.valid, st4.valid, st3.valid, st2.valid});
      for (int k = 0; k < 4; k++) begin
        automatic op_t o = (k == 0) ? st2 : (k == 1) ? st3 : (k == 2) ? st4 : st5;
        if (o.valid) expect_eq($sformatf("pipe_set %0d", k), pipe_set[k*SET_W+:SET_W], o.set);
      end
      src_valid  = {new_valid, bi_valid, wake_valid, hf_valid};
      src_set[0] = hf_set;
      src_set[1] = wake_set;
      src_set[2] = bi_set;
      src_set[3] = new_set;
      for (int k = 0; k < 4; k++) begin
        src_bank_ok[k] = want_bank_ok[src_set[k][1:0]];
        src_set_ok[k] = !lock_clash(src_set[k]);
        cand[k] = src_valid[k] && src_bank_ok[k] && src_set_ok[k];
        if (src_valid[k] && !src_bank_ok[k] && !sweep_now) cov_bank_block++;
        if (src_valid[k] && !src_set_ok[k]) cov_set_block++;
      end
      expect_eq("evt_bank_block", evt_bank_block, bank_block_want);
      bank_block_want = !sweep_now && ((src_valid & ~src_bank_ok) != 0);
      grant_want = 0;
      for (int k = 0; k < 4; k++) begin
        if (cand[k]) begin
          grant_want[k] = 1;
          break;
        end
      end
      grant_seen = {new_grant, bi_grant, wake_grant, hf_grant};
      expect_eq("grant", grant_seen, grant_want);
      for (int k = 0; k < 4; k++) if (grant_want[k]) cov_grant[k]++;
      if (grant_want[0] && hf_now) cov_hf_now++;

      // op entering S2
      next_op = empty_op;
      if (grant_want != 0) begin
        next_op.valid = 1;
        next_op.way_disable = way_disable;
        next_op.force_bcast = force_bcast;
        if (grant_want[0]) begin
          next_op.op_type = hf_type;
          next_op.trk = hf_trk;
          next_op.trk2 = hf_trk2;
          next_op.line = hf_line;
          next_op.set = hf_set;
        end else if (grant_want[1]) begin
          next_op.op_type = `GHA_OP_WAKE;
          next_op.trk = wake_trk;
          next_op.line = wake_line;
          next_op.set = wake_set;
        end else if (grant_want[2]) begin
          next_op.op_type = bi_type;
          next_op.trk = bi_trk;
          next_op.trk2 = bi_trk2;
          next_op.line = bi_line;
          next_op.set = bi_set;
        end else begin
          next_op.op_type = `GHA_OP_NEW;
          next_op.line = new_line;
          next_op.set = new_set;
          next_op.opcode = new_opcode;
          next_op.src = new_src;
          next_op.txn_id = new_txn_id;
          next_op.qos = new_qos;
        end
      end

      // bank rule: every op that keeps its write slot uses its bank twice, so no
      // window of eight cycles starts more than four of them in one bank
      for (int b = 0; b < BANKS; b++) begin
        while (issue_history[b].size() > 0 && issue_history[b][0] < cycle - 7)
        void'(issue_history[b].pop_front());
        if (st3.valid && !(s3_chained) && st3.set[1:0] == b) begin
          issue_history[b].push_back(cycle);
          if (issue_history[b].size() > 4)
            fail($sformatf("bank %0d took five ops in eight cycles", b));
        end
      end

      // S2 outputs
      expect_eq("s2_valid", s2_valid, st2.valid);
      if (st2.valid) begin
        expect_eq("s2_type", s2_type, st2.op_type);
        expect_eq("s2_trk", s2_trk, st2.trk);
        expect_eq("s2_trk2", s2_trk2, st2.trk2);
        expect_eq("s2_line", s2_line, st2.line);
        expect_eq("s2_set", s2_set, st2.set);
        expect_eq("s2_opcode", s2_opcode, st2.opcode);
        expect_eq("s2_src", s2_src, st2.src);
        expect_eq("s2_txn_id", s2_txn_id, st2.txn_id);
        expect_eq("s2_qos", s2_qos, st2.qos);
        if (st2.op_type == `GHA_OP_NEW) st2.trk = s2_alloc_trk;
      end

      // S4 outputs and the tracker masks seen with them
      expect_eq("s4_valid", s4_valid, st4.valid);
      if (st4.valid) begin
        expect_eq("s4_type", s4_type, st4.op_type);
        expect_eq("s4_trk", s4_trk, st4.trk);
        expect_eq("s4_trk2", s4_trk2, st4.trk2);
        expect_eq("s4_set", s4_set, st4.set);
        // the op keeps the disable mask of its issue cycle
        if (st4.way_disable != way_disable) cov_override_changed++;
        predict(st4, s4_busy_ways, s4_reserved_ways, st4.way_disable);
`ifdef GHA_TB_TRACE
        $display("%0d: dut s5 %0d set %0h wr_en %0d way %0d valid %0d s6 entry %0h s6 wr_en %0d",
                 cycle, s5_valid, s5_set, wr_en, wr_way, wr_valid, dut.s6_entry_reg,
                 dut.s6_wr_en_reg);
        $display("%0d: S4 set %0h type %0d line %0h row %0h", cycle, st4.set, st4.op_type,
                 st4.line, st4.fixed_row);
`endif
      end

      // S5 record
      expect_eq("s5_valid", s5_valid, st5.valid);
      expect_eq("ecc_corr_valid", ecc_corr_valid, st5.valid && st5.ecc_corr);
      expect_eq("ecc_uncorr_valid", ecc_uncorr_valid, st5.valid && st5.ecc_uncorr);
      expect_eq("evt_hit", evt_hit, st5.valid && st5.hit);
      expect_eq("evt_miss", evt_miss, st5.valid && !st5.hit);
      expect_eq("evt_victim", evt_victim,
                st5.valid && !st5.hit && st5.way_valid && !st5.way_free && victim_taken);
      if (st5.valid) begin
        expect_eq("s5_type", s5_type, st5.op_type);
        expect_eq("s5_trk", s5_trk, st5.trk);
        expect_eq("s5_trk2", s5_trk2, st5.trk2);
        expect_eq("s5_force_bcast", s5_force_bcast, st5.force_bcast);
        if (st5.force_bcast != force_bcast) cov_override_changed++;
        expect_eq("s5_line", s5_line, st5.line);
        expect_eq("s5_set", s5_set, st5.set);
        expect_eq("s5_hit", s5_hit, st5.hit);
        expect_eq("s5_wildcard", s5_wildcard, st5.wild);
        expect_eq("s5_no_good_way", s5_no_good_way, st5.no_good_way);
        if (st5.hit) begin
          expect_eq("s5_hit_way", s5_hit_way, st5.hit_way);
          expect_eq("s5_presence", s5_presence, st5.presence);
          expect_eq("s5_owner_valid", s5_owner_valid, st5.owner_valid);
          expect_eq("s5_owner", s5_owner, st5.owner);
        end
        expect_eq("s5_way_valid", s5_way_valid, st5.way_valid);
        if (st5.way_valid) begin
          expect_eq("s5_way", s5_way, st5.way);
          expect_eq("s5_way_free", s5_way_free, st5.way_free);
          expect_eq("s5_victim_busy", s5_victim_busy, st5.victim_busy);
          if (!st5.way_free) begin
            expect_eq("s5_victim_line", s5_victim_line, st5.victim_line);
            expect_eq("s5_victim_presence", s5_victim_presence, st5.victim_presence);
            expect_eq("s5_victim_owner_valid", s5_victim_owner_valid, st5.victim_owner_valid);
            expect_eq("s5_victim_owner", s5_victim_owner, st5.victim_owner);
          end
        end
        if (st5.ecc_corr || st5.ecc_uncorr) begin
          expect_eq("ecc_set", ecc_set, st5.set);
          expect_eq("ecc_way", ecc_way, st5.ecc_way);
          expect_eq("ecc_syndrome", ecc_syndrome, st5.ecc_syndrome);
        end
        if (st5.hit) cov_hit++;
        else cov_miss++;
        if (st5.wild) cov_wildcard++;
        if (st5.no_good_way) cov_no_good_way++;
        if (st5.ecc_corr) cov_corr++;
        if (st5.ecc_uncorr) cov_uncorr++;
        if (!st5.way_valid) cov_none++;
        else if (st5.way_free) cov_free++;
        else if (st5.victim_busy) cov_busy++;
        else if (st5.victim_owner_valid) cov_owned++;
        else cov_clean++;

        // row written at S6
        st5.write = wr_en || st5.any_fixed;
        if (st5.any_fixed && !wr_en) cov_fixed_writeback++;
        st5.wrow = st5.fixed_row;
        if (wr_en) begin
          automatic logic [EN_W-1:0] entry = 0;
          if (wr_valid) entry = {wr_owner, wr_owner_valid, wr_presence, st5.line[41:SET_W], 1'b1};
          st5.wrow[wr_way*CW+:CW] = {ecc_of(entry), entry};
          st5.wrow[SF_WAYS*CW+:SF_WAYS-1] =
              plru_touch(st5.fixed_row[SF_WAYS*CW+:SF_WAYS-1], wr_way);
        end
        st5.inj = st5.write && inj_arm && inj_set == st5.set;
        if (st5.inj) begin
          st5.wrow[inj_way*CW] = ~st5.wrow[inj_way*CW];
          if (inj_double) st5.wrow[inj_way*CW+1] = ~st5.wrow[inj_way*CW+1];
          if (inj_double) cov_inj_double++;
          else cov_inj_single++;
        end
      end

      // S6 write and the RAM ports
      expect_eq("inj_done", inj_done, st6.valid && st6.inj);
      if (inj_done) inj_pending_clear = 1;
      for (int b = 0; b < BANKS; b++) begin
        logic want_read, want_write;
        want_read  = st2.valid && st2.set[1:0] == b;
        want_write = st6.valid && st6.write && st6.set[1:0] == b;
        if (sweep_now) continue;
        if (want_read && want_write) fail($sformatf("bank %0d read and written in one cycle", b));
        expect_eq($sformatf("bank %0d ce", b), ram_ce[b], want_read || want_write);
        if (want_write) begin
          expect_eq($sformatf("bank %0d we", b), ram_we[b], 1);
          expect_eq($sformatf("bank %0d write row", b), ram_addr[b], st6.set[SET_W-1:2]);
          expect_eq($sformatf("bank %0d write data", b), ram_wdata[b], st6.wrow);
          model_row[b][st6.set[SET_W-1:2]] = st6.wrow;
`ifdef GHA_TB_TRACE
          $display("%0d: write set %0h type %0d line %0h row %0h", cycle, st6.set, st6.op_type,
                   st6.line, st6.wrow);
`endif
        end else if (want_read) begin
          expect_eq($sformatf("bank %0d we", b), ram_we[b], 0);
          expect_eq($sformatf("bank %0d read row", b), ram_addr[b], st2.set[SET_W-1:2]);
        end
      end

      // interlock: no two live ops of one set between S2 and S6
      begin
        op_t live[5];
        live = '{st2, st3, st4, st5, st6};
        for (int i = 0; i < 5; i++)
        for (int j = i + 1; j < 5; j++)
        if (live[i].valid && live[j].valid && live[i].set == live[j].set)
          fail($sformatf("two ops of set %0h in S%0d and S%0d", live[i].set, i + 2, j + 2));
      end

      expect_eq("evt_op_issue", evt_op_issue, st2.valid);

      // advance the model pipeline
      if (s3_chained && st3.valid) cov_chained++;
      st6 = st5;
      st5 = st4;
      st4 = st3;
      if (s3_chained && st3.valid) begin
        st4 = empty_op;
        st3.bubble = 1;
      end
      st3 = st2;
      st2 = next_op;
      if (sweep_now && sweep_writes[0] == DEPTH) sweeping_expected = 0;
    end
  end

  // backdoor errors
  // Flip bits of a few rows while the pipeline is empty; the model takes the same flips.
  task automatic backdoor_errors(input int rows);
    traffic_on = 0;
    repeat (8) @(negedge clk);
    inj_arm = 0;
    for (int n = 0; n < rows; n++) begin
      automatic logic [SET_W-1:0] set = pool_set[$urandom_range(POOL_SETS-1)];
      automatic int way = $urandom_range(SF_WAYS - 1);
      automatic int flips = $urandom_range(1, 2);
      automatic int first = $urandom_range(CW - 1);
      if (!clean_word(set, way)) continue;
      for (int f = 0; f < flips; f++) begin
        bd_bank = set[1:0];
        bd_row  = set[SET_W-1:2];
        bd_bit  = way * CW + (first + f * (1 + $urandom_range(CW - 2))) % CW;
        ->bd_flip;
        #0;
        model_row[bd_bank][bd_row][bd_bit] = ~model_row[bd_bank][bd_row][bd_bit];
      end
    end
    @(negedge clk);
    traffic_on = 1;
  endtask

  // every way of one pool set turned into a wildcard, with bits flipped until each is uncorrectable
  task automatic backdoor_wild_set();
    logic [SET_W-1:0] set = pool_set[$urandom_range(POOL_SETS - 1)];
    traffic_on = 0;
    repeat (8) @(negedge clk);
    inj_arm = 0;
    for (int w = 0; w < SF_WAYS; w++) begin
      for (int f = 0; f < 8 && !decode(model_row[set[1:0]][set[SET_W-1:2]][w*CW+:CW]).uncorr; f++) begin
        bd_bank = set[1:0];
        bd_row  = set[SET_W-1:2];
        bd_bit  = w * CW + $urandom_range(CW - 1);
        ->bd_flip;
        #0;
        model_row[bd_bank][bd_row][bd_bit] = ~model_row[bd_bank][bd_row][bd_bit];
      end
      if (!decode(model_row[set[1:0]][set[SET_W-1:2]][w*CW+:CW]).uncorr) fail("way left correctable");
    end
    @(negedge clk);
    traffic_on = 1;
  endtask

  // sequence
  initial begin
    empty_op = '{default: '0};
    st2 = empty_op;
    st3 = empty_op;
    st4 = empty_op;
    st5 = empty_op;
    st6 = empty_op;
    if (ROW_BITS != EXPECT_ROW_BITS) $fatal(1, "row width %0d", ROW_BITS);

    // sources are offered during reset and the sweep and must wait
    traffic_on = 1;
    repeat (4) @(negedge clk);
    rst_n = 1;
    wait (!sweeping_expected);
    repeat (TRAFFIC_CYCLES / 3) @(negedge clk);
    backdoor_errors(6);
    repeat (TRAFFIC_CYCLES / 3) @(negedge clk);

    // reset in mid-traffic, then traffic from the first cycle after the sweep
    rst_n   = 0;
    inj_arm = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    wait (!sweeping_expected);
    source_rate = 90;
    repeat (TRAFFIC_CYCLES / 6) @(negedge clk);
    backdoor_errors(10);
    source_rate = 40;
    repeat (TRAFFIC_CYCLES / 6) @(negedge clk);
    backdoor_wild_set();
    repeat (TRAFFIC_CYCLES / 30) @(negedge clk);
    traffic_on = 0;
    repeat (10) @(negedge clk);

    $display("coverage: hit %0d miss %0d free %0d clean %0d owned %0d busy %0d none %0d", cov_hit,
             cov_miss, cov_free, cov_clean, cov_owned, cov_busy, cov_none);
    $display("coverage: wildcard %0d no good way %0d corrected %0d uncorrectable %0d fixed-only writes %0d",
             cov_wildcard, cov_no_good_way, cov_corr, cov_uncorr, cov_fixed_writeback);
    $display("coverage: injected single %0d double %0d disable ignored %0d reserved skipped %0d",
             cov_inj_single, cov_inj_double, cov_disable_ignored, cov_reserved_skip);
    $display("coverage: overrides changed under an op in flight %0d", cov_override_changed);
    $display("coverage: chained %0d bank blocked %0d set blocked %0d grants %0d %0d %0d %0d",
             cov_chained, cov_bank_block, cov_set_block, cov_grant[0], cov_grant[1], cov_grant[2],
             cov_grant[3]);
    $display("coverage: grants to a CompAck op checked by the tracker %0d", cov_hf_now);
    if (cov_hit == 0 || cov_miss == 0 || cov_free == 0 || cov_clean == 0 || cov_owned == 0 ||
        cov_busy == 0 || cov_none == 0 || cov_wildcard == 0 || cov_no_good_way == 0 ||
        cov_corr == 0 || cov_uncorr == 0 ||
        cov_inj_single == 0 || cov_inj_double == 0 || cov_disable_ignored == 0 ||
        cov_override_changed == 0 ||
        cov_chained == 0 || cov_bank_block == 0 || cov_set_block == 0 || cov_fixed_writeback == 0 ||
        cov_grant[0] == 0 || cov_grant[1] == 0 || cov_grant[2] == 0 || cov_grant[3] == 0 ||
        cov_hf_now == 0 || cov_hf_now == cov_grant[0])
      fail("a case of the test plan was never reached");

    $display("tb_gha_sf: %0d checks, %0d errors", checks, errors);
    $display("tb_gha_sf: %0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "tb_gha_sf failed");
    $finish;
  end

endmodule
