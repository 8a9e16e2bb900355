// Unit testbench of the debug unit: port probe lanes, comparators and trigger event inputs
`include "gha_defs.vh"

module tb_dbg;

`ifdef GHA_LARGE
  parameter N_REQ = 16;
  parameter N_TRK = 128;
  parameter SF_WAYS = 16;
`else
  parameter N_REQ = 4;
  parameter N_TRK = 32;
  parameter SF_WAYS = 8;
`endif

  parameter RANDOM_CYCLES = 3000;

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam LINE_W = `GHA_LINE_W;
  localparam EVENTS = `GHA_EVT_NUM;
  localparam int PORT_GROUPS = 11;

  // debug registers, byte offsets
  localparam logic [11:0] TRIG_CTRL = 12'h820;
  localparam logic [11:0] TRIG_EVT = 12'h828;
  localparam logic [11:0] TRACE_CTRL = 12'h980;
  localparam logic [11:0] TRACE_CMD = 12'h988;
  localparam logic [11:0] TRACE_STATUS = 12'h98C;
  localparam logic [11:0] TRACE_RD_PTR = 12'h990;

  function automatic logic [11:0] lane_sel_offset(int lane);
    return 12'h810 + 12'(4 * lane);
  endfunction

  function automatic logic [11:0] cnt_cfg_offset(int counter);
    return 12'h840 + 12'(16 * counter);
  endfunction

  function automatic logic [11:0] cnt_val_offset(int counter);
    return 12'h848 + 12'(16 * counter);
  endfunction

  function automatic logic [11:0] branch_offset(int state, int branch);
    return 12'h880 + 12'(16 * state + 4 * branch);
  endfunction

  function automatic logic [11:0] cmp_offset(int comparator, int word);
    return 12'h900 + 12'(32 * comparator + 4 * word);
  endfunction

  function automatic logic [11:0] rd_data_offset(int word);
    return 12'h9A0 + 12'(4 * word);
  endfunction

  // Events that reach the unit a cycle after they happen: the ones that come from a register of
  // their unit. This is the unit's input contract, and every other event arrives in its own cycle.
  function automatic bit arrives_late(int e);
    case (e)
      `GHA_EVT_REQ_ACCEPT, `GHA_EVT_OP_ISSUE, `GHA_EVT_SF_HIT, `GHA_EVT_SF_MISS, `GHA_EVT_SF_VICTIM,
      `GHA_EVT_SNP_RESP, `GHA_EVT_AXI_AR, `GHA_EVT_AXI_R_BEAT, `GHA_EVT_AXI_AW, `GHA_EVT_AXI_B,
      `GHA_EVT_ECC_CORRECTED, `GHA_EVT_ECC_UNCORRECTABLE, `GHA_EVT_BANK_BLOCK, `GHA_EVT_ATOMIC_EXEC,
      `GHA_EVT_LINE_PASS, `GHA_EVT_STASH_PULL, `GHA_EVT_STASH_DECLINE:
      return 1;
      default: return 0;
    endcase
  endfunction

  logic clk;
  logic rst_n = 1'b0;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // port flits of one cycle
  typedef struct packed {
    logic req_valid;
    logic [`GHA_REQ_OP_W-1:0] req_opcode;
    logic [3:0] req_src;
    logic [1:0] req_qos;
    logic [LINE_W-1:0] req_line;
    logic req_stash_valid;
    logic [3:0] req_stash_tgt;
    logic snp_valid;
    logic [2:0] snp_opcode;
    logic [3:0] snp_tgt;
    logic [6:0] snp_htid;
    logic [LINE_W-1:0] snp_line;
    logic [3:0] snp_fwd_id;
    logic snp_ack_to_req;
    logic rsp_in_valid;
    logic [2:0] rsp_in_opcode;
    logic [3:0] rsp_in_src;
    logic [6:0] rsp_in_htid;
    logic [2:0] rsp_in_state;
    logic rsp_in_with_data;
    logic rsp_in_pass_dirty;
    logic rsp_in_from_buf;
    logic rsp_out_valid;
    logic [2:0] rsp_out_opcode;
    logic [3:0] rsp_out_tgt;
    logic [6:0] rsp_out_htid;
    logic [2:0] rsp_out_state;
    logic rsp_out_fwd;
    logic [1:0] rsp_out_err;
    logic dat_in_valid;
    logic [1:0] dat_in_opcode;
    logic [3:0] dat_in_src;
    logic [6:0] dat_in_htid;
    logic dat_in_beat;
    logic dat_in_poison;
    logic dat_out_valid;
    logic [1:0] dat_out_opcode;
    logic [3:0] dat_out_tgt;
    logic [6:0] dat_out_htid;
    logic dat_out_beat;
    logic dat_out_poison;
    logic [2:0] dat_out_state;
    logic arvalid;
    logic arready;
    logic [6:0] arid;
    logic [LINE_W-1:0] ar_line;
    logic rvalid;
    logic rready;
    logic [6:0] rid;
    logic [1:0] rresp;
    logic rlast;
    logic awvalid;
    logic awready;
    logic [6:0] awid;
    logic [LINE_W-1:0] aw_line;
    logic bvalid;
    logic bready;
    logic [6:0] bid;
    logic [1:0] bresp;
  } ports_t;

  ports_t ports = '0;
  logic [EVENTS-1:0] events = '0;

  // register port
  logic dbg_reg_read = 1'b0;
  logic dbg_reg_write = 1'b0;
  logic [8:0] dbg_reg_addr = '0;
  logic [31:0] dbg_reg_wdata = '0;
  logic [3:0] dbg_reg_strb = '0;
  logic [31:0] dbg_reg_rdata;
  logic dbg_reg_mapped;
  logic int_trigger;
  logic int_fail;
  logic int_done;

  gha_dbg #(
      .N_REQ  (N_REQ),
      .N_TRK  (N_TRK),
      .SF_WAYS(SF_WAYS)
  ) u_dbg (
      .clk(clk),
      .rst_n(rst_n),
      .dbg_reg_read(dbg_reg_read),
      .dbg_reg_write(dbg_reg_write),
      .dbg_reg_addr(dbg_reg_addr),
      .dbg_reg_wdata(dbg_reg_wdata),
      .dbg_reg_strb(dbg_reg_strb),
      .dbg_reg_rdata(dbg_reg_rdata),
      .dbg_reg_mapped(dbg_reg_mapped),
      .int_trigger(int_trigger),
      .int_fail(int_fail),
      .int_done(int_done),
      .s_req_valid(ports.req_valid),
      .s_req_opcode(ports.req_opcode),
      .s_req_src(ports.req_src),
      .s_req_qos(ports.req_qos),
      .s_req_line(ports.req_line),
      .s_req_stash_valid(ports.req_stash_valid),
      .s_req_stash_tgt(ports.req_stash_tgt),
      .m_snp_valid(ports.snp_valid),
      .m_snp_opcode(ports.snp_opcode),
      .m_snp_tgt(ports.snp_tgt),
      .m_snp_htid(ports.snp_htid),
      .m_snp_line(ports.snp_line),
      .m_snp_fwd_id(ports.snp_fwd_id),
      .m_snp_ack_to_req(ports.snp_ack_to_req),
      .s_rsp_valid(ports.rsp_in_valid),
      .s_rsp_opcode(ports.rsp_in_opcode),
      .s_rsp_src(ports.rsp_in_src),
      .s_rsp_htid(ports.rsp_in_htid),
      .s_rsp_state(ports.rsp_in_state),
      .s_rsp_with_data(ports.rsp_in_with_data),
      .s_rsp_pass_dirty(ports.rsp_in_pass_dirty),
      .s_rsp_from_buf(ports.rsp_in_from_buf),
      .m_rsp_valid(ports.rsp_out_valid),
      .m_rsp_opcode(ports.rsp_out_opcode),
      .m_rsp_tgt(ports.rsp_out_tgt),
      .m_rsp_htid(ports.rsp_out_htid),
      .m_rsp_state(ports.rsp_out_state),
      .m_rsp_fwd(ports.rsp_out_fwd),
      .m_rsp_err(ports.rsp_out_err),
      .s_dat_valid(ports.dat_in_valid),
      .s_dat_opcode(ports.dat_in_opcode),
      .s_dat_src(ports.dat_in_src),
      .s_dat_htid(ports.dat_in_htid),
      .s_dat_beat(ports.dat_in_beat),
      .s_dat_poison(ports.dat_in_poison),
      .m_dat_valid(ports.dat_out_valid),
      .m_dat_opcode(ports.dat_out_opcode),
      .m_dat_tgt(ports.dat_out_tgt),
      .m_dat_htid(ports.dat_out_htid),
      .m_dat_beat(ports.dat_out_beat),
      .m_dat_poison(ports.dat_out_poison),
      .m_dat_state(ports.dat_out_state),
      .m_axi_arvalid(ports.arvalid),
      .m_axi_arready(ports.arready),
      .m_axi_arid(ports.arid),
      .m_axi_ar_line(ports.ar_line),
      .m_axi_rvalid(ports.rvalid),
      .m_axi_rready(ports.rready),
      .m_axi_rid(ports.rid),
      .m_axi_rresp(ports.rresp),
      .m_axi_rlast(ports.rlast),
      .m_axi_awvalid(ports.awvalid),
      .m_axi_awready(ports.awready),
      .m_axi_awid(ports.awid),
      .m_axi_aw_line(ports.aw_line),
      .m_axi_bvalid(ports.bvalid),
      .m_axi_bready(ports.bready),
      .m_axi_bid(ports.bid),
      .m_axi_bresp(ports.bresp),
      .new_grant(1'b0),
      .new_src('0),
      .new_line('0),
      .hf_grant(1'b0),
      .hf_type('0),
      .hf_trk('0),
      .hf_line('0),
      .wake_grant(1'b0),
      .wake_trk('0),
      .wake_line('0),
      .bi_grant(1'b0),
      .bi_type('0),
      .bi_trk('0),
      .bi_line('0),
      .s2_valid(1'b0),
      .s2_type('0),
      .s2_alloc_trk('0),
      .s2_opcode('0),
      .s2_src('0),
      .s2_line('0),
      .s3_chained(1'b0),
      .rc_alloc(1'b0),
      .rc_trk('0),
      .free_valid(1'b0),
      .free_trk('0),
      .s5_valid(1'b0),
      .s5_type('0),
      .s5_trk('0),
      .s5_line('0),
      .s5_hit(1'b0),
      .s5_hit_way('0),
      .s5_way_valid(1'b0),
      .s5_way('0),
      .s5_a_opcode('0),
      .s5_a_src('0),
      .s5_b_opcode('0),
      .s5_b_src('0),
      .ecc_corr_valid(1'b0),
      .ecc_uncorr_valid(1'b0),
      .upd_valid(1'b0),
      .upd_trk('0),
      .sj_valid(1'b0),
      .ar_valid(1'b0),
      .events(events)
  );

  // Cycle numbers as the specification counts them: cycle 0 is the first edge that samples rst_n
  // high, and a value driven before edge n belongs to cycle n.
  int cycle = -1;

  // checks
  int failures = 0;

  task automatic check(bit condition, string what);
    if (!condition) begin
      failures++;
      if (failures <= 30) $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // what each cycle drove and what the unit showed
  ports_t port_log[$];
  logic [EVENTS-1:0] happened_log[$];
  logic [EVENTS-1:0] happened_next = '0;
  logic [3:0][63:0] lanes_log[$];
  logic [3:0] match_log[$];
  logic [1:0] evt_log[$];

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      port_log.push_back(ports);
      happened_log.push_back(happened_next);
      lanes_log.push_back(u_dbg.u_core.lanes);
      match_log.push_back(u_dbg.u_core.sample_match);
      evt_log.push_back(u_dbg.u_core.sample_events);
    end
  end

  // register access, one cycle each way as the APB slave drives the port
  task automatic reg_write(logic [11:0] offset, logic [31:0] data, output int done_at);
    @(posedge clk);
    dbg_reg_write <= 1'b1;
    dbg_reg_addr <= offset[10:2];
    dbg_reg_wdata <= data;
    dbg_reg_strb <= 4'hF;
    @(posedge clk);
    done_at = cycle + 1;
    dbg_reg_write <= 1'b0;
  endtask

  task automatic write(logic [11:0] offset, logic [31:0] data);
    int unused;
    reg_write(offset, data, unused);
  endtask

  task automatic read(logic [11:0] offset, output logic [31:0] data);
    @(posedge clk);
    dbg_reg_read <= 1'b1;
    dbg_reg_addr <= offset[10:2];
    @(posedge clk);
    data = dbg_reg_rdata;
    check(dbg_reg_mapped === 1'b1, $sformatf("read of %h unmapped", offset));
    dbg_reg_read <= 1'b0;
  endtask

  // Expected lane of a port group, from the probe group table.
  function automatic logic [63:0] header(bit valid, logic [3:0] opcode, logic [3:0] node, logic [6:0] htid,
                                         logic [41:0] line, logic [5:0] extra);
    if (!valid) return 64'h0;
    return {extra, line, htid, node, opcode, 1'b1};
  endfunction

  function automatic logic [63:0] expected_group(ports_t p, int group);
    case (group)
      `GHA_PRB_REQ_IN:
      return header(p.req_valid, p.req_opcode[3:0], p.req_src, {3'b000, p.req_stash_tgt}, p.req_line,
                    {2'b00, p.req_stash_valid, p.req_opcode[4], p.req_qos});
      `GHA_PRB_SNP_OUT:
      return header(p.snp_valid, {1'b0, p.snp_opcode}, p.snp_tgt, p.snp_htid, p.snp_line,
                    {1'b0, p.snp_fwd_id, p.snp_ack_to_req});
      `GHA_PRB_RSP_IN:
      return header(p.rsp_in_valid, {1'b0, p.rsp_in_opcode}, p.rsp_in_src, p.rsp_in_htid, 42'h0,
                    {p.rsp_in_from_buf, p.rsp_in_pass_dirty, p.rsp_in_with_data, p.rsp_in_state});
      `GHA_PRB_RSP_OUT:
      return header(p.rsp_out_valid, {1'b0, p.rsp_out_opcode}, p.rsp_out_tgt, p.rsp_out_htid, 42'h0,
                    {p.rsp_out_err, p.rsp_out_fwd, p.rsp_out_state});
      `GHA_PRB_DAT_IN:
      return header(p.dat_in_valid, {2'b00, p.dat_in_opcode}, p.dat_in_src, p.dat_in_htid, 42'h0,
                    {4'h0, p.dat_in_poison, p.dat_in_beat});
      `GHA_PRB_DAT_OUT:
      return header(p.dat_out_valid, {2'b00, p.dat_out_opcode}, p.dat_out_tgt, p.dat_out_htid, 42'h0,
                    {1'b0, p.dat_out_state, p.dat_out_poison, p.dat_out_beat});
      `GHA_PRB_AXI_AR: return header(p.arvalid && p.arready, 4'h0, 4'h0, p.arid, p.ar_line, 6'h0);
      `GHA_PRB_AXI_R:
      return header(p.rvalid && p.rready, 4'h0, 4'h0, p.rid, 42'h0, {3'h0, p.rlast, p.rresp});
      `GHA_PRB_AXI_AW: return header(p.awvalid && p.awready, 4'h0, 4'h0, p.awid, p.aw_line, 6'h0);
      `GHA_PRB_AXI_B: return header(p.bvalid && p.bready, 4'h0, 4'h0, p.bid, 42'h0, {4'h0, p.bresp});
      default: return 64'h0;
    endcase
  endfunction

  // settings as written, for the model
  logic [3:0] lane_group[4];
  logic [41:0] cmp_line[4];
  logic [41:0] cmp_mask[4];
  logic [31:0] cmp_cfg[4];
  logic [4:0] evt_select[2];

  function automatic bit compare(logic [63:0] lanes[4], int m);
    logic [63:0] lane;
    lane = lanes[cmp_cfg[m][17:16]];
    if (!lane[0]) return 0;
    if (((lane[57:16] ^ cmp_line[m]) & cmp_mask[m]) != 0) return 0;
    if (((lane[4:1] ^ cmp_cfg[m][3:0]) & cmp_cfg[m][7:4]) != 0) return 0;
    if (((lane[8:5] ^ cmp_cfg[m][11:8]) & cmp_cfg[m][15:12]) != 0) return 0;
    return 1;
  endfunction

  task automatic set_lanes(logic [3:0] groups[4]);
    foreach (groups[k]) begin
      lane_group[k] = groups[k];
      write(lane_sel_offset(k), 32'(groups[k]));
    end
  endtask

  task automatic set_comparator(int m, logic [41:0] line, logic [41:0] mask, logic [3:0] opcode,
                                logic [3:0] opcode_mask, logic [3:0] node, logic [3:0] node_mask, int lane);
    cmp_line[m] = line;
    cmp_mask[m] = mask;
    cmp_cfg[m]  = {14'b0, 2'(lane), node_mask, node, opcode_mask, opcode};
    write(cmp_offset(m, 0), line[31:0]);
    write(cmp_offset(m, 1), 32'(line[41:32]));
    write(cmp_offset(m, 2), mask[31:0]);
    write(cmp_offset(m, 3), 32'(mask[41:32]));
    write(cmp_offset(m, 4), cmp_cfg[m]);
  endtask

  task automatic set_events(logic [4:0] first, logic [4:0] second);
    evt_select[0] = first;
    evt_select[1] = second;
    write(TRIG_EVT, 32'(first) | (32'(second) << 8));
  endtask

  // stimulus

  // a target and a few lines that the flits keep coming back to, so that comparators match
  logic [3:0] target;
  logic [41:0] hot_line[4];

  function automatic logic [3:0] pick_node();
    return ($urandom_range(2) == 0) ? target : 4'($urandom);
  endfunction

  function automatic logic [41:0] pick_line();
    return ($urandom_range(1) == 0) ? hot_line[$urandom_range(3)] : {10'($urandom), 32'($urandom)};
  endfunction

  function automatic ports_t random_ports(int density);
    ports_t p;
    logic [4:0] request_opcodes[6] = '{5'h0E, 5'h0F, 5'h05, 5'h06, 5'h1E, 5'h00};
    p = '0;
    p.req_valid = $urandom_range(99) < density;
    p.req_opcode = ($urandom_range(3) == 0) ? 5'($urandom) : request_opcodes[$urandom_range(5)];
    p.req_src = 4'($urandom);
    p.req_qos = 2'($urandom);
    p.req_line = pick_line();
    p.req_stash_valid = 1'($urandom);
    p.req_stash_tgt = pick_node();
    p.snp_valid = $urandom_range(99) < density;
    p.snp_opcode = ($urandom_range(1) == 0) ? 3'(5 + $urandom_range(1)) : 3'($urandom);
    p.snp_tgt = pick_node();
    p.snp_htid = 7'($urandom);
    p.snp_line = pick_line();
    p.snp_fwd_id = 4'($urandom);
    p.snp_ack_to_req = 1'($urandom);
    p.rsp_in_valid = $urandom_range(99) < density;
    p.rsp_in_opcode = ($urandom_range(1) == 0) ? `GHA_RSP_SNP_RESP_PULL : 3'($urandom);
    p.rsp_in_src = pick_node();
    p.rsp_in_htid = 7'($urandom);
    p.rsp_in_state = 3'($urandom);
    p.rsp_in_with_data = 1'($urandom);
    p.rsp_in_pass_dirty = 1'($urandom);
    p.rsp_in_from_buf = 1'($urandom);
    p.rsp_out_valid = $urandom_range(99) < density;
    p.rsp_out_opcode = 3'($urandom);
    p.rsp_out_tgt = pick_node();
    p.rsp_out_htid = 7'($urandom);
    p.rsp_out_state = 3'($urandom);
    p.rsp_out_fwd = 1'($urandom);
    p.rsp_out_err = 2'($urandom);
    p.dat_in_valid = $urandom_range(99) < density;
    p.dat_in_opcode = 2'($urandom);
    p.dat_in_src = pick_node();
    p.dat_in_htid = 7'($urandom);
    p.dat_in_beat = 1'($urandom);
    p.dat_in_poison = 1'($urandom);
    p.dat_out_valid = $urandom_range(99) < density;
    p.dat_out_opcode = ($urandom_range(1) == 0) ? `GHA_DAT_COMP_DATA : 2'($urandom);
    p.dat_out_tgt = pick_node();
    p.dat_out_htid = 7'($urandom);
    p.dat_out_beat = 1'($urandom);
    p.dat_out_poison = 1'($urandom);
    p.dat_out_state = 3'($urandom);
    p.arvalid = $urandom_range(99) < density;
    p.arready = 1'($urandom);
    p.arid = 7'($urandom);
    p.ar_line = pick_line();
    p.rvalid = $urandom_range(99) < density;
    p.rready = 1'($urandom);
    p.rid = 7'($urandom);
    p.rresp = 2'($urandom);
    p.rlast = 1'($urandom);
    p.awvalid = $urandom_range(99) < density;
    p.awready = 1'($urandom);
    p.awid = 7'($urandom);
    p.aw_line = pick_line();
    p.bvalid = $urandom_range(99) < density;
    p.bready = 1'($urandom);
    p.bid = 7'($urandom);
    p.bresp = 2'($urandom);
    return p;
  endfunction

  // Drive random flits and events for a number of cycles, then go quiet. An event that arrives
  // late is driven in the cycle after it happened.
  int event_pct = 30;

  task automatic run(int cycles, int density);
    logic [EVENTS-1:0] late_mask = '0;
    for (int e = 0; e < EVENTS; e++) late_mask[e] = arrives_late(e);
    for (int k = 0; k <= cycles + 1; k++) begin
      logic [EVENTS-1:0] happen = '0;
      if (k < cycles) begin
        for (int e = 0; e < EVENTS; e++) happen[e] = $urandom_range(99) < event_pct;
      end
      @(posedge clk);
      ports <= (k < cycles) ? random_ports(density) : '0;
      events <= (happen & ~late_mask) | (happened_next & late_mask);
      happened_next <= happen;
    end
    repeat (8) @(posedge clk);
  endtask

  // Compare lanes, matches and event inputs of every sample from `first` on with the model. Lanes
  // show the sample of cycle t in cycle t + 3, matches and events in cycle t + 4.
  int lane_checks;
  int match_seen[4];
  int event_seen[2];

  task automatic check_samples(int first, string what);
    int errors = failures;
    for (int t = first; t + 4 < port_log.size(); t++) begin
      logic [63:0] expected[4];
      for (int k = 0; k < 4; k++) begin
        expected[k] = expected_group(port_log[t], int'(lane_group[k]));
        check(lanes_log[t+3][k] === expected[k], $sformatf(
              "%s: lane %0d (group %0d) of sample %0d is %h, expected %h", what, k, lane_group[k], t,
              lanes_log[t+3][k], expected[k]));
        lane_checks++;
      end
      for (int m = 0; m < 4; m++) begin
        bit match = compare(expected, m);
        check(match_log[t+4][m] === match, $sformatf("%s: comparator %0d on sample %0d is %b, expected %b",
                                                     what, m, t, match_log[t+4][m], match));
        match_seen[m] += match;
      end
      for (int k = 0; k < 2; k++) begin
        bit seen = (evt_select[k] < EVENTS) ? happened_log[t][evt_select[k]] : 1'b0;
        check(evt_log[t+4][k] === seen, $sformatf("%s: event input %0d (event %0d) of sample %0d is %b, expected %b",
                                                  what, 6 + k, evt_select[k], t, evt_log[t+4][k], seen));
        event_seen[k] += seen;
      end
    end
    if (failures == errors) $display("%s: samples %0d to %0d match the model", what, first, port_log.size() - 5);
  endtask

  // The stash lanes and comparators: lane 0 on REQ_IN with comparator 0 on StashOnceShared, and
  // the target T seen as NODE of a stash snoop, of a SnpRespPull and of a CompData.
  task automatic test_stash_lanes();
    int first;
    target = 4'($urandom_range(N_REQ - 1));
    foreach (hot_line[i]) hot_line[i] = {10'($urandom), 32'($urandom)};
    set_lanes('{`GHA_PRB_REQ_IN, `GHA_PRB_SNP_OUT, `GHA_PRB_RSP_IN, `GHA_PRB_DAT_OUT});
    set_comparator(0, 42'h0, 42'h0, 4'hE, 4'hF, 4'h0, 4'h0, 0);
    set_comparator(1, 42'h0, 42'h0, 4'(`GHA_SNP_STASH_UNIQUE), 4'hF, target, 4'hF, 1);
    set_comparator(2, 42'h0, 42'h0, 4'(`GHA_RSP_SNP_RESP_PULL), 4'hF, target, 4'hF, 2);
    set_comparator(3, 42'h0, {42{1'b1}}, 4'(`GHA_DAT_COMP_DATA), 4'hF, target, 4'hF, 3);
    set_events(`GHA_EVT_STASH_SNP, `GHA_EVT_STASH_PULL);
    repeat (4) @(posedge clk);
    first = port_log.size();
    run(RANDOM_CYCLES / 2, 60);
    check_samples(first, "stash lanes");
    for (int m = 0; m < 4; m++) check(match_seen[m] > 0, $sformatf("comparator %0d never matched", m));
  endtask

  // Every event number through both event inputs, 30 and 31 included, with the other port groups
  // on the lanes and comparators on random fields.
  task automatic test_event_inputs();
    logic [3:0] groups[4];
    for (int pass = 0; pass < 16; pass++) begin
      int first;
      for (int k = 0; k < 4; k++) groups[k] = 4'($urandom_range(PORT_GROUPS - 1));
      set_lanes(groups);
      for (int m = 0; m < 4; m++) begin
        set_comparator(m, hot_line[$urandom_range(3)], ($urandom_range(1) == 0) ? 42'h0 : {10'($urandom), 32'($urandom)},
                       4'($urandom), 4'($urandom), target, 4'($urandom), $urandom_range(3));
      end
      set_events(5'(2 * pass), 5'(2 * pass + 1));
      repeat (4) @(posedge clk);
      first = port_log.size();
      run(RANDOM_CYCLES / 16, 50);
      check_samples(first, $sformatf("events %0d and %0d", 2 * pass, 2 * pass + 1));
    end
  endtask

  // The stash events through the trigger engine's counters: counter 0 counts samples with input 6
  // and counter 1 those with input 7, in a branch that always holds.
  task automatic test_event_counts();
    int pairs[2][2] = '{'{`GHA_EVT_STASH_SNP, `GHA_EVT_STASH_PULL}, '{`GHA_EVT_STASH_DECLINE, `GHA_EVT_STASH_DROP}};
    foreach (pairs[p]) begin
      int armed_at;
      int expected[2] = '{0, 0};
      logic [31:0] value;
      set_events(5'(pairs[p][0]), 5'(pairs[p][1]));
      write(cnt_cfg_offset(0), 32'h61);
      write(cnt_cfg_offset(1), 32'h71);
      write(branch_offset(0, 0), 32'h8060_0000);
      reg_write(TRIG_CTRL, 32'h1, armed_at);
      run(500, 20);
      for (int t = armed_at + 1; t < happened_log.size(); t++) begin
        for (int k = 0; k < 2; k++) expected[k] += happened_log[t][pairs[p][k]];
      end
      for (int k = 0; k < 2; k++) begin
        read(cnt_val_offset(k), value);
        check(value == 32'(expected[k]), $sformatf("engine counter %0d on event %0d reads %0d, expected %0d", k,
                                                   pairs[p][k], value, expected[k]));
        check(expected[k] > 50, $sformatf("event %0d happened only %0d times", pairs[p][k], expected[k]));
      end
      write(TRIG_CTRL, 32'h0);
      $display("stash events %0d and %0d: engine counters read %0d and %0d", pairs[p][0], pairs[p][1], expected[0],
               expected[1]);
    end
    write(branch_offset(0, 0), 32'h0);
  endtask

  // A capture of REQ_IN qualified by its lane, read back through the window: every stored entry is
  // a request with its stash fields and its cycle.
  task automatic test_trace_requests();
    int started_at;
    int stopped_at;
    int requests[$];
    logic [31:0] status;
    int total;
    set_lanes('{`GHA_PRB_REQ_IN, `GHA_PRB_OFF, `GHA_PRB_OFF, `GHA_PRB_OFF});
    write(TRACE_CTRL, 32'h10);
    reg_write(TRACE_CMD, 32'h1, started_at);
    run(200, 30);
    reg_write(TRACE_CMD, 32'h2, stopped_at);
    repeat (10) @(posedge clk);
    read(TRACE_STATUS, status);
    check(status[2:0] == 3'b100, $sformatf("trace status %h after the stop", status));
    for (int t = started_at + 1; t <= stopped_at; t++) if (port_log[t].req_valid) requests.push_back(t);
    total = int'(status[26:16]);
    check(total == requests.size(), $sformatf("%0d entries stored, %0d requests", total, requests.size()));
    write(TRACE_RD_PTR, 32'h0);
    for (int i = 0; i < total && i < requests.size(); i++) begin
      logic [127:0] entry;
      for (int w = 0; w < 4; w++) read(rd_data_offset(w), entry[32*w+:32]);
      check(entry[63:0] === expected_group(port_log[requests[i]], `GHA_PRB_REQ_IN), $sformatf(
            "entry %0d lane %h, expected %h", i, entry[63:0], expected_group(port_log[requests[i]], `GHA_PRB_REQ_IN)));
      check(entry[95:64] == 32'(requests[i]), $sformatf("entry %0d time %0d, expected %0d", i, entry[95:64],
                                                        requests[i]));
    end
    $display("trace: %0d request entries read back", total);
  endtask

  initial begin
    foreach (lane_group[k]) lane_group[k] = 4'h0;
    foreach (cmp_cfg[m]) begin
      cmp_line[m] = '0;
      cmp_mask[m] = '0;
      cmp_cfg[m]  = '0;
    end
    evt_select[0] = 5'd0;
    evt_select[1] = 5'd0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    test_stash_lanes();
    test_event_inputs();
    test_event_counts();
    test_trace_requests();

    $display("%0d lane samples checked, comparator matches %0d %0d %0d %0d, event input hits %0d %0d",
             lane_checks, match_seen[0], match_seen[1], match_seen[2], match_seen[3], event_seen[0],
             event_seen[1]);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", failures);
    end
    $finish;
  end

endmodule

bind gha_dbg gha_dbg_checker u_dbg_checker (
    .clk(clk),
    .rst_n(rst_n),
    .dbg_reg_read(dbg_reg_read),
    .window_read(u_regs.in_rd_data),
    .dbg_reg_rdata(dbg_reg_rdata),
    .int_trigger(int_trigger),
    .int_fail(int_fail),
    .int_done(int_done),
    .armed(u_core.u_trigger.armed),
    .sample_trigger(u_core.sample_trigger),
    .state(trig_state),
    .cnt_value(cnt_value),
    .running(trace_running),
    .open(u_core.u_trace.open_reg),
    .done(trace_done),
    .wrapped(trace_wrapped),
    .mode_circular(mode_circular),
    .cmd_start(cmd_start),
    .store(u_core.u_trace.store),
    .load(u_core.u_trace.load_reg),
    .close(u_core.u_trace.close),
    .wr_ptr(trace_wr_ptr),
    .entry_time(u_core.u_trace.entry_low_reg[95:64]),
    .ram_ce(u_core.u_trace.u_ram.ce),
    .ram_we(u_core.u_trace.u_ram.we)
);
