// Debug unit registers, 0x800 to 0xFFF of the APB window
`include "gha_defs.vh"

module gha_dbg_regs (
    input wire clk,
    input wire rst_n,

    // register port from the APB slave
    input wire dbg_reg_read,
    input wire dbg_reg_write,
    input wire [8:0] dbg_reg_addr,
    input wire [31:0] dbg_reg_wdata,
    input wire [3:0] dbg_reg_strb,
    output wire [31:0] dbg_reg_rdata,
    output wire dbg_reg_mapped,

    // lanes and events
    output wire [`GHA_DBG_LANES*`GHA_DBG_GROUP_W-1:0] lane_sel,
    output wire [2*`GHA_EVT_W-1:0] evt_sel,

    // comparators
    output wire [`GHA_DBG_CMPS*`GHA_LINE_W-1:0] cmp_line,
    output wire [`GHA_DBG_CMPS*`GHA_LINE_W-1:0] cmp_line_mask,
    output wire [`GHA_DBG_CMPS*`GHA_LANE_OPCODE_W-1:0] cmp_opcode,
    output wire [`GHA_DBG_CMPS*`GHA_LANE_OPCODE_W-1:0] cmp_opcode_mask,
    output wire [`GHA_DBG_CMPS*`GHA_NODE_W-1:0] cmp_node,
    output wire [`GHA_DBG_CMPS*`GHA_NODE_W-1:0] cmp_node_mask,
    output wire [`GHA_DBG_CMPS*2-1:0] cmp_lane,

    // trigger engine
    output wire arm,
    output wire [`GHA_DBG_STATES*`GHA_DBG_BRANCHES*32-1:0] branches,
    output wire [1:0] cnt_mode,
    output wire [2*3-1:0] cnt_input,
    output wire [2*`GHA_DBG_CNT_W-1:0] cnt_compare,
    output wire clear_triggered,
    output wire clear_failed,
    input wire [`GHA_DBG_STATE_W-1:0] trig_state,
    input wire trig_triggered,
    input wire trig_failed,
    input wire [2*`GHA_DBG_CNT_W-1:0] cnt_value,

    // trace buffer
    output wire mode_circular,
    output wire [1:0] trace_lane,
    output wire [`GHA_DBG_LANES-1:0] qual,
    output wire [`GHA_DBG_TRACE_PTR_W-1:0] post_count,
    output wire cmd_start,
    output wire cmd_stop,
    output wire rd_ptr_write,
    output wire [`GHA_DBG_TRACE_PTR_W-1:0] rd_ptr_data,
    output wire rd_advance,
    input wire trace_running,
    input wire trace_done,
    input wire trace_triggered,
    input wire trace_wrapped,
    input wire [`GHA_DBG_TRACE_PTR_W-1:0] trace_wr_ptr,
    input wire [`GHA_DBG_TRACE_PTR_W-1:0] trace_rd_ptr,
    input wire [`GHA_DBG_TRACE_W-1:0] trace_window
);

  localparam LANES = `GHA_DBG_LANES;
  localparam GROUP_W = `GHA_DBG_GROUP_W;
  localparam CMPS = `GHA_DBG_CMPS;
  localparam LINE_W = `GHA_LINE_W;
  localparam LINE_HI_W = LINE_W - 32;
  localparam OPC_W = `GHA_LANE_OPCODE_W;
  localparam NODE_W = `GHA_NODE_W;
  localparam EVT_W = `GHA_EVT_W;
  localparam STATE_W = `GHA_DBG_STATE_W;
  localparam BRANCH_REGS = `GHA_DBG_STATES * `GHA_DBG_BRANCHES;
  localparam CNT_W = `GHA_DBG_CNT_W;
  localparam PTR_W = `GHA_DBG_TRACE_PTR_W;

  // word addresses within the debug half
  localparam [8:0] WORD_INFO = 9'h000;
  localparam [8:0] WORD_LANE_SEL = 9'h004;
  localparam [8:0] WORD_TRIG_CTRL = 9'h008;
  localparam [8:0] WORD_TRIG_STATUS = 9'h009;
  localparam [8:0] WORD_TRIG_EVT = 9'h00A;
  localparam [8:0] WORD_CNT = 9'h010;
  localparam [8:0] WORD_BRANCH = 9'h020;
  localparam [8:0] WORD_CMP = 9'h040;
  localparam [8:0] WORD_TRACE_CTRL = 9'h060;
  localparam [8:0] WORD_TRACE_POST = 9'h061;
  localparam [8:0] WORD_TRACE_CMD = 9'h062;
  localparam [8:0] WORD_TRACE_STATUS = 9'h063;
  localparam [8:0] WORD_TRACE_RD_PTR = 9'h064;
  localparam [8:0] WORD_TRACE_RD_DATA = 9'h068;

  // words of a counter and of a comparator
  localparam [1:0] CNT_WORD_CFG = 2'd0;
  localparam [1:0] CNT_WORD_CMP = 2'd1;
  localparam [2:0] CMP_WORD_ADDR_LO = 3'd0;
  localparam [2:0] CMP_WORD_ADDR_HI = 3'd1;
  localparam [2:0] CMP_WORD_MASK_LO = 3'd2;
  localparam [2:0] CMP_WORD_MASK_HI = 3'd3;
  localparam [2:0] CMP_WORD_CFG = 3'd4;

  // trace depth, lanes, stop latency and states
  localparam [7:0] STOP_LATENCY = `GHA_DBG_STOP_LATENCY;
  localparam [11:0] TRACE_DEPTH = `GHA_DBG_TRACE_DEPTH;
  localparam [3:0] INFO_LANES = `GHA_DBG_LANES;
  localparam [3:0] INFO_STATES = `GHA_DBG_STATES;
  localparam [31:0] INFO_VALUE = {4'd0, INFO_STATES, STOP_LATENCY, INFO_LANES, TRACE_DEPTH};

  // field positions
  localparam TRIG_STATUS_TRIGGERED = 8;
  localparam TRIG_STATUS_FAILED = 9;
  localparam TRIG_EVT1 = 8;
  localparam CNT_CFG_INPUT = 4;
  localparam CMP_CFG_OP_MASK = 4;
  localparam CMP_CFG_REQ = 8;
  localparam CMP_CFG_REQ_MASK = 12;
  localparam CMP_CFG_LANE = 16;
  localparam TRACE_CTRL_LANE = 1;
  localparam TRACE_CTRL_QUAL = 4;
  localparam TRACE_CMD_START = 0;
  localparam TRACE_CMD_STOP = 1;
  localparam TRACE_STATUS_TRIGGERED = 1;
  localparam TRACE_STATUS_DONE = 2;
  localparam TRACE_STATUS_WRAPPED = 3;
  localparam TRACE_STATUS_WR_PTR = 16;

  // branch bits that exist: MASK, INVERT, NEXT, CNT_RST, CNT_EN, TRIGGER, FAIL and EN
  localparam [31:0] BRANCH_BITS = 32'h81FF_FFFF;

  // address decode
  wire [8:0] word = dbg_reg_addr;
  wire in_lane_sel = (word[8:2] == WORD_LANE_SEL[8:2]);
  wire in_cnt = (word[8:3] == WORD_CNT[8:3]) && (word[1:0] != 2'd3);
  wire in_branch = (word[8:5] == WORD_BRANCH[8:5]);
  wire in_cmp = (word[8:5] == WORD_CMP[8:5]) && (word[2:0] <= CMP_WORD_CFG);
  wire in_rd_data = (word[8:2] == WORD_TRACE_RD_DATA[8:2]);
  wire [1:0] lane_index = word[1:0];
  wire cnt_index = word[2];
  wire [1:0] cnt_word = word[1:0];
  wire [4:0] branch_index = word[4:0];
  wire [1:0] cmp_index = word[4:3];
  wire [2:0] cmp_word = word[2:0];
  wire [1:0] rd_word = word[1:0];

  wire [31:0] write_mask = {
    {8{dbg_reg_strb[3]}}, {8{dbg_reg_strb[2]}}, {8{dbg_reg_strb[1]}}, {8{dbg_reg_strb[0]}}
  };
  wire [31:0] write_ones = dbg_reg_wdata & write_mask;

  // settings
  reg [GROUP_W-1:0] lane_sel_reg[0:LANES-1];
  reg arm_reg;
  reg [EVT_W-1:0] evt0_reg;
  reg [EVT_W-1:0] evt1_reg;
  reg cnt_mode_reg[0:1];
  reg [2:0] cnt_input_reg[0:1];
  reg [CNT_W-1:0] cnt_compare_reg[0:1];
  reg [31:0] branch_reg[0:BRANCH_REGS-1];
  reg [LINE_W-1:0] cmp_line_reg[0:CMPS-1];
  reg [LINE_W-1:0] cmp_mask_reg[0:CMPS-1];
  reg [17:0] cmp_cfg_reg[0:CMPS-1];
  reg mode_reg;
  reg [1:0] trace_lane_reg;
  reg [LANES-1:0] qual_reg;
  reg [PTR_W-1:0] post_reg;

  // register images as read
  reg [31:0] lane_sel_image;
  reg [31:0] trig_status_image;
  reg [31:0] trig_evt_image;
  reg [31:0] cnt_cfg_image;
  reg [31:0] cmp_image;
  reg [31:0] trace_ctrl_image;
  reg [31:0] trace_status_image;
  reg [31:0] read_data;
  reg read_mapped;

  always @* begin
    lane_sel_image = 32'd0;
    lane_sel_image[GROUP_W-1:0] = lane_sel_reg[lane_index];

    trig_status_image = 32'd0;
    trig_status_image[STATE_W-1:0] = trig_state;
    trig_status_image[TRIG_STATUS_TRIGGERED] = trig_triggered;
    trig_status_image[TRIG_STATUS_FAILED] = trig_failed;

    trig_evt_image = 32'd0;
    trig_evt_image[EVT_W-1:0] = evt0_reg;
    trig_evt_image[TRIG_EVT1+:EVT_W] = evt1_reg;

    cnt_cfg_image = 32'd0;
    cnt_cfg_image[0] = cnt_mode_reg[cnt_index];
    cnt_cfg_image[CNT_CFG_INPUT+:3] = cnt_input_reg[cnt_index];

    cmp_image = 32'd0;
    case (cmp_word)
      CMP_WORD_ADDR_LO: cmp_image = cmp_line_reg[cmp_index][31:0];
      CMP_WORD_ADDR_HI: cmp_image[LINE_HI_W-1:0] = cmp_line_reg[cmp_index][LINE_W-1:32];
      CMP_WORD_MASK_LO: cmp_image = cmp_mask_reg[cmp_index][31:0];
      CMP_WORD_MASK_HI: cmp_image[LINE_HI_W-1:0] = cmp_mask_reg[cmp_index][LINE_W-1:32];
      default: cmp_image[17:0] = cmp_cfg_reg[cmp_index];
    endcase

    trace_ctrl_image = 32'd0;
    trace_ctrl_image[0] = mode_reg;
    trace_ctrl_image[TRACE_CTRL_LANE+:2] = trace_lane_reg;
    trace_ctrl_image[TRACE_CTRL_QUAL+:LANES] = qual_reg;

    trace_status_image = 32'd0;
    trace_status_image[0] = trace_running;
    trace_status_image[TRACE_STATUS_TRIGGERED] = trace_triggered;
    trace_status_image[TRACE_STATUS_DONE] = trace_done;
    trace_status_image[TRACE_STATUS_WRAPPED] = trace_wrapped;
    trace_status_image[TRACE_STATUS_WR_PTR+:PTR_W] = trace_wr_ptr;
  end

  // read multiplexer
  always @* begin
    read_data   = 32'd0;
    read_mapped = 1'b1;
    if (in_lane_sel) begin
      read_data = lane_sel_image;
    end else if (in_cnt) begin
      case (cnt_word)
        CNT_WORD_CFG: read_data = cnt_cfg_image;
        CNT_WORD_CMP: read_data = cnt_compare_reg[cnt_index];
        default: read_data = cnt_value[cnt_index*CNT_W+:CNT_W];
      endcase
    end else if (in_branch) begin
      read_data = branch_reg[branch_index];
    end else if (in_cmp) begin
      read_data = cmp_image;
    end else if (in_rd_data) begin
      read_data = trace_window[rd_word*32+:32];
    end else begin
      case (word)
        WORD_INFO: read_data = INFO_VALUE;
        WORD_TRIG_CTRL: read_data[0] = arm_reg;
        WORD_TRIG_STATUS: read_data = trig_status_image;
        WORD_TRIG_EVT: read_data = trig_evt_image;
        WORD_TRACE_CTRL: read_data = trace_ctrl_image;
        WORD_TRACE_POST: read_data[PTR_W-1:0] = post_reg;
        WORD_TRACE_CMD: read_data = 32'd0;
        WORD_TRACE_STATUS: read_data = trace_status_image;
        WORD_TRACE_RD_PTR: read_data[PTR_W-1:0] = trace_rd_ptr;
        default: read_mapped = 1'b0;
      endcase
    end
  end

  // The read data is held at 0 outside a read, so nothing but the APB read path ever sees it.
  assign dbg_reg_rdata  = dbg_reg_read ? read_data : 32'd0;
  assign dbg_reg_mapped = read_mapped;

  // writes
  wire write = dbg_reg_write && read_mapped;
  wire write_lane_sel = write && in_lane_sel && dbg_reg_strb[0];
  wire write_trig_ctrl = write && (word == WORD_TRIG_CTRL) && dbg_reg_strb[0];
  wire write_trig_status = write && (word == WORD_TRIG_STATUS);
  wire write_trig_evt = write && (word == WORD_TRIG_EVT);
  wire write_cnt_cfg = write && in_cnt && (cnt_word == CNT_WORD_CFG) && dbg_reg_strb[0];
  wire write_cnt_cmp = write && in_cnt && (cnt_word == CNT_WORD_CMP);
  wire write_branch = write && in_branch;
  wire write_cmp = write && in_cmp;
  wire write_trace_ctrl = write && (word == WORD_TRACE_CTRL) && dbg_reg_strb[0];
  wire write_trace_post = write && (word == WORD_TRACE_POST);
  wire write_trace_cmd = write && (word == WORD_TRACE_CMD);
  wire write_rd_ptr = write && (word == WORD_TRACE_RD_PTR);

  wire [31:0] cmp_next = (cmp_image & ~write_mask) | write_ones;
  wire [PTR_W-1:0] ptr_mask = write_mask[PTR_W-1:0];
  wire [PTR_W-1:0] post_next = (post_reg & ~ptr_mask) | write_ones[PTR_W-1:0];
  wire [PTR_W-1:0] rd_ptr_next = (trace_rd_ptr & ~ptr_mask) | write_ones[PTR_W-1:0];
  wire [31:0] cnt_cmp_next = (cnt_compare_reg[cnt_index] & ~write_mask) | write_ones;
  wire [31:0] branch_next = ((branch_reg[branch_index] & ~write_mask) | write_ones) & BRANCH_BITS;
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < LANES; i = i + 1) begin
        lane_sel_reg[i] <= {GROUP_W{1'b0}};
      end
      arm_reg <= 1'b0;
      evt0_reg <= {EVT_W{1'b0}};
      evt1_reg <= {EVT_W{1'b0}};
      for (i = 0; i < 2; i = i + 1) begin
        cnt_mode_reg[i] <= 1'b0;
        cnt_input_reg[i] <= 3'd0;
        cnt_compare_reg[i] <= {CNT_W{1'b0}};
      end
      for (i = 0; i < BRANCH_REGS; i = i + 1) begin
        branch_reg[i] <= 32'd0;
      end
      for (i = 0; i < CMPS; i = i + 1) begin
        cmp_line_reg[i] <= {LINE_W{1'b0}};
        cmp_mask_reg[i] <= {LINE_W{1'b0}};
        cmp_cfg_reg[i]  <= 18'd0;
      end
      mode_reg <= 1'b0;
      trace_lane_reg <= 2'd0;
      qual_reg <= {LANES{1'b0}};
      post_reg <= {PTR_W{1'b0}};
    end else begin
      if (write_lane_sel) begin
        lane_sel_reg[lane_index] <= dbg_reg_wdata[GROUP_W-1:0];
      end
      if (write_trig_ctrl) begin
        arm_reg <= dbg_reg_wdata[0];
      end
      if (write_trig_evt && dbg_reg_strb[0]) begin
        evt0_reg <= dbg_reg_wdata[EVT_W-1:0];
      end
      if (write_trig_evt && dbg_reg_strb[1]) begin
        evt1_reg <= dbg_reg_wdata[TRIG_EVT1+:EVT_W];
      end
      if (write_cnt_cfg) begin
        cnt_mode_reg[cnt_index]  <= dbg_reg_wdata[0];
        cnt_input_reg[cnt_index] <= dbg_reg_wdata[CNT_CFG_INPUT+:3];
      end
      if (write_cnt_cmp) begin
        cnt_compare_reg[cnt_index] <= cnt_cmp_next;
      end
      if (write_branch) begin
        branch_reg[branch_index] <= branch_next;
      end
      if (write_cmp) begin
        case (cmp_word)
          CMP_WORD_ADDR_LO: cmp_line_reg[cmp_index][31:0] <= cmp_next;
          CMP_WORD_ADDR_HI: cmp_line_reg[cmp_index][LINE_W-1:32] <= cmp_next[LINE_HI_W-1:0];
          CMP_WORD_MASK_LO: cmp_mask_reg[cmp_index][31:0] <= cmp_next;
          CMP_WORD_MASK_HI: cmp_mask_reg[cmp_index][LINE_W-1:32] <= cmp_next[LINE_HI_W-1:0];
          default: cmp_cfg_reg[cmp_index] <= cmp_next[17:0];
        endcase
      end
      if (write_trace_ctrl) begin
        mode_reg <= dbg_reg_wdata[0];
        trace_lane_reg <= dbg_reg_wdata[TRACE_CTRL_LANE+:2];
        qual_reg <= dbg_reg_wdata[TRACE_CTRL_QUAL+:LANES];
      end
      if (write_trace_post) begin
        post_reg <= post_next;
      end
    end
  end

  // commands, straight from the write decode
  assign clear_triggered = write_trig_status && write_ones[TRIG_STATUS_TRIGGERED];
  assign clear_failed = write_trig_status && write_ones[TRIG_STATUS_FAILED];
  assign cmd_start = write_trace_cmd && write_ones[TRACE_CMD_START];
  assign cmd_stop = write_trace_cmd && write_ones[TRACE_CMD_STOP];
  assign rd_ptr_write = write_rd_ptr && |dbg_reg_strb[1:0];
  assign rd_ptr_data = rd_ptr_next;
  assign rd_advance = dbg_reg_read && in_rd_data && (rd_word == 2'd3);

  // outputs
  genvar n;
  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_lane
      assign lane_sel[n*GROUP_W+:GROUP_W] = lane_sel_reg[n];
    end
    for (n = 0; n < 2; n = n + 1) begin : g_cnt
      assign cnt_mode[n] = cnt_mode_reg[n];
      assign cnt_input[n*3+:3] = cnt_input_reg[n];
      assign cnt_compare[n*CNT_W+:CNT_W] = cnt_compare_reg[n];
    end
    for (n = 0; n < BRANCH_REGS; n = n + 1) begin : g_branch
      assign branches[n*32+:32] = branch_reg[n];
    end
    for (n = 0; n < CMPS; n = n + 1) begin : g_cmp
      assign cmp_line[n*LINE_W+:LINE_W] = cmp_line_reg[n];
      assign cmp_line_mask[n*LINE_W+:LINE_W] = cmp_mask_reg[n];
      assign cmp_opcode[n*OPC_W+:OPC_W] = cmp_cfg_reg[n][OPC_W-1:0];
      assign cmp_opcode_mask[n*OPC_W+:OPC_W] = cmp_cfg_reg[n][CMP_CFG_OP_MASK+:OPC_W];
      assign cmp_node[n*NODE_W+:NODE_W] = cmp_cfg_reg[n][CMP_CFG_REQ+:NODE_W];
      assign cmp_node_mask[n*NODE_W+:NODE_W] = cmp_cfg_reg[n][CMP_CFG_REQ_MASK+:NODE_W];
      assign cmp_lane[n*2+:2] = cmp_cfg_reg[n][CMP_CFG_LANE+:2];
    end
  endgenerate

  assign arm = arm_reg;
  assign evt_sel = {evt1_reg, evt0_reg};
  assign mode_circular = mode_reg;
  assign trace_lane = trace_lane_reg;
  assign qual = qual_reg;
  assign post_count = post_reg;

endmodule
