// APB4 registers, error log and interrupts
//
// The slave answers every access in the second cycle of its access phase. The first cycle
// registers the read multiplexer and PSLVERR, and a write lands at the end of the second cycle.
// Error reports are first reduced to one pick and a count in their own register stage, and the log
// then keeps the first pick, counts every report and raises the interrupt sources. Accesses to the
// debug half of the window are passed on to the debug unit over its register port.
`include "gha_defs.vh"

module gha_regs #(
    parameter N_REQ = 16,
    parameter N_TRK = 128,
    parameter N_RD = 96,
    parameter SF_WAYS = 16,
    parameter SF_SETS = 4096,
    parameter ERR_SOURCES = 7
) (
    input wire clk,
    input wire rst_n,
    input wire sweep_done,
    input wire sweep_last,

    // APB4 slave
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`GHA_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [31:0] s_apb_pwdata,
    input wire [3:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,
    output wire irq,

    // error reports
    input wire [ERR_SOURCES*(1+`GHA_ERRC_W+$clog2(N_REQ)+`GHA_LINE_W)-1:0] err_records,
    input wire ecc_corr_valid,
    input wire ecc_uncorr_valid,
    input wire [$clog2(SF_SETS)-1:0] ecc_set,
    input wire [$clog2(SF_WAYS)-1:0] ecc_way,
    input wire [`GHA_ECC_W-1:0] ecc_syndrome,

    input wire [N_REQ-1:0] online,
    input wire [N_REQ-1:0] exiting,

    // overrides and stash enable
    output wire [SF_WAYS-1:0] way_disable,
    output wire force_bcast,
    output wire throttle_en,
    output wire [$clog2(N_REQ)-1:0] throttle_req,
    output wire [2:0] throttle_limit,
    output wire [7:0] age_limit,
    output wire stash_en,

    // ECC injection
    output wire inj_arm,
    output wire inj_double,
    output wire [$clog2(SF_SETS)-1:0] inj_set,
    output wire [$clog2(SF_WAYS)-1:0] inj_way,
    input wire inj_done,

    // event counters and high-water marks
    output wire [16*`GHA_EVT_W-1:0] evc_sel,
    output wire evc_freeze,
    output wire evc_clear,
    input wire [16*48-1:0] evc_values,
    output wire hwm_clear,
    input wire [$clog2(N_TRK):0] hwm_occupancy,
    input wire [$clog2(N_RD+1)-1:0] hwm_rd_inflight,
    input wire [$clog2(N_TRK):0] hwm_snp_queue,
    input wire [$clog2(N_TRK)+1:0] hwm_egr_queue,

    // debug unit register port and interrupt sources
    output wire dbg_reg_read,
    output wire dbg_reg_write,
    output wire [8:0] dbg_reg_addr,
    output wire [31:0] dbg_reg_wdata,
    output wire [3:0] dbg_reg_strb,
    input wire [31:0] dbg_reg_rdata,
    input wire dbg_reg_mapped,
    input wire dbg_int_trigger,
    input wire dbg_int_fail,
    input wire dbg_int_done
);

  localparam REQ_W = $clog2(N_REQ);
  localparam SET_W = $clog2(SF_SETS);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam TRK_W = $clog2(N_TRK);
  localparam RD_CNT_W = $clog2(N_RD + 1);
  localparam LINE_W = `GHA_LINE_W;
  localparam ERRC_W = `GHA_ERRC_W;
  localparam ECC_W = `GHA_ECC_W;
  localparam EVT_W = `GHA_EVT_W;
  localparam ERR_REC_W = 1 + ERRC_W + REQ_W + LINE_W;
  localparam COUNTERS = 16;
  localparam COUNT_W = 48;
  localparam ERR_CNT_W = $clog2(ERR_SOURCES + 3);
  localparam INT_W = 9;

  // word offsets
  localparam [9:0] WORD_ID = 10'h000;
  localparam [9:0] WORD_VERSION = 10'h001;
  localparam [9:0] WORD_BUILD0 = 10'h002;
  localparam [9:0] WORD_BUILD1 = 10'h003;
  localparam [9:0] WORD_ERR_STATUS = 10'h010;
  localparam [9:0] WORD_ERR_INFO = 10'h011;
  localparam [9:0] WORD_ERR_SET = 10'h012;
  localparam [9:0] WORD_ERR_ADDR_LO = 10'h013;
  localparam [9:0] WORD_ERR_ADDR_HI = 10'h014;
  localparam [9:0] WORD_ERR_COUNT = 10'h015;
  localparam [9:0] WORD_INT_STATUS = 10'h020;
  localparam [9:0] WORD_INT_ENABLE = 10'h021;
  localparam [9:0] WORD_INT_RAW = 10'h022;
  localparam [9:0] WORD_WI_WAY_DISABLE = 10'h030;
  localparam [9:0] WORD_WI_SNOOP = 10'h031;
  localparam [9:0] WORD_WI_THROTTLE = 10'h032;
  localparam [9:0] WORD_QOS_AGE = 10'h033;
  localparam [9:0] WORD_STASH_CTRL = 10'h034;
  localparam [9:0] WORD_SF_INJECT = 10'h040;
  localparam [9:0] WORD_DOM_ONLINE = 10'h050;
  localparam [9:0] WORD_DOM_EXIT = 10'h051;
  localparam [9:0] WORD_HWM_TRK = 10'h060;
  localparam [9:0] WORD_HWM_RD = 10'h061;
  localparam [9:0] WORD_HWM_SNPQ = 10'h062;
  localparam [9:0] WORD_HWM_EGRQ = 10'h063;
  localparam [9:0] WORD_HWM_CTRL = 10'h064;
  localparam [9:0] WORD_EVC_CTRL = 10'h070;

  // counter block at 0x200, four words a counter
  localparam [3:0] EVC_BLOCK = 4'h2;
  localparam [1:0] EVC_WORD_SEL = 2'd0;
  localparam [1:0] EVC_WORD_LO = 2'd1;
  localparam [1:0] EVC_WORD_HI = 2'd2;

  // constant values
  localparam [31:0] ID_VALUE = 32'h4748_4100;
  localparam [31:0] VERSION_VALUE = 32'h0000_0100;
  localparam [4:0] BUILD_N_REQ = N_REQ[4:0];
  localparam [4:0] BUILD_SF_WAYS = SF_WAYS[4:0];
  localparam [12:0] BUILD_SF_SETS = SF_SETS[12:0];
  localparam [7:0] BUILD_N_TRK = N_TRK[7:0];
  localparam [7:0] BUILD_N_RD = N_RD[7:0];
  localparam [31:0] BUILD0_VALUE = {3'd0, BUILD_SF_SETS, 3'd0, BUILD_SF_WAYS, 3'd0, BUILD_N_REQ};
  localparam [31:0] BUILD1_VALUE = {16'd0, BUILD_N_RD, BUILD_N_TRK};

  // field positions
  localparam ERR_STATUS_VALID = 0;
  localparam ERR_STATUS_OVERFLOW = 1;
  localparam ERR_STATUS_COUNT_CLR = 8;
  localparam ERR_INFO_CLASS = 0;
  localparam ERR_INFO_REQ = 4;
  localparam ERR_INFO_SYNDROME = 8;
  localparam ERR_INFO_WAY = 16;
  localparam ADDR_HI_W = LINE_W - 32;
  localparam THROTTLE_EN = 0;
  localparam THROTTLE_REQ = 4;
  localparam THROTTLE_LIMIT = 8;
  localparam STASH_CTRL_EN = 0;
  localparam INJECT_ARM = 0;
  localparam INJECT_DOUBLE = 1;
  localparam INJECT_WAY = 4;
  localparam INJECT_SET = 16;
  localparam EVC_CTRL_FREEZE = 0;
  localparam EVC_CTRL_CLEAR = 1;
  localparam HWM_CTRL_CLEAR = 0;

  // interrupt bits
  localparam INT_SF_UNCORRECTABLE = `GHA_INT_SF_UNCORRECTABLE;
  localparam INT_SF_CORRECTED = `GHA_INT_SF_CORRECTED;
  localparam INT_AXI_ERROR = `GHA_INT_AXI_ERROR;
  localparam INT_PROTOCOL_ERROR = `GHA_INT_PROTOCOL_ERROR;
  localparam INT_TRIGGER = `GHA_INT_TRIGGER;
  localparam INT_CHECKER_FAIL = `GHA_INT_CHECKER_FAIL;
  localparam INT_TRACE_DONE = `GHA_INT_TRACE_DONE;
  localparam INT_INJECT_DONE = `GHA_INT_INJECT_DONE;
  localparam INT_ERR_OVERFLOW = `GHA_INT_ERR_OVERFLOW;

  // reset values
  localparam [INT_W-1:0] INT_ENABLE_RESET = 9'h005;
  localparam [2:0] THROTTLE_LIMIT_RESET = 3'd4;
  localparam [7:0] AGE_LIMIT_RESET = 8'd64;
  localparam STASH_EN_RESET = 1'b1;

  // PPROT and the byte offset carry nothing the block uses
  wire unused_apb = ^{s_apb_pprot, s_apb_paddr[1:0]};

  // Address decode. PADDR is held from the setup phase to the end of the access, so we register
  // the word in the setup phase and keep the late APB inputs off the read multiplexer and the
  // write strobes.
  reg [9:0] word_reg;
  wire setup = s_apb_psel && !s_apb_penable;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_reg <= 10'd0;
    end else if (setup) begin
      word_reg <= s_apb_paddr[11:2];
    end
  end

  wire [9:0] word = word_reg;
  wire in_debug = word[9];
  wire in_evc = (word[9:6] == EVC_BLOCK);
  wire [3:0] evc_index = word[5:2];
  wire [1:0] evc_word = word[1:0];
  wire access = s_apb_psel && s_apb_penable;

  reg pready_reg;
  reg pslverr_reg;
  reg [31:0] prdata_reg;

  // The reply is registered while PREADY is low, so the read multiplexer gets a whole cycle. The
  // wait also covers reset and the sweep. We load the reply in the sweep's last cycle already, so
  // that an access held by the sweep completes in the first cycle after it.
  wire reply = access && !pready_reg && (sweep_done || sweep_last);
  wire write = access && pready_reg && s_apb_pwrite;
  wire [31:0] write_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  wire [31:0] write_ones = s_apb_pwdata & write_mask;

  wire write_err_status = write && (word == WORD_ERR_STATUS);
  wire write_int_status = write && (word == WORD_INT_STATUS);
  wire write_int_enable = write && (word == WORD_INT_ENABLE);
  wire write_way_disable = write && (word == WORD_WI_WAY_DISABLE);
  wire write_snoop = write && (word == WORD_WI_SNOOP);
  wire write_throttle = write && (word == WORD_WI_THROTTLE);
  wire write_qos_age = write && (word == WORD_QOS_AGE);
  wire write_stash_ctrl = write && (word == WORD_STASH_CTRL);
  wire write_inject = write && (word == WORD_SF_INJECT);
  wire write_hwm_ctrl = write && (word == WORD_HWM_CTRL);
  wire write_evc_ctrl = write && (word == WORD_EVC_CTRL);
  wire write_evc_sel = write && in_evc && (evc_word == EVC_WORD_SEL);

  // error log state
  reg log_valid_reg;
  reg log_overflow_reg;
  reg [ERRC_W-1:0] log_class_reg;
  reg [REQ_W-1:0] log_src_reg;
  reg [ECC_W-1:0] log_syndrome_reg;
  reg [WAY_W-1:0] log_way_reg;
  reg [SET_W-1:0] log_set_reg;
  reg [LINE_W-1:0] log_line_reg;
  reg [31:0] err_count_reg;
  reg [INT_W-1:0] int_raw_reg;
  reg [INT_W-1:0] int_enable_reg;
  reg irq_reg;

  // override and control state
  reg [SF_WAYS-1:0] way_disable_reg;
  reg force_bcast_reg;
  reg throttle_en_reg;
  reg [REQ_W-1:0] throttle_req_reg;
  reg [2:0] throttle_limit_reg;
  reg [7:0] age_limit_reg;
  reg stash_en_reg;
  reg inj_arm_reg;
  reg inj_double_reg;
  reg [WAY_W-1:0] inj_way_reg;
  reg [SET_W-1:0] inj_set_reg;
  reg evc_freeze_reg;
  reg [COUNTERS*EVT_W-1:0] evc_sel_reg;

  // register images as read
  reg [31:0] err_status_image;
  reg [31:0] err_info_image;
  reg [31:0] err_set_image;
  reg [31:0] err_addr_hi_image;
  reg [31:0] int_image;
  reg [31:0] int_raw_image;
  reg [31:0] int_enable_image;
  reg [31:0] way_disable_image;
  reg [31:0] throttle_image;
  reg [31:0] inject_image;
  reg [31:0] online_image;
  reg [31:0] exiting_image;
  reg [31:0] hwm_trk_image;
  reg [31:0] hwm_rd_image;
  reg [31:0] hwm_snpq_image;
  reg [31:0] hwm_egrq_image;

  always @* begin
    err_status_image = 32'd0;
    err_status_image[ERR_STATUS_VALID] = log_valid_reg;
    err_status_image[ERR_STATUS_OVERFLOW] = log_overflow_reg;

    err_info_image = 32'd0;
    err_info_image[ERR_INFO_CLASS+:ERRC_W] = log_class_reg;
    err_info_image[ERR_INFO_REQ+:REQ_W] = log_src_reg;
    err_info_image[ERR_INFO_SYNDROME+:ECC_W] = log_syndrome_reg;
    err_info_image[ERR_INFO_WAY+:WAY_W] = log_way_reg;

    err_set_image = 32'd0;
    err_set_image[SET_W-1:0] = log_set_reg;

    err_addr_hi_image = 32'd0;
    err_addr_hi_image[ADDR_HI_W-1:0] = log_line_reg[LINE_W-1:32];

    int_image = 32'd0;
    int_image[INT_W-1:0] = int_raw_reg & int_enable_reg;
    int_raw_image = 32'd0;
    int_raw_image[INT_W-1:0] = int_raw_reg;
    int_enable_image = 32'd0;
    int_enable_image[INT_W-1:0] = int_enable_reg;

    way_disable_image = 32'd0;
    way_disable_image[SF_WAYS-1:0] = way_disable_reg;

    throttle_image = 32'd0;
    throttle_image[THROTTLE_EN] = throttle_en_reg;
    throttle_image[THROTTLE_REQ+:REQ_W] = throttle_req_reg;
    throttle_image[THROTTLE_LIMIT+:3] = throttle_limit_reg;

    inject_image = 32'd0;
    inject_image[INJECT_ARM] = inj_arm_reg;
    inject_image[INJECT_DOUBLE] = inj_double_reg;
    inject_image[INJECT_WAY+:WAY_W] = inj_way_reg;
    inject_image[INJECT_SET+:SET_W] = inj_set_reg;

    online_image = 32'd0;
    online_image[N_REQ-1:0] = online;
    exiting_image = 32'd0;
    exiting_image[N_REQ-1:0] = exiting;

    hwm_trk_image = 32'd0;
    hwm_trk_image[TRK_W:0] = hwm_occupancy;
    hwm_rd_image = 32'd0;
    hwm_rd_image[RD_CNT_W-1:0] = hwm_rd_inflight;
    hwm_snpq_image = 32'd0;
    hwm_snpq_image[TRK_W:0] = hwm_snp_queue;
    hwm_egrq_image = 32'd0;
    hwm_egrq_image[TRK_W+1:0] = hwm_egr_queue;
  end

  // read multiplexer
  wire [COUNT_W-1:0] counter_value[0:COUNTERS-1];
  wire [EVT_W-1:0] counter_select[0:COUNTERS-1];
  wire [COUNT_W-1:0] evc_value = counter_value[evc_index];
  wire [EVT_W-1:0] evc_select = counter_select[evc_index];
  reg [31:0] read_data;
  reg read_mapped;

  always @* begin
    read_data   = 32'd0;
    read_mapped = 1'b1;
    if (in_debug) begin
      read_data   = dbg_reg_rdata;
      read_mapped = dbg_reg_mapped;
    end else if (in_evc) begin
      case (evc_word)
        EVC_WORD_SEL: read_data[EVT_W-1:0] = evc_select;
        EVC_WORD_LO: read_data = evc_value[31:0];
        EVC_WORD_HI: read_data[COUNT_W-33:0] = evc_value[COUNT_W-1:32];
        default: read_mapped = 1'b0;
      endcase
    end else begin
      case (word)
        WORD_ID: read_data = ID_VALUE;
        WORD_VERSION: read_data = VERSION_VALUE;
        WORD_BUILD0: read_data = BUILD0_VALUE;
        WORD_BUILD1: read_data = BUILD1_VALUE;
        WORD_ERR_STATUS: read_data = err_status_image;
        WORD_ERR_INFO: read_data = err_info_image;
        WORD_ERR_SET: read_data = err_set_image;
        WORD_ERR_ADDR_LO: read_data = log_line_reg[31:0];
        WORD_ERR_ADDR_HI: read_data = err_addr_hi_image;
        WORD_ERR_COUNT: read_data = err_count_reg;
        WORD_INT_STATUS: read_data = int_image;
        WORD_INT_ENABLE: read_data = int_enable_image;
        WORD_INT_RAW: read_data = int_raw_image;
        WORD_WI_WAY_DISABLE: read_data = way_disable_image;
        WORD_WI_SNOOP: read_data[0] = force_bcast_reg;
        WORD_WI_THROTTLE: read_data = throttle_image;
        WORD_QOS_AGE: read_data[7:0] = age_limit_reg;
        WORD_STASH_CTRL: read_data[STASH_CTRL_EN] = stash_en_reg;
        WORD_SF_INJECT: read_data = inject_image;
        WORD_DOM_ONLINE: read_data = online_image;
        WORD_DOM_EXIT: read_data = exiting_image;
        WORD_HWM_TRK: read_data = hwm_trk_image;
        WORD_HWM_RD: read_data = hwm_rd_image;
        WORD_HWM_SNPQ: read_data = hwm_snpq_image;
        WORD_HWM_EGRQ: read_data = hwm_egrq_image;
        WORD_HWM_CTRL: read_data = 32'd0;
        WORD_EVC_CTRL: read_data[EVC_CTRL_FREEZE] = evc_freeze_reg;
        default: read_mapped = 1'b0;
      endcase
    end
  end

  // APB reply
  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
      prdata_reg  <= 32'd0;
    end else begin
      pready_reg <= reply;
      if (reply) begin
        pslverr_reg <= !read_mapped;
        prdata_reg  <= (s_apb_pwrite || !read_mapped) ? 32'd0 : read_data;
      end else begin
        pslverr_reg <= 1'b0;
      end
    end
  end

  assign s_apb_pready  = pready_reg;
  assign s_apb_pslverr = pslverr_reg;
  assign s_apb_prdata  = prdata_reg;

  // pick of the reports
  reg pick_valid;
  reg [ERRC_W-1:0] pick_class;
  reg [REQ_W-1:0] pick_src;
  reg [LINE_W-1:0] pick_line;
  reg [SET_W-1:0] pick_set;
  reg [WAY_W-1:0] pick_way;
  reg [ECC_W-1:0] pick_syndrome;
  reg [ERR_CNT_W-1:0] pick_count;
  reg [3:0] pick_sources;
  reg [ERR_REC_W-1:0] record;
  integer i;

  always @* begin
    pick_valid = 1'b0;
    pick_class = {ERRC_W{1'b0}};
    pick_src = {REQ_W{1'b0}};
    pick_line = {LINE_W{1'b0}};
    pick_set = {SET_W{1'b0}};
    pick_way = {WAY_W{1'b0}};
    pick_syndrome = {ECC_W{1'b0}};
    pick_count = {ERR_CNT_W{1'b0}};
    pick_sources = 4'd0;
    record = {ERR_REC_W{1'b0}};

    // record 0 has priority, so walk down to it
    for (i = ERR_SOURCES - 1; i >= 0; i = i - 1) begin
      record = err_records[i*ERR_REC_W+:ERR_REC_W];
      if (record[ERR_REC_W-1]) begin
        pick_valid = 1'b1;
        pick_class = record[LINE_W+REQ_W+:ERRC_W];
        pick_src   = record[LINE_W+:REQ_W];
        pick_line  = record[LINE_W-1:0];
        pick_count = pick_count + 1'b1;
        if (record[LINE_W+REQ_W+:ERRC_W] == `GHA_ERRC_SF_UNCORRECTABLE) begin
          pick_sources[INT_SF_UNCORRECTABLE] = 1'b1;
        end
        if (record[LINE_W+REQ_W+:ERRC_W] == `GHA_ERRC_SF_CORRECTED) begin
          pick_sources[INT_SF_CORRECTED] = 1'b1;
        end
        if ((record[LINE_W+REQ_W+:ERRC_W] == `GHA_ERRC_AXI_READ) ||
            (record[LINE_W+REQ_W+:ERRC_W] == `GHA_ERRC_AXI_WRITE)) begin
          pick_sources[INT_AXI_ERROR] = 1'b1;
        end
        if ((record[LINE_W+REQ_W+:ERRC_W] >= `GHA_ERRC_REQ_OFFLINE) &&
            (record[LINE_W+REQ_W+:ERRC_W] <= `GHA_ERRC_STASH_TARGET)) begin
          pick_sources[INT_PROTOCOL_ERROR] = 1'b1;
        end
      end
    end

    // The filter reports win over the records because only they carry set, way and syndrome.
    if (ecc_corr_valid || ecc_uncorr_valid) begin
      pick_valid = 1'b1;
      pick_class = ecc_uncorr_valid ? `GHA_ERRC_SF_UNCORRECTABLE : `GHA_ERRC_SF_CORRECTED;
      pick_src = {REQ_W{1'b0}};
      pick_line = {LINE_W{1'b0}};
      pick_set = ecc_set;
      pick_way = ecc_way;
      pick_syndrome = ecc_syndrome;
    end
    pick_count = pick_count + {{(ERR_CNT_W - 1) {1'b0}}, ecc_corr_valid} +
        {{(ERR_CNT_W - 1) {1'b0}}, ecc_uncorr_valid};
    pick_sources[INT_SF_UNCORRECTABLE] = pick_sources[INT_SF_UNCORRECTABLE] || ecc_uncorr_valid;
    pick_sources[INT_SF_CORRECTED] = pick_sources[INT_SF_CORRECTED] || ecc_corr_valid;
  end

  reg pick_valid_reg;
  reg [ERRC_W-1:0] pick_class_reg;
  reg [REQ_W-1:0] pick_src_reg;
  reg [LINE_W-1:0] pick_line_reg;
  reg [SET_W-1:0] pick_set_reg;
  reg [WAY_W-1:0] pick_way_reg;
  reg [ECC_W-1:0] pick_syndrome_reg;
  reg [ERR_CNT_W-1:0] pick_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg   <= 1'b0;
      pick_count_reg   <= {ERR_CNT_W{1'b0}};
    end else begin
      pick_valid_reg   <= pick_valid;
      pick_count_reg   <= pick_count;
    end
  end

  always @(posedge clk) begin
    pick_class_reg <= pick_class;
    pick_src_reg <= pick_src;
    pick_line_reg <= pick_line;
    pick_set_reg <= pick_set;
    pick_way_reg <= pick_way;
    pick_syndrome_reg <= pick_syndrome;
  end

  // error log
  wire clear_valid = write_err_status && write_ones[ERR_STATUS_VALID];
  wire clear_overflow = write_err_status && write_ones[ERR_STATUS_OVERFLOW];
  wire clear_count = write_err_status && write_ones[ERR_STATUS_COUNT_CLR];
  wire log_open = !log_valid_reg || clear_valid;
  wire capture = pick_valid_reg && log_open;
  wire missed = (pick_count_reg > {{(ERR_CNT_W - 1) {1'b0}}, capture});
  wire [32:0] count_sum = {1'b0, err_count_reg} + {{(33 - ERR_CNT_W) {1'b0}}, pick_count_reg};
  wire [31:0] count_saturated = count_sum[32] ? 32'hFFFF_FFFF : count_sum[31:0];
  wire [31:0] count_restart = {{(32 - ERR_CNT_W) {1'b0}}, pick_count_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      log_valid_reg <= 1'b0;
      log_overflow_reg <= 1'b0;
      log_class_reg <= {ERRC_W{1'b0}};
      log_src_reg <= {REQ_W{1'b0}};
      log_syndrome_reg <= {ECC_W{1'b0}};
      log_way_reg <= {WAY_W{1'b0}};
      log_set_reg <= {SET_W{1'b0}};
      log_line_reg <= {LINE_W{1'b0}};
      err_count_reg <= 32'd0;
    end else begin
      if (capture) begin
        log_valid_reg <= 1'b1;
        log_class_reg <= pick_class_reg;
        log_src_reg <= pick_src_reg;
        log_syndrome_reg <= pick_syndrome_reg;
        log_way_reg <= pick_way_reg;
        log_set_reg <= pick_set_reg;
        log_line_reg <= pick_line_reg;
      end else if (clear_valid) begin
        log_valid_reg <= 1'b0;
        log_class_reg <= {ERRC_W{1'b0}};
        log_src_reg <= {REQ_W{1'b0}};
        log_syndrome_reg <= {ECC_W{1'b0}};
        log_way_reg <= {WAY_W{1'b0}};
        log_set_reg <= {SET_W{1'b0}};
        log_line_reg <= {LINE_W{1'b0}};
      end

      if (missed) begin
        log_overflow_reg <= 1'b1;
      end else if (clear_overflow) begin
        log_overflow_reg <= 1'b0;
      end

      err_count_reg <= clear_count ? count_restart : count_saturated;
    end
  end

  // Interrupts. The error bits are set from the pick rather than from its register, a cycle
  // ahead of the log capture, because the data buffer reports its errors a cycle after the
  // other units and irq must still rise within 4 cycles of the event.
  reg [INT_W-1:0] int_set;

  always @* begin
    int_set = {INT_W{1'b0}};
    int_set[3:0] = pick_sources;
    int_set[INT_TRIGGER] = dbg_int_trigger;
    int_set[INT_CHECKER_FAIL] = dbg_int_fail;
    int_set[INT_TRACE_DONE] = dbg_int_done;
    int_set[INT_INJECT_DONE] = inj_done;
    int_set[INT_ERR_OVERFLOW] = missed;
  end

  wire [INT_W-1:0] int_clear = write_int_status ? write_ones[INT_W-1:0] : {INT_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      int_raw_reg <= {INT_W{1'b0}};
      int_enable_reg <= INT_ENABLE_RESET;
      irq_reg <= 1'b0;
    end else begin
      int_raw_reg <= (int_raw_reg & ~int_clear) | int_set;
      if (write_int_enable) begin
        int_enable_reg <= (int_enable_reg & ~write_mask[INT_W-1:0]) | write_ones[INT_W-1:0];
      end
      irq_reg <= |(int_raw_reg & int_enable_reg);
    end
  end

  assign irq = irq_reg;

  // overrides, injection and counter control
  wire [31:0] way_disable_next = (way_disable_image & ~write_mask) | write_ones;
  wire [31:0] throttle_next = (throttle_image & ~write_mask) | write_ones;
  wire [31:0] inject_next = (inject_image & ~write_mask) | write_ones;
  wire unused_next = ^{way_disable_next[31:SF_WAYS], throttle_next, inject_next};

  always @(posedge clk) begin
    if (!rst_n) begin
      way_disable_reg <= {SF_WAYS{1'b0}};
      force_bcast_reg <= 1'b0;
      throttle_en_reg <= 1'b0;
      throttle_req_reg <= {REQ_W{1'b0}};
      throttle_limit_reg <= THROTTLE_LIMIT_RESET;
      age_limit_reg <= AGE_LIMIT_RESET;
      stash_en_reg <= STASH_EN_RESET;
      inj_arm_reg <= 1'b0;
      inj_double_reg <= 1'b0;
      inj_way_reg <= {WAY_W{1'b0}};
      inj_set_reg <= {SET_W{1'b0}};
      evc_freeze_reg <= 1'b0;
    end else begin
      if (write_way_disable) begin
        way_disable_reg <= way_disable_next[SF_WAYS-1:0];
      end
      if (write_snoop && s_apb_pstrb[0]) begin
        force_bcast_reg <= s_apb_pwdata[0];
      end
      if (write_throttle) begin
        throttle_en_reg <= throttle_next[THROTTLE_EN];
        throttle_req_reg <= throttle_next[THROTTLE_REQ+:REQ_W];
        throttle_limit_reg <= throttle_next[THROTTLE_LIMIT+:3];
      end
      if (write_qos_age && s_apb_pstrb[0]) begin
        age_limit_reg <= s_apb_pwdata[7:0];
      end
      if (write_stash_ctrl && s_apb_pstrb[0]) begin
        stash_en_reg <= s_apb_pwdata[STASH_CTRL_EN];
      end

      // a write of ARM beats the done pulse of the previous injection
      if (write_inject && s_apb_pstrb[0]) begin
        inj_arm_reg <= s_apb_pwdata[INJECT_ARM];
      end else if (inj_done) begin
        inj_arm_reg <= 1'b0;
      end
      if (write_inject) begin
        inj_double_reg <= inject_next[INJECT_DOUBLE];
        inj_way_reg <= inject_next[INJECT_WAY+:WAY_W];
        inj_set_reg <= inject_next[INJECT_SET+:SET_W];
      end

      if (write_evc_ctrl && s_apb_pstrb[0]) begin
        evc_freeze_reg <= s_apb_pwdata[EVC_CTRL_FREEZE];
      end
    end
  end

  // counter selects, counter n selects event n after reset
  genvar n;
  generate
    for (n = 0; n < COUNTERS; n = n + 1) begin : g_select
      localparam [EVT_W-1:0] SELECT_RESET = n;

      always @(posedge clk) begin
        if (!rst_n) begin
          evc_sel_reg[n*EVT_W+:EVT_W] <= SELECT_RESET;
        end else if (write_evc_sel && (evc_index == n) && s_apb_pstrb[0]) begin
          evc_sel_reg[n*EVT_W+:EVT_W] <= s_apb_pwdata[EVT_W-1:0];
        end
      end

      assign counter_value[n]  = evc_values[n*COUNT_W+:COUNT_W];
      assign counter_select[n] = evc_sel_reg[n*EVT_W+:EVT_W];
    end
  endgenerate

  // outputs
  assign way_disable = way_disable_reg;
  assign force_bcast = force_bcast_reg;
  assign throttle_en = throttle_en_reg;
  assign throttle_req = throttle_req_reg;
  assign throttle_limit = throttle_limit_reg;
  assign age_limit = age_limit_reg;
  assign stash_en = stash_en_reg;
  assign inj_arm = inj_arm_reg;
  assign inj_double = inj_double_reg;
  assign inj_set = inj_set_reg;
  assign inj_way = inj_way_reg;
  assign evc_sel = evc_sel_reg;
  assign evc_freeze = evc_freeze_reg;

  // The clear pulses leave straight from the write decode so that the marks and counters are zero
  // in the cycle after the access completes.
  assign evc_clear = write_evc_ctrl && write_ones[EVC_CTRL_CLEAR];
  assign hwm_clear = write_hwm_ctrl && write_ones[HWM_CTRL_CLEAR];

  // debug port, the read in the reply cycle and the write with the others
  assign dbg_reg_read = reply && in_debug && !s_apb_pwrite;
  assign dbg_reg_write = write && in_debug;
  assign dbg_reg_addr = word[8:0];
  assign dbg_reg_wdata = s_apb_pwdata;
  assign dbg_reg_strb = s_apb_pstrb;

endmodule
