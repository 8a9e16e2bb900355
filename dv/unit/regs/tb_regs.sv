// Unit testbench of the APB registers, error log and event counters
`include "gha_defs.vh"

module tb_regs;

`ifdef GHA_LARGE
  parameter N_REQ = 16;
  parameter SF_WAYS = 16;
  parameter SF_SETS = 4096;
  parameter N_TRK = 128;
  parameter N_RD = 96;
  localparam logic [31:0] BUILD0_EXPECTED = 32'h1000_1010;
  localparam logic [31:0] BUILD1_EXPECTED = 32'h0000_6080;
`else
  parameter N_REQ = 4;
  parameter SF_WAYS = 8;
  parameter SF_SETS = 1024;
  parameter N_TRK = 32;
  parameter N_RD = 24;
  localparam logic [31:0] BUILD0_EXPECTED = 32'h0400_0804;
  localparam logic [31:0] BUILD1_EXPECTED = 32'h0000_1820;
`endif

  // The counters can be built with a narrow low half so that a short run crosses the carry.
`ifdef TB_EVC_LOW_W
  parameter LOW_W = `TB_EVC_LOW_W;
`else
  parameter LOW_W = 24;
`endif

  parameter ERR_SOURCES = 7;
  parameter RANDOM_WRITES = 400;
  parameter COUNT_CYCLES = 3000;

  localparam REQ_W = $clog2(N_REQ);
  localparam SET_W = $clog2(SF_SETS);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam TRK_W = $clog2(N_TRK);
  localparam RD_CNT_W = $clog2(N_RD + 1);
  localparam LINE_W = `GHA_LINE_W;
  localparam ERR_REC_W = 1 + `GHA_ERRC_W + REQ_W + LINE_W;
  localparam EVENTS = `GHA_EVT_NUM;

  // offsets
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] VERSION = 12'h004;
  localparam logic [11:0] BUILD0 = 12'h008;
  localparam logic [11:0] BUILD1 = 12'h00C;
  localparam logic [11:0] ERR_STATUS = 12'h040;
  localparam logic [11:0] ERR_INFO = 12'h044;
  localparam logic [11:0] ERR_SET = 12'h048;
  localparam logic [11:0] ERR_ADDR_LO = 12'h04C;
  localparam logic [11:0] ERR_ADDR_HI = 12'h050;
  localparam logic [11:0] ERR_COUNT = 12'h054;
  localparam logic [11:0] INT_STATUS = 12'h080;
  localparam logic [11:0] INT_ENABLE = 12'h084;
  localparam logic [11:0] INT_RAW = 12'h088;
  localparam logic [11:0] WI_WAY_DISABLE = 12'h0C0;
  localparam logic [11:0] WI_SNOOP = 12'h0C4;
  localparam logic [11:0] WI_THROTTLE = 12'h0C8;
  localparam logic [11:0] QOS_AGE = 12'h0CC;
  localparam logic [11:0] STASH_CTRL = 12'h0D0;
  localparam logic [11:0] SF_INJECT = 12'h100;
  localparam logic [11:0] DOM_ONLINE = 12'h140;
  localparam logic [11:0] DOM_EXIT = 12'h144;
  localparam logic [11:0] HWM_TRK = 12'h180;
  localparam logic [11:0] HWM_RD = 12'h184;
  localparam logic [11:0] HWM_SNPQ = 12'h188;
  localparam logic [11:0] HWM_EGRQ = 12'h18C;
  localparam logic [11:0] HWM_CTRL = 12'h190;
  localparam logic [11:0] EVC_CTRL = 12'h1C0;

  function automatic logic [11:0] evc_sel_offset(int n);
    return 12'h200 + 12'(16 * n);
  endfunction

  function automatic logic [11:0] evc_lo_offset(int n);
    return 12'h204 + 12'(16 * n);
  endfunction

  function automatic logic [11:0] evc_hi_offset(int n);
    return 12'h208 + 12'(16 * n);
  endfunction

  // interrupt bits
  localparam int INT_SF_UNCORRECTABLE = 0;
  localparam int INT_SF_CORRECTED = 1;
  localparam int INT_AXI_ERROR = 2;
  localparam int INT_PROTOCOL_ERROR = 3;
  localparam int INT_INJECT_DONE = 7;
  localparam int INT_ERR_OVERFLOW = 8;

  logic clk;
  logic rst_n = 1'b0;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic sweep_done = 1'b0;
  logic sweep_last = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [`GHA_APB_ADDR_W-1:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [ERR_SOURCES*ERR_REC_W-1:0] err_records = '0;
  logic ecc_corr_valid = 1'b0;
  logic ecc_uncorr_valid = 1'b0;
  logic [SET_W-1:0] ecc_set = '0;
  logic [WAY_W-1:0] ecc_way = '0;
  logic [`GHA_ECC_W-1:0] ecc_syndrome = '0;
  logic [N_REQ-1:0] online = '0;
  logic [SF_WAYS-1:0] way_disable;
  logic force_bcast;
  logic throttle_en;
  logic [REQ_W-1:0] throttle_req;
  logic [2:0] throttle_limit;
  logic [7:0] age_limit;
  logic stash_en;
  logic inj_arm;
  logic inj_double;
  logic [SET_W-1:0] inj_set;
  logic [WAY_W-1:0] inj_way;
  logic inj_done = 1'b0;
  logic [16*`GHA_EVT_W-1:0] evc_sel;
  logic evc_freeze;
  logic evc_clear;
  logic [16*48-1:0] evc_values;
  logic hwm_clear;
  logic [TRK_W:0] hwm_occupancy;
  logic [RD_CNT_W-1:0] hwm_rd_inflight;
  logic [TRK_W:0] hwm_snp_queue;
  logic [TRK_W+1:0] hwm_egr_queue;
  logic [EVENTS-1:0] events = '0;
  logic [TRK_W:0] occupancy = '0;
  logic [RD_CNT_W-1:0] rd_inflight = '0;
  logic [TRK_W:0] snp_queue_depth = '0;
  logic [TRK_W+1:0] egr_queue_depth = '0;

  // Debug port responder: word w reads {w, 16'hD0B6} and the last word of the window is unmapped.
  logic dbg_reg_read;
  logic dbg_reg_write;
  logic [8:0] dbg_reg_addr;
  logic [31:0] dbg_reg_wdata;
  logic [3:0] dbg_reg_strb;
  logic [31:0] dbg_reg_rdata;
  logic dbg_reg_mapped;
  logic [2:0] dbg_int = '0;
  int dbg_reads;
  int dbg_writes;
  logic [8:0] dbg_last_addr;
  logic [31:0] dbg_last_wdata;
  logic [3:0] dbg_last_strb;

  assign dbg_reg_rdata = dbg_reg_read ? {7'd0, dbg_reg_addr, 16'hD0B6} : 32'd0;
  assign dbg_reg_mapped = (dbg_reg_addr != 9'h1FF);

  always @(posedge clk) begin
    if (dbg_reg_read) dbg_reads++;
    if (dbg_reg_write) begin
      dbg_writes++;
      dbg_last_addr <= dbg_reg_addr;
      dbg_last_wdata <= dbg_reg_wdata;
      dbg_last_strb <= dbg_reg_strb;
    end
  end

  gha_regs #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK),
      .N_RD(N_RD),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS),
      .ERR_SOURCES(ERR_SOURCES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .sweep_last(sweep_last),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(pprot),
      .s_apb_prdata(prdata),
      .s_apb_pready(pready),
      .s_apb_pslverr(pslverr),
      .irq(irq),
      .err_records(err_records),
      .ecc_corr_valid(ecc_corr_valid),
      .ecc_uncorr_valid(ecc_uncorr_valid),
      .ecc_set(ecc_set),
      .ecc_way(ecc_way),
      .ecc_syndrome(ecc_syndrome),
      .online(online),
      .exiting('0),
      .way_disable(way_disable),
      .force_bcast(force_bcast),
      .throttle_en(throttle_en),
      .throttle_req(throttle_req),
      .throttle_limit(throttle_limit),
      .age_limit(age_limit),
      .stash_en(stash_en),
      .inj_arm(inj_arm),
      .inj_double(inj_double),
      .inj_set(inj_set),
      .inj_way(inj_way),
      .inj_done(inj_done),
      .evc_sel(evc_sel),
      .evc_freeze(evc_freeze),
      .evc_clear(evc_clear),
      .evc_values(evc_values),
      .hwm_clear(hwm_clear),
      .hwm_occupancy(hwm_occupancy),
      .hwm_rd_inflight(hwm_rd_inflight),
      .hwm_snp_queue(hwm_snp_queue),
      .hwm_egr_queue(hwm_egr_queue),
      .dbg_reg_read(dbg_reg_read),
      .dbg_reg_write(dbg_reg_write),
      .dbg_reg_addr(dbg_reg_addr),
      .dbg_reg_wdata(dbg_reg_wdata),
      .dbg_reg_strb(dbg_reg_strb),
      .dbg_reg_rdata(dbg_reg_rdata),
      .dbg_reg_mapped(dbg_reg_mapped),
      .dbg_int_trigger(dbg_int[0]),
      .dbg_int_fail(dbg_int[1]),
      .dbg_int_done(dbg_int[2])
  );

  gha_evc #(
      .N_TRK(N_TRK),
      .N_RD (N_RD),
      .LOW_W(LOW_W)
  ) u_evc (
      .clk(clk),
      .rst_n(rst_n),
      .events(events),
      .evc_sel(evc_sel),
      .evc_freeze(evc_freeze),
      .evc_clear(evc_clear),
      .evc_values(evc_values),
      .occupancy(occupancy),
      .rd_inflight(rd_inflight),
      .snp_queue_depth(snp_queue_depth),
      .egr_queue_depth(egr_queue_depth),
      .hwm_clear(hwm_clear),
      .hwm_occupancy(hwm_occupancy),
      .hwm_rd_inflight(hwm_rd_inflight),
      .hwm_snp_queue(hwm_snp_queue),
      .hwm_egr_queue(hwm_egr_queue)
  );

  // checks
  int failures = 0;

  task automatic check(bit condition, string what);
    if (!condition) begin
      failures++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic check_value(logic [31:0] seen, logic [31:0] expected, string what);
    check(seen === expected, $sformatf("%s: read %h, expected %h", what, seen, expected));
  endtask

  // APB master
  int access_cycle;
  int access_waits;

  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output bit error);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= write ? data : 32'h0;
    pstrb <= write ? strobe : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    access_cycle = cycle;
    access_waits = 0;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) break;
      access_waits++;
      if (access_waits > 1000) begin
        $error("APB access to %h got no PREADY", address);
        $finish;
      end
    end
    read_data = prdata;
    error = (pslverr === 1'b1);
    if (sweep_done) begin
      check(access_waits == 1, $sformatf("access to %h took %0d wait states", address, access_waits
            ));
    end
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF, input bit expect_error = 1'b0);
    logic [31:0] unused;
    bit error;
    apb_access(1'b1, address, data, strobe, unused, error);
    check(error == expect_error, $sformatf("write to %h: PSLVERR %0d", address, error));
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    bit error;
    apb_access(1'b0, address, 32'h0, 4'h0, data, error);
    check(error == expect_error, $sformatf("read of %h: PSLVERR %0d", address, error));
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected);
    logic [31:0] data;
    apb_read(address, data);
    check_value(data, expected, $sformatf("register %h", address));
  endtask

  // model of the read-write registers: implemented bits and expected contents
  logic [31:0] rw_mask [logic [11:0]];
  logic [31:0] rw_value[logic [11:0]];
  logic [11:0] rw_list [$];

  function automatic logic [31:0] ones(int width);
    return (width >= 32) ? 32'hFFFF_FFFF : ((32'd1 << width) - 1);
  endfunction

  task automatic add_rw(logic [11:0] address, logic [31:0] mask, logic [31:0] reset_value);
    rw_mask[address]  = mask;
    rw_value[address] = reset_value;
    rw_list.push_back(address);
  endtask

  function automatic logic [31:0] strobe_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  task automatic write_rw(logic [11:0] address, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic [31:0] bytes = strobe_mask(strobe);
    apb_write(address, data, strobe);
    rw_value[address] = ((rw_value[address] & ~bytes) | (data & bytes)) & rw_mask[address];
  endtask

  task automatic check_rw_all(string phase);
    foreach (rw_list[i]) begin
      logic [31:0] data;
      apb_read(rw_list[i], data);
      check_value(data, rw_value[rw_list[i]], $sformatf("%s, register %h", phase, rw_list[i]));
    end
  endtask

  // the override and control outputs must mirror the registers
  task automatic check_outputs(string phase);
    // a write shows in the cycle after its access
    @(posedge clk);
    check(way_disable == rw_value[WI_WAY_DISABLE][SF_WAYS-1:0], {phase, ": way_disable"});
    check(force_bcast == rw_value[WI_SNOOP][0], {phase, ": force_bcast"});
    check(throttle_en == rw_value[WI_THROTTLE][0], {phase, ": throttle_en"});
    check(throttle_req == rw_value[WI_THROTTLE][4+:REQ_W], {phase, ": throttle_req"});
    check(throttle_limit == rw_value[WI_THROTTLE][10:8], {phase, ": throttle_limit"});
    check(age_limit == rw_value[QOS_AGE][7:0], {phase, ": age_limit"});
    check(stash_en === rw_value[STASH_CTRL][0], {phase, ": stash_en"});
    check(inj_arm == rw_value[SF_INJECT][0], {phase, ": inj_arm"});
    check(inj_double == rw_value[SF_INJECT][1], {phase, ": inj_double"});
    check(inj_way == rw_value[SF_INJECT][4+:WAY_W], {phase, ": inj_way"});
    check(inj_set == rw_value[SF_INJECT][16+:SET_W], {phase, ": inj_set"});
    check(evc_freeze == rw_value[EVC_CTRL][0], {phase, ": evc_freeze"});
    for (int n = 0; n < 16; n++) begin
      check(evc_sel[n*5+:5] == rw_value[evc_sel_offset(n)][4:0], $sformatf(
            "%s: evc_sel %0d", phase, n));
    end
  endtask

  // error reports, held for one cycle
  typedef struct {
    int source;
    logic [3:0] class_code;
    logic [REQ_W-1:0] src;
    logic [LINE_W-1:0] line;
  } report_t;

  task automatic send_reports(report_t reports[$], bit ecc_corr = 0, bit ecc_uncorr = 0,
                              logic [SET_W-1:0] set = '0, logic [WAY_W-1:0] way = '0,
                              logic [6:0] syndrome = '0);
    logic [ERR_SOURCES*ERR_REC_W-1:0] records = '0;
    foreach (reports[i]) begin
      records[reports[i].source*ERR_REC_W+:ERR_REC_W] = {
        1'b1, reports[i].class_code, reports[i].src, reports[i].line
      };
    end
    @(posedge clk);
    err_records <= records;
    ecc_corr_valid <= ecc_corr;
    ecc_uncorr_valid <= ecc_uncorr;
    ecc_set <= set;
    ecc_way <= way;
    ecc_syndrome <= syndrome;
    @(posedge clk);
    err_records <= '0;
    ecc_corr_valid <= 1'b0;
    ecc_uncorr_valid <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  function automatic report_t make_report(int source, logic [3:0] class_code);
    report_t report;
    report.source = source;
    report.class_code = class_code;
    report.src = REQ_W'($urandom);
    report.line = {10'($urandom), 32'($urandom)};
    return report;
  endfunction

  task automatic expect_log(report_t report, int count, bit overflow, string what);
    logic [31:0] data;
    apb_read(ERR_STATUS, data);
    check_value(data, {30'd0, overflow, 1'b1}, {what, ": ERR_STATUS"});
    apb_read(ERR_INFO, data);
    check_value(data, {12'd0, 4'd0, 8'd0, 4'(report.src), report.class_code}, {what, ": ERR_INFO"});
    apb_read(ERR_SET, data);
    check_value(data, 32'd0, {what, ": ERR_SET"});
    apb_read(ERR_ADDR_LO, data);
    check_value(data, report.line[31:0], {what, ": ERR_ADDR_LO"});
    apb_read(ERR_ADDR_HI, data);
    check_value(data, {22'd0, report.line[41:32]}, {what, ": ERR_ADDR_HI"});
    apb_read(ERR_COUNT, data);
    check_value(data, count, {what, ": ERR_COUNT"});
  endtask

  task automatic clear_log();
    apb_write(ERR_STATUS, 32'h0000_0103);
    apb_write(INT_STATUS, 32'h0000_01FF);
  endtask

  // reset, with PREADY held low through reset and the sweep
  task automatic test_reset_and_sweep();
    repeat (3) @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= ID;
    @(posedge clk);
    penable <= 1'b1;
    repeat (10) begin
      @(posedge clk);
      check(pready !== 1'b1, "PREADY in reset");
    end
    rst_n <= 1'b1;
    repeat (30) begin
      @(posedge clk);
      check(pready !== 1'b1, "PREADY before the sweep is done");
    end
    // the access completes in the first cycle after the sweep's last cycle
    sweep_last <= 1'b1;
    @(posedge clk);
    check(pready !== 1'b1, "PREADY in the sweep's last cycle");
    sweep_last <= 1'b0;
    sweep_done <= 1'b1;
    @(posedge clk);
    check(pready === 1'b1, "PREADY in the first cycle after the sweep");
    check_value(prdata, 32'h4748_4100, "ID read across the sweep");
    psel <= 1'b0;
    penable <= 1'b0;
    expect_read(VERSION, 32'h0000_0100);
  endtask

  task automatic test_reset_values();
    expect_read(ID, 32'h4748_4100);
    expect_read(VERSION, 32'h0000_0100);
    expect_read(BUILD0, BUILD0_EXPECTED);
    expect_read(BUILD1, BUILD1_EXPECTED);
    expect_read(ERR_STATUS, 32'd0);
    expect_read(ERR_INFO, 32'd0);
    expect_read(ERR_SET, 32'd0);
    expect_read(ERR_ADDR_LO, 32'd0);
    expect_read(ERR_ADDR_HI, 32'd0);
    expect_read(ERR_COUNT, 32'd0);
    expect_read(INT_STATUS, 32'd0);
    expect_read(INT_RAW, 32'd0);
    expect_read(DOM_ONLINE, 32'(online));
    expect_read(DOM_EXIT, 32'd0);
    expect_read(HWM_TRK, 32'd0);
    expect_read(HWM_RD, 32'd0);
    expect_read(HWM_SNPQ, 32'd0);
    expect_read(HWM_EGRQ, 32'd0);
    expect_read(HWM_CTRL, 32'd0);
    expect_read(STASH_CTRL, 32'h0000_0001);
    check(stash_en === 1'b1, "stash_en after reset");
    for (int n = 1; n < 16; n++) begin
      expect_read(evc_lo_offset(n), 32'd0);
      expect_read(evc_hi_offset(n), 32'd0);
    end
    check_rw_all("reset");
    check_outputs("reset");
    check(irq === 1'b0, "irq after reset");
  endtask

  task automatic test_read_write();
    // all ones then all zeros
    foreach (rw_list[i]) begin
      if (rw_list[i] != EVC_CTRL) write_rw(rw_list[i], 32'hFFFF_FFFF);
    end
    check_rw_all("all ones");
    check_outputs("all ones");
    foreach (rw_list[i]) write_rw(rw_list[i], 32'h0);
    check_rw_all("all zeros");
    check_outputs("all zeros");

    // read-only registers keep their value
    apb_write(ID, 32'h0);
    apb_write(BUILD0, 32'h0);
    apb_write(ERR_INFO, 32'hFFFF_FFFF);
    apb_write(ERR_COUNT, 32'hFFFF_FFFF);
    apb_write(INT_RAW, 32'hFFFF_FFFF);
    apb_write(DOM_ONLINE, 32'h0);
    apb_write(DOM_EXIT, 32'hFFFF_FFFF);
    apb_write(HWM_TRK, 32'hFFFF_FFFF);
    apb_write(evc_lo_offset(5), 32'hFFFF_FFFF);
    apb_write(evc_hi_offset(5), 32'hFFFF_FFFF);
    expect_read(ID, 32'h4748_4100);
    expect_read(BUILD0, BUILD0_EXPECTED);
    expect_read(ERR_INFO, 32'd0);
    expect_read(ERR_COUNT, 32'd0);
    expect_read(INT_RAW, 32'd0);
    expect_read(DOM_ONLINE, 32'(online));
    expect_read(DOM_EXIT, 32'd0);
    expect_read(HWM_TRK, 32'd0);

    // random values with random strobes
    for (int k = 0; k < RANDOM_WRITES; k++) begin
      logic [11:0] address = rw_list[$urandom_range(rw_list.size()-1)];
      write_rw(address, $urandom, 4'($urandom));
    end
    check_rw_all("random strobes");
    check_outputs("random strobes");

    // byte strobes, one byte at a time
    write_rw(WI_THROTTLE, 32'h0);
    write_rw(WI_THROTTLE, 32'hFFFF_FFFF, 4'b0010);
    expect_read(WI_THROTTLE, 32'h0000_0700);
    write_rw(WI_THROTTLE, 32'h0000_00F1, 4'b1101);
    expect_read(WI_THROTTLE, 32'h0000_0701 | (32'h0000_00F0 & (ones(REQ_W) << 4)));
    write_rw(QOS_AGE, 32'h0000_0033, 4'b0000);
    expect_read(QOS_AGE, rw_value[QOS_AGE]);
    write_rw(SF_INJECT, 32'h0);
    write_rw(SF_INJECT, 32'hFFFF_FFFF, 4'b0100);
    expect_read(SF_INJECT, 32'h00FF_0000 & rw_mask[SF_INJECT]);
    check(inj_arm === 1'b0, "inj_arm raised by a write without byte 0");
    check_outputs("byte strobes");

    // later tests expect the reset enables
    write_rw(INT_ENABLE, 32'h0000_0005);
  endtask

  task automatic test_unmapped();
    logic [11:0] unmapped[$] = '{
        12'h010,
        12'h03C,
        12'h058,
        12'h07C,
        12'h08C,
        12'h0D4,
        12'h0FC,
        12'h104,
        12'h148,
        12'h194,
        12'h1C4,
        12'h1FC,
        12'h20C,
        12'h2FC,
        12'h300,
        12'h7FC
    };
    logic [31:0] data;
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], data, 1'b1);
      check_value(data, 32'd0, $sformatf("unmapped read %h", unmapped[i]));
      apb_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    check(dbg_reads == 0 && dbg_writes == 0, "access below 0x800 reached the debug port");
    check_rw_all("after unmapped writes");
    check_outputs("after unmapped writes");
    expect_read(ERR_STATUS, 32'd0);
    expect_read(INT_RAW, 32'd0);
  endtask

  // The debug half is passed on: one read pulse per read, one write pulse per write, the
  // responder's data and mapped flag, and the three debug interrupt sources.
  task automatic test_debug_port();
    logic [11:0] debug[$] = '{12'h800, 12'h810, 12'h824, 12'h9A0, 12'h9AC, 12'hFF8};
    logic [31:0] data;
    int reads;
    int writes;
    foreach (debug[i]) begin
      logic [8:0] word = debug[i][10:2];
      reads = dbg_reads;
      writes = dbg_writes;
      apb_read(debug[i], data);
      repeat (2) @(posedge clk);
      check_value(data, {7'd0, word, 16'hD0B6}, $sformatf("debug read %h", debug[i]));
      check(dbg_reads == reads + 1 && dbg_writes == writes, $sformatf("debug read %h pulses", debug[i]));
      apb_write(debug[i], 32'h1234_5678 ^ debug[i], 4'b1010);
      repeat (2) @(posedge clk);
      check(dbg_writes == writes + 1 && dbg_reads == reads + 1, $sformatf("debug write %h pulses", debug[i]));
      check(dbg_last_addr == word && dbg_last_wdata == (32'h1234_5678 ^ debug[i]) && dbg_last_strb == 4'b1010,
            $sformatf("debug write %h fields", debug[i]));
    end
    apb_read(12'hFFC, data, 1'b1);
    check_value(data, 32'd0, "unmapped debug read");
    apb_write(12'hFFC, 32'hFFFF_FFFF, 4'hF, 1'b1);
    check_rw_all("after debug accesses");

    for (int n = 0; n < 3; n++) begin
      @(posedge clk);
      dbg_int <= 3'b001 << n;
      @(posedge clk);
      dbg_int <= 3'b000;
      repeat (4) @(posedge clk);
      expect_read(INT_RAW, 32'h10 << n);
      apb_write(INT_STATUS, 32'h10 << n);
      expect_read(INT_RAW, 32'd0);
    end
  endtask

  task automatic test_error_log();
    report_t first;
    report_t second;
    report_t none;
    report_t reports[$];
    report_t no_reports[$];
    logic [31:0] data;
    int rise;

    none.src = '0;
    none.line = '0;

    // first error, with the interrupt line
    first = make_report(3, `GHA_ERRC_AXI_READ);
    @(posedge clk);
    err_records[3*ERR_REC_W+:ERR_REC_W] <= {1'b1, first.class_code, first.src, first.line};
    rise = cycle;
    @(posedge clk);
    err_records <= '0;
    while (irq !== 1'b1 && cycle < rise + 10) @(posedge clk);
    check(cycle - rise <= 4, $sformatf("irq rose %0d cycles after the error", cycle - rise));
    expect_log(first, 1, 0, "first error");
    expect_read(INT_RAW, 32'h1 << INT_AXI_ERROR);
    expect_read(INT_STATUS, 32'h1 << INT_AXI_ERROR);

    // a second error is counted and flags overflow
    second = make_report(1, `GHA_ERRC_ILLEGAL_OPCODE);
    send_reports('{second});
    expect_log(first, 2, 1, "second error");
    expect_read(
        INT_RAW,
        (32'h1 << INT_AXI_ERROR) | (32'h1 << INT_PROTOCOL_ERROR) | (32'h1 << INT_ERR_OVERFLOW));
    expect_read(INT_STATUS, 32'h1 << INT_AXI_ERROR);

    // the W1C bits act only under their strobe
    apb_write(ERR_STATUS, 32'h0000_0103, 4'b0000);
    expect_log(first, 2, 1, "clear without strobes");

    // clearing the log zeroes the captured fields and keeps the count
    apb_write(ERR_STATUS, 32'h0000_0001);
    expect_read(ERR_STATUS, 32'h0000_0002);
    expect_read(ERR_INFO, 32'd0);
    expect_read(ERR_ADDR_LO, 32'd0);
    expect_read(ERR_ADDR_HI, 32'd0);
    expect_read(ERR_COUNT, 32'd2);
    apb_write(ERR_STATUS, 32'h0000_0002);
    expect_read(ERR_STATUS, 32'd0);
    apb_write(ERR_STATUS, 32'h0000_0100);
    expect_read(ERR_COUNT, 32'd0);

    // the interrupt falls after the last enabled bit is cleared
    check(irq === 1'b1, "irq with AXI_ERROR pending");
    apb_write(INT_STATUS, 32'h1 << INT_AXI_ERROR);
    rise = cycle;
    while (irq !== 1'b0 && cycle < rise + 10) @(posedge clk);
    check(cycle - rise <= 4, $sformatf("irq fell %0d cycles after the clear", cycle - rise));
    expect_read(INT_RAW, (32'h1 << INT_PROTOCOL_ERROR) | (32'h1 << INT_ERR_OVERFLOW));
    apb_write(INT_STATUS, 32'h0000_01FF);
    expect_read(INT_RAW, 32'd0);

    // several sources in one cycle: the lowest-numbered is captured
    reports = '{
        make_report(5, `GHA_ERRC_UNEXPECTED_DAT),
        make_report(2, `GHA_ERRC_READ_FROM_OWNER),
        make_report(6, `GHA_ERRC_AXI_WRITE)
    };
    send_reports(reports);
    expect_log(reports[1], 3, 1, "three sources");
    check(irq === 1'b1, "irq after AXI_WRITE");
    clear_log();
    apb_write(ERR_STATUS, 32'h0000_0100);

    // corrected filter error: set, way and syndrome, no requester or line
    send_reports(no_reports, 1'b1, 1'b0, SET_W'(SF_SETS - 3), WAY_W'(SF_WAYS - 2), 7'h5A);
    expect_read(ERR_STATUS, 32'h0000_0001);
    expect_read(ERR_INFO, 32'(`GHA_ERRC_SF_CORRECTED) | (32'h5A << 8) | (32'(SF_WAYS - 2) << 16));
    expect_read(ERR_SET, 32'(SF_SETS - 3));
    expect_read(ERR_ADDR_LO, 32'd0);
    expect_read(ERR_COUNT, 32'd1);
    expect_read(INT_RAW, 32'h1 << INT_SF_CORRECTED);
    check(irq === 1'b0, "irq from a disabled source");
    clear_log();
    apb_write(ERR_STATUS, 32'h0000_0100);

    // uncorrectable filter error together with a record: both counted, one captured
    reports = '{make_report(0, `GHA_ERRC_REQ_CREDIT)};
    send_reports(reports, 1'b0, 1'b1, SET_W'(7), WAY_W'(1), 7'h03);
    expect_read(ERR_COUNT, 32'd2);
    expect_read(ERR_STATUS, 32'h0000_0003);
    apb_read(ERR_INFO, data);
    check(data[3:0] == `GHA_ERRC_SF_UNCORRECTABLE || data[3:0] == `GHA_ERRC_REQ_CREDIT, $sformatf(
          "captured class %h", data[3:0]));
    expect_read(INT_RAW,
                (32'h1 << INT_SF_UNCORRECTABLE) | (32'h1 << INT_PROTOCOL_ERROR) |
                (32'h1 << INT_ERR_OVERFLOW));
    check(irq === 1'b1, "irq after SF_UNCORRECTABLE");

    // enable mask
    apb_write(INT_ENABLE, 32'h0);
    repeat (4) @(posedge clk);
    check(irq === 1'b0, "irq with every source disabled");
    expect_read(INT_STATUS, 32'd0);
    apb_write(INT_ENABLE, 32'h0000_0100);
    repeat (4) @(posedge clk);
    check(irq === 1'b1, "irq from ERR_OVERFLOW");
    expect_read(INT_STATUS, 32'h1 << INT_ERR_OVERFLOW);
    apb_write(INT_ENABLE, 32'h0000_0005);
    clear_log();
    apb_write(ERR_STATUS, 32'h0000_0100);
    repeat (4) @(posedge clk);
    check(irq === 1'b0, "irq after clearing everything");

    // an error arriving in the cycle its predecessor is cleared opens a fresh log
    first = make_report(4, `GHA_ERRC_UNEXPECTED_RSP);
    send_reports('{first});
    fork
      apb_write(ERR_STATUS, 32'h0000_0001);
      begin
        // the write lands at the end of its second access cycle, three cycles from here
        repeat (2) @(posedge clk);
        second = make_report(0, `GHA_ERRC_REQ_OFFLINE);
        err_records[0+:ERR_REC_W] <= {1'b1, second.class_code, second.src, second.line};
        @(posedge clk);
        err_records <= '0;
      end
    join
    repeat (3) @(posedge clk);
    apb_read(ERR_STATUS, data);
    check(data[0] == 1'b1, "log valid after clear and error together");
    apb_read(ERR_INFO, data);
    check(data[3:0] == `GHA_ERRC_REQ_OFFLINE, "new error captured at the clear");
    apb_read(ERR_COUNT, data);
    check_value(data, 32'd2, "count after clear and error together");
    clear_log();
    apb_write(ERR_STATUS, 32'h0000_0100);

    // filter classes that come as records raise their own interrupt bits
    first = make_report(5, `GHA_ERRC_SF_CORRECTED);
    send_reports('{first});
    expect_log(first, 1, 0, "corrected class in a record");
    expect_read(INT_RAW, 32'h1 << INT_SF_CORRECTED);
    clear_log();
    apb_write(ERR_STATUS, 32'h0000_0100);
    first = make_report(2, `GHA_ERRC_SF_UNCORRECTABLE);
    send_reports('{first});
    expect_log(first, 1, 0, "uncorrectable class in a record");
    expect_read(INT_RAW, 32'h1 << INT_SF_UNCORRECTABLE);
    check(irq === 1'b1, "irq after SF_UNCORRECTABLE in a record");
    clear_log();
    apb_write(ERR_STATUS, 32'h0000_0100);

    // ERR_COUNT saturates, preset close to the top
    force u_regs.err_count_reg = 32'hFFFF_FFFD;
    @(posedge clk);
    release u_regs.err_count_reg;
    reports = '{
        make_report(0, `GHA_ERRC_REQ_OFFLINE),
        make_report(1, `GHA_ERRC_REQ_CREDIT),
        make_report(2, `GHA_ERRC_AXI_READ),
        make_report(3, `GHA_ERRC_AXI_WRITE)
    };
    send_reports(reports);
    expect_read(ERR_COUNT, 32'hFFFF_FFFF);
    send_reports('{make_report(6, `GHA_ERRC_ILLEGAL_OPCODE)});
    expect_read(ERR_COUNT, 32'hFFFF_FFFF);
    clear_log();
    apb_write(ERR_STATUS, 32'h0000_0100);
    expect_read(ERR_COUNT, 32'd0);
    check(none.src == 0, "unused report");
  endtask

  // STASH_CTRL.EN: read and write under its strobe, and the enable output from the cycle after the
  // write completes. The reset value is checked with the others.
  task automatic test_stash_ctrl();
    write_rw(STASH_CTRL, 32'h0000_0001);
    expect_read(STASH_CTRL, 32'h0000_0001);
    check(stash_en === 1'b1, "stash_en after a write of 1");

    apb_write(STASH_CTRL, 32'hFFFF_FFFE);
    check(stash_en === 1'b1, "stash_en in the cycle its write completes");
    @(posedge clk);
    check(stash_en === 1'b0, "stash_en in the cycle after a write of 0");
    rw_value[STASH_CTRL] = 32'h0;
    expect_read(STASH_CTRL, 32'h0);

    apb_write(STASH_CTRL, 32'h0000_0001, 4'b1110);
    @(posedge clk);
    check(stash_en === 1'b0, "stash_en after a write without byte 0");
    expect_read(STASH_CTRL, 32'h0);

    apb_write(STASH_CTRL, 32'h8000_0101);
    check(stash_en === 1'b0, "stash_en in the cycle its write of 1 completes");
    @(posedge clk);
    check(stash_en === 1'b1, "stash_en in the cycle after a write of 1");
    rw_value[STASH_CTRL] = 32'h1;
    expect_read(STASH_CTRL, 32'h0000_0001);

    // other registers leave it alone
    write_rw(QOS_AGE, 32'h0000_0000);
    write_rw(WI_SNOOP, 32'h0000_0000);
    check_outputs("stash control");
    write_rw(QOS_AGE, 32'h0000_0040);
  endtask

  // A stash naming a target at or above N_REQ is logged as class 0xC with requester and line, and
  // raises PROTOCOL_ERROR like the other request classes.
  task automatic test_stash_target_log();
    report_t report;
    logic [31:0] data;
    int rise;
    apb_write(INT_ENABLE, (32'h1 << INT_PROTOCOL_ERROR));
    for (int source = 0; source < ERR_SOURCES; source++) begin
      report = make_report(source, 4'hC);
      @(posedge clk);
      err_records[source*ERR_REC_W+:ERR_REC_W] <= {1'b1, report.class_code, report.src, report.line};
      rise = cycle;
      @(posedge clk);
      err_records <= '0;
      while (irq !== 1'b1 && cycle < rise + 10) @(posedge clk);
      check(cycle - rise <= 4, $sformatf("irq rose %0d cycles after STASH_TARGET", cycle - rise));
      expect_log(report, 1, 0, $sformatf("STASH_TARGET from source %0d", source));
      apb_read(ERR_INFO, data);
      check(data[3:0] == 4'hC && data[7:4] == 4'(report.src) && data[19:8] == 12'h0, $sformatf(
            "STASH_TARGET fields in ERR_INFO %h", data));
      expect_read(INT_RAW, 32'h1 << INT_PROTOCOL_ERROR);
      expect_read(INT_STATUS, 32'h1 << INT_PROTOCOL_ERROR);
      clear_log();
      apb_write(ERR_STATUS, 32'h0000_0100);
      expect_read(ERR_STATUS, 32'd0);
    end

    // behind another error it is counted and overflows the log
    report = make_report(1, `GHA_ERRC_ILLEGAL_OPCODE);
    send_reports('{report});
    send_reports('{make_report(ERR_SOURCES - 1, 4'hC)});
    expect_log(report, 2, 1, "STASH_TARGET after another error");
    clear_log();
    apb_write(ERR_STATUS, 32'h0000_0100);
    apb_write(INT_ENABLE, 32'h0000_0005);
    repeat (4) @(posedge clk);
    check(irq === 1'b0, "irq after the STASH_TARGET checks");
  endtask

  task automatic test_injection();
    logic [31:0] value;
    value = 32'h0000_0003 | ((SF_WAYS - 1) << 4) | ((SF_SETS / 3) << 16);
    write_rw(SF_INJECT, value);
    check_outputs("armed");
    check(inj_arm === 1'b1, "inj_arm after the write");

    // done clears ARM and raises INJECT_DONE
    @(posedge clk);
    inj_done <= 1'b1;
    @(posedge clk);
    inj_done <= 1'b0;
    @(posedge clk);
    check(inj_arm === 1'b0, "inj_arm after inj_done");
    rw_value[SF_INJECT] = value & ~32'h1;
    expect_read(SF_INJECT, rw_value[SF_INJECT]);
    expect_read(INT_RAW, 32'h1 << INT_INJECT_DONE);
    check(irq === 1'b0, "irq from INJECT_DONE while disabled");

    // writing ARM as 0 cancels
    write_rw(SF_INJECT, value);
    write_rw(SF_INJECT, value & ~32'h1);
    @(posedge clk);
    check(inj_arm === 1'b0, "inj_arm after the cancel");
    apb_write(INT_STATUS, 32'h1 << INT_INJECT_DONE);
    expect_read(INT_RAW, 32'd0);
  endtask

  task automatic test_online();
    online <= N_REQ'($urandom);
    @(posedge clk);
    expect_read(DOM_ONLINE, 32'(online));
  endtask

  task automatic test_high_water();
    logic [31:0] expected[4] = '{0, 0, 0, 0};
    int top[4] = '{N_TRK, N_RD, N_TRK, 2 * N_TRK};
    int level[4];
    for (int step = 0; step < 40; step++) begin
      foreach (level[i]) begin
        level[i] = $urandom_range(top[i]);
        if (level[i] > expected[i]) expected[i] = level[i];
      end
      @(posedge clk);
      occupancy <= (TRK_W + 1)'(level[0]);
      rd_inflight <= RD_CNT_W'(level[1]);
      snp_queue_depth <= (TRK_W + 1)'(level[2]);
      egr_queue_depth <= (TRK_W + 2)'(level[3]);
    end
    @(posedge clk);
    occupancy <= 3;
    rd_inflight <= 2;
    snp_queue_depth <= 1;
    egr_queue_depth <= 0;
    repeat (2) @(posedge clk);
    expect_read(HWM_TRK, expected[0]);
    expect_read(HWM_RD, expected[1]);
    expect_read(HWM_SNPQ, expected[2]);
    expect_read(HWM_EGRQ, expected[3]);

    // the clear restarts from the current level; bit 0 only under its strobe
    apb_write(HWM_CTRL, 32'h1, 4'b1110);
    expect_read(HWM_TRK, expected[0]);
    apb_write(HWM_CTRL, 32'h1);
    expect_read(HWM_TRK, 32'd3);
    expect_read(HWM_RD, 32'd2);
    expect_read(HWM_SNPQ, 32'd1);
    expect_read(HWM_EGRQ, 32'd0);
    @(posedge clk);
    occupancy <= N_TRK;
    rd_inflight <= N_RD;
    snp_queue_depth <= N_TRK;
    egr_queue_depth <= 2 * N_TRK;
    @(posedge clk);
    occupancy <= 0;
    rd_inflight <= 0;
    snp_queue_depth <= 0;
    egr_queue_depth <= 0;
    expect_read(HWM_TRK, N_TRK);
    expect_read(HWM_RD, N_RD);
    expect_read(HWM_SNPQ, N_TRK);
    expect_read(HWM_EGRQ, 2 * N_TRK);
    apb_write(HWM_CTRL, 32'h1);
    expect_read(HWM_EGRQ, 32'd0);
  endtask

  // event model, counted from the same samples the counters take
  longint model_count[EVENTS];
  bit model_on = 1'b0;
  always @(posedge clk) begin
    if (model_on) begin
      for (int e = 0; e < EVENTS; e++) model_count[e] <= model_count[e] + longint'(events[e]);
    end
  end

  task automatic read_counter(int n, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    apb_read(evc_lo_offset(n), low);
    apb_read(evc_hi_offset(n), high);
    check(high[31:16] == 16'd0, $sformatf("EVC_HI(%0d) upper bits %h", n, high));
    value = {16'd0, high[15:0], low};
  endtask

  task automatic check_counters(string phase, bit frozen_zero = 0);
    for (int n = 0; n < 16; n++) begin
      longint value;
      int select = rw_value[evc_sel_offset(n)];
      longint expected = frozen_zero ? 0 : ((select < EVENTS) ? model_count[select] : 0);
      read_counter(n, value);
      check(
          value == expected, $sformatf(
          "%s: counter %0d on event %0d reads %0d, expected %0d", phase, n, select, value, expected
          ));
    end
  endtask

  task automatic run_events(int cycles, int density);
    repeat (cycles) begin
      logic [EVENTS-1:0] next = '0;
      for (int e = 1; e < EVENTS; e++) next[e] = ($urandom_range(99) < density);
      @(posedge clk);
      events <= next | EVENTS'(1);
    end
    @(posedge clk);
    events <= EVENTS'(1);
    repeat (4) @(posedge clk);
  endtask

  task automatic test_counters();
    logic [31:0] first;
    logic [31:0] second;
    int first_cycle;
    longint value;

    // CYCLE on counter 0 advances one a cycle between two reads, with the counters running
    // whatever value the read-write test left in FREEZE
    write_rw(EVC_CTRL, 32'h0);
    write_rw(evc_sel_offset(0), 32'(`GHA_EVT_CYCLE));
    apb_read(evc_lo_offset(0), first);
    first_cycle = access_cycle;
    repeat ($urandom_range(20)) @(posedge clk);
    apb_read(evc_lo_offset(0), second);
    check_value(second - first, access_cycle - first_cycle, "CYCLE count between two reads");

    // selects over every event and beyond, counted against the model
    for (int n = 0; n < 16; n++)
      write_rw(evc_sel_offset(n), (n < 15) ? 1 + ((n * 7 + $urandom_range(3)) % 31) : 31);
    write_rw(evc_sel_offset(3), 32'(`GHA_EVT_SF_MISS));
    write_rw(EVC_CTRL, 32'h2);
    repeat (4) @(posedge clk);
    foreach (model_count[e]) model_count[e] = 0;
    model_on = 1'b1;
    run_events(COUNT_CYCLES, 30);
    model_on = 1'b0;
    write_rw(EVC_CTRL, 32'h1);
    check_counters("running");

    // frozen counters ignore events
    run_events(200, 50);
    check_counters("frozen");

    // clear acts while frozen, and CLEAR reads back as 0
    apb_write(EVC_CTRL, 32'h3);
    expect_read(EVC_CTRL, 32'h1);
    check_counters("cleared", 1'b1);

    // clear under a low strobe does nothing
    write_rw(EVC_CTRL, 32'h0);
    model_on = 1'b1;
    foreach (model_count[e]) model_count[e] = 0;
    run_events(100, 40);
    model_on = 1'b0;
    apb_write(EVC_CTRL, 32'h3, 4'b1110);
    write_rw(EVC_CTRL, 32'h1);
    check_counters("strobe");
    write_rw(EVC_CTRL, 32'h0);

    // carry across the low half: count past three wraps of a narrow build
    if (LOW_W <= 12) begin
      write_rw(evc_sel_offset(7), 32'(`GHA_EVT_AXI_R_BEAT));
      write_rw(EVC_CTRL, 32'h2);
      repeat (4) @(posedge clk);
      @(posedge clk);
      events <= EVENTS'(1) | (EVENTS'(1) << `GHA_EVT_AXI_R_BEAT);
      repeat ((3 << LOW_W) + 5) @(posedge clk);
      events <= EVENTS'(1);
      repeat (4) @(posedge clk);
      read_counter(7, value);
      check(value == longint'((3 << LOW_W) + 5), $sformatf(
            "carry: counter reads %0d, expected %0d", value, (3 << LOW_W) + 5));
    end
  endtask

  // The stash events 26 to 29 on every counter: a directed pattern with counts worked out here,
  // then random events against the model.
  task automatic test_stash_events();
    int lengths[4] = '{7, 11, 13, 17};
    int expected[4];
    longint value;
    if (EVENTS < 30) begin
      check(0, $sformatf("only %0d events, the stash events are missing", EVENTS));
      return;
    end
    write_rw(EVC_CTRL, 32'h0);
    for (int n = 0; n < 16; n++) write_rw(evc_sel_offset(n), 32'(`GHA_EVT_STASH_SNP + n % 4));
    write_rw(EVC_CTRL, 32'h2);
    repeat (4) @(posedge clk);

    // event 26 + i is high for lengths[i] cycles in a row, and all four together for 5 more
    foreach (lengths[i]) begin
      expected[i] = lengths[i] + 5;
      @(posedge clk);
      events <= EVENTS'(1) | (EVENTS'(1) << (`GHA_EVT_STASH_SNP + i));
      repeat (lengths[i] - 1) @(posedge clk);
      @(posedge clk);
      events <= EVENTS'(1);
      repeat ($urandom_range(3)) @(posedge clk);
    end
    @(posedge clk);
    events <= EVENTS'(1) | (EVENTS'('hF) << `GHA_EVT_STASH_SNP);
    repeat (5) @(posedge clk);
    events <= EVENTS'(1);
    repeat (4) @(posedge clk);
    for (int n = 0; n < 16; n++) begin
      read_counter(n, value);
      check(value == longint'(expected[n%4]), $sformatf(
            "counter %0d on event %0d reads %0d, expected %0d", n, `GHA_EVT_STASH_SNP + n % 4, value,
            expected[n%4]));
    end

    write_rw(EVC_CTRL, 32'h2);
    repeat (4) @(posedge clk);
    foreach (model_count[e]) model_count[e] = 0;
    model_on = 1'b1;
    run_events(500, 40);
    model_on = 1'b0;
    write_rw(EVC_CTRL, 32'h1);
    check_counters("stash events");
    for (int e = `GHA_EVT_STASH_SNP; e <= `GHA_EVT_STASH_DROP; e++) begin
      check(model_count[e] > 100, $sformatf("event %0d happened %0d times", e, model_count[e]));
    end
    write_rw(EVC_CTRL, 32'h0);
  endtask

  // Exact timing on CYCLE. A write completes in the cycle after its access phase begins, acts from
  // the cycle after that, and a read shows the count of the cycles before its access phase.
  task automatic test_counter_timing();
    logic [31:0] value;
    int clear_at;
    int freeze_at;
    int unfreeze_at;
    int frozen;

    write_rw(evc_sel_offset(0), 32'(`GHA_EVT_CYCLE));
    write_rw(EVC_CTRL, 32'h2);
    clear_at = access_cycle + 1;
    repeat ($urandom_range(6)) @(posedge clk);
    apb_read(evc_lo_offset(0), value);
    check_value(value, access_cycle - clear_at - 1, "CYCLE read after a clear");

    write_rw(EVC_CTRL, 32'h1);
    freeze_at = access_cycle + 1;
    frozen = freeze_at - clear_at;
    repeat ($urandom_range(6)) @(posedge clk);
    apb_read(evc_lo_offset(0), value);
    check_value(value, frozen, "CYCLE read while frozen");

    write_rw(EVC_CTRL, 32'h0);
    unfreeze_at = access_cycle + 1;
    apb_read(evc_lo_offset(0), value);
    check_value(value, frozen + access_cycle - unfreeze_at - 1, "CYCLE read right after an unfreeze");
    repeat ($urandom_range(6)) @(posedge clk);
    apb_read(evc_lo_offset(0), value);
    check_value(value, frozen + access_cycle - unfreeze_at - 1, "CYCLE read after an unfreeze");
  endtask

`ifdef TB_LONG_CARRY
  // Counts CYCLE across the full 24-bit low half, about 17 million cycles.
  task automatic test_long_carry();
    logic [31:0] first;
    logic [31:0] second;
    int first_cycle;
    write_rw(evc_sel_offset(0), 32'(`GHA_EVT_CYCLE));
    write_rw(EVC_CTRL, 32'h2);
    apb_read(evc_lo_offset(0), first);
    first_cycle = access_cycle;
    repeat ((1 << LOW_W) + 1000) @(posedge clk);
    apb_read(evc_lo_offset(0), second);
    check_value(second - first, access_cycle - first_cycle, "CYCLE count across the carry");
    check(second > (1 << LOW_W), "CYCLE count past the low half");
  endtask
`endif

  initial begin
    // read-write register map
    add_rw(INT_ENABLE, 32'h0000_01FF, 32'h0000_0005);
    add_rw(WI_WAY_DISABLE, ones(SF_WAYS), 32'd0);
    add_rw(WI_SNOOP, 32'h0000_0001, 32'd0);
    add_rw(WI_THROTTLE, 32'h0000_0701 | (ones(REQ_W) << 4), 32'h0000_0400);
    add_rw(QOS_AGE, 32'h0000_00FF, 32'h0000_0040);
    add_rw(STASH_CTRL, 32'h0000_0001, 32'h0000_0001);
    add_rw(SF_INJECT, 32'h0000_0003 | (ones(WAY_W) << 4) | (ones(SET_W) << 16), 32'd0);
    add_rw(EVC_CTRL, 32'h0000_0001, 32'd0);
    for (int n = 0; n < 16; n++) add_rw(evc_sel_offset(n), 32'h0000_001F, n);

    events = EVENTS'(1);
    online = N_REQ'($urandom);

    test_reset_and_sweep();
    test_reset_values();
    test_read_write();
    test_unmapped();
    test_debug_port();
    test_error_log();
    test_stash_ctrl();
    test_stash_target_log();
    test_injection();
    test_online();
    test_high_water();
    test_counters();
    test_stash_events();
    test_counter_timing();
`ifdef TB_LONG_CARRY
    test_long_carry();
`endif

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", failures);
    end
    $finish;
  end

endmodule
