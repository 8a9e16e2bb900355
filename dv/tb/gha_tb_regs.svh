// Register offsets and fields used by the tests

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_BUILD0 = 12'h008;
  localparam logic [11:0] REG_BUILD1 = 12'h00C;
  localparam logic [11:0] REG_ERR_STATUS = 12'h040;
  localparam logic [11:0] REG_ERR_INFO = 12'h044;
  localparam logic [11:0] REG_ERR_SET = 12'h048;
  localparam logic [11:0] REG_ERR_ADDR_LO = 12'h04C;
  localparam logic [11:0] REG_ERR_ADDR_HI = 12'h050;
  localparam logic [11:0] REG_ERR_COUNT = 12'h054;
  localparam logic [11:0] REG_INT_STATUS = 12'h080;
  localparam logic [11:0] REG_INT_ENABLE = 12'h084;
  localparam logic [11:0] REG_INT_RAW = 12'h088;
  localparam logic [11:0] REG_WI_WAY_DISABLE = 12'h0C0;
  localparam logic [11:0] REG_WI_SNOOP = 12'h0C4;
  localparam logic [11:0] REG_WI_THROTTLE = 12'h0C8;
  localparam logic [11:0] REG_QOS_AGE = 12'h0CC;
  localparam logic [11:0] REG_STASH_CTRL = 12'h0D0;
  localparam logic [11:0] REG_SF_INJECT = 12'h100;
  localparam logic [11:0] REG_DOM_ONLINE = 12'h140;
  localparam logic [11:0] REG_DOM_EXIT = 12'h144;
  localparam logic [11:0] REG_HWM_TRK = 12'h180;
  localparam logic [11:0] REG_HWM_RD = 12'h184;
  localparam logic [11:0] REG_HWM_SNPQ = 12'h188;
  localparam logic [11:0] REG_HWM_EGRQ = 12'h18C;
  localparam logic [11:0] REG_EVC_CTRL = 12'h1C0;

  function automatic logic [11:0] reg_evc_sel(int counter);
    return 12'h200 + 12'(16 * counter);
  endfunction

  function automatic logic [11:0] reg_evc_lo(int counter);
    return 12'h204 + 12'(16 * counter);
  endfunction

  function automatic logic [11:0] reg_evc_hi(int counter);
    return 12'h208 + 12'(16 * counter);
  endfunction

  localparam logic [31:0] ID_VALUE = 32'h4748_4100;
  localparam logic [31:0] VERSION_VALUE = 32'h0000_0100;

  // interrupt bits
  localparam int INT_SF_UNCORRECTABLE = 0;
  localparam int INT_SF_CORRECTED = 1;
  localparam int INT_AXI_ERROR = 2;
  localparam int INT_PROTOCOL_ERROR = 3;
  localparam int INT_INJECT_DONE = 7;

  // error classes
  localparam logic [3:0] ERRC_SF_CORRECTED = 4'h1;
  localparam logic [3:0] ERRC_SF_UNCORRECTABLE = 4'h2;
  localparam logic [3:0] ERRC_AXI_READ = 4'h3;
  localparam logic [3:0] ERRC_AXI_WRITE = 4'h4;
  localparam logic [3:0] ERRC_ILLEGAL_OPCODE = 4'h7;
  localparam logic [3:0] ERRC_READ_FROM_OWNER = 4'h8;
  localparam logic [3:0] ERRC_UNEXPECTED_RSP = 4'h9;
  localparam logic [3:0] ERRC_UNEXPECTED_DAT = 4'hA;
  localparam logic [3:0] ERRC_STASH_TARGET = 4'hC;

  function automatic logic [31:0] sf_inject_value(int set, int way, bit double_bit);
    return (32'(set) << 16) | (32'(way) << 4) | (32'(double_bit) << 1) | 32'h1;
  endfunction

`include "gha_secded.vh"

  // SF_INJECT inverts data bit 0 of the way, and bit 1 as well for a double-bit error
  function automatic logic [6:0] sf_inject_syndrome(bit double_bit);
    return gha_secded_column(0) ^ (double_bit ? gha_secded_column(1) : 7'h0);
  endfunction

  // timing rules of the register side
  // an error event comes one cycle after the flit, S4 or S5 that found it
  localparam int ERR_EVENT_DELAY = 1;
  // a counter adds an event in the cycle after it, and CLEAR and FREEZE act on what it adds from c + 1
  localparam int EVC_ADD_DELAY = 1;
  // withheld credits come back starting within this many cycles of a raised throttle limit
  localparam int THROTTLE_RETURN_BOUND = 4;
  // from the B of a closing transaction to the next request's first message of its line
  localparam int MEM_FOLLOW_BOUND = 16;

  localparam logic [11:0] REG_HWM_CTRL = 12'h190;

  localparam int INT_ERR_OVERFLOW = 8;
  localparam logic [31:0] INT_ALL_MASK = 32'h0000_01FF;
  localparam logic [31:0] INT_ENABLE_RESET = 32'h0000_0005;
  localparam logic [31:0] WI_THROTTLE_RESET = 32'h0000_0400;
  localparam logic [31:0] QOS_AGE_RESET = 32'h0000_0040;
  localparam logic [31:0] STASH_CTRL_RESET = 32'h0000_0001;

  localparam logic [3:0] ERRC_REQ_OFFLINE = 4'h5;
  localparam logic [3:0] ERRC_REQ_CREDIT = 4'h6;

  // event numbers of EVC_SEL
  localparam int EVT_CYCLE = 0;
  localparam int EVT_REQ_ACCEPT = 1;
  localparam int EVT_OP_ISSUE = 2;
  localparam int EVT_SF_HIT = 3;
  localparam int EVT_SF_MISS = 4;
  localparam int EVT_SF_VICTIM = 5;
  localparam int EVT_RECALL = 6;
  localparam int EVT_CHAIN_APPEND = 7;
  localparam int EVT_HANDOFF = 8;
  localparam int EVT_SNP_SENT = 9;
  localparam int EVT_SNP_RESP = 10;
  localparam int EVT_FWD = 11;
  localparam int EVT_AXI_AR = 12;
  localparam int EVT_AXI_R_BEAT = 13;
  localparam int EVT_AXI_AW = 14;
  localparam int EVT_AXI_B = 15;
  localparam int EVT_RSP_SENT = 16;
  localparam int EVT_DAT_SENT = 17;
  localparam int EVT_COMP_STALE = 18;
  localparam int EVT_ECC_CORRECTED = 19;
  localparam int EVT_ECC_UNCORRECTABLE = 20;
  localparam int EVT_ERROR = 21;
  localparam int EVT_BANK_BLOCK = 22;
  localparam int EVT_TRK_FULL = 23;
  localparam int EVT_ATOMIC_EXEC = 24;
  localparam int EVT_LINE_PASS = 25;
  localparam int EVT_STASH_SNP = 26;
  localparam int EVT_STASH_PULL = 27;
  localparam int EVT_STASH_DECLINE = 28;
  localparam int EVT_STASH_DROP = 29;

  // Build-sized fields, from the build table: 16 or 8 ways, N_REQ 16 or 4.
  function automatic int reg_way_bits();
    return (cfg.n_req > 4) ? 4 : 3;
  endfunction

  function automatic int reg_ways();
    return 1 << reg_way_bits();
  endfunction

  function automatic int reg_req_bits();
    return $clog2(cfg.n_req);
  endfunction

  // Offsets below the debug half that the register summary lists
  function automatic bit reg_mapped(logic [11:0] addr);
    if (addr <= 12'h00C || (addr >= 12'h040 && addr <= 12'h054) || (addr >= 12'h080 && addr <= 12'h088)) return 1;
    if ((addr >= 12'h0C0 && addr <= 12'h0D0) || addr == 12'h100 || addr == 12'h140 || addr == 12'h144) return 1;
    if ((addr >= 12'h180 && addr <= 12'h190) || addr == 12'h1C0) return 1;
    if (addr >= 12'h200 && addr < 12'h300 && addr[3:0] != 4'hC) return 1;
    return 0;
  endfunction

  // Read-write bits, W1C and WO bits excluded
  function automatic logic [31:0] reg_rw_mask(logic [11:0] addr);
    if (addr == REG_INT_ENABLE) return INT_ALL_MASK;
    if (addr == REG_WI_WAY_DISABLE) return 32'((1 << reg_ways()) - 1);
    if (addr == REG_WI_SNOOP) return 32'h1;
    if (addr == REG_WI_THROTTLE) return 32'h701 | (32'((1 << reg_req_bits()) - 1) << 4);
    if (addr == REG_QOS_AGE) return 32'hFF;
    if (addr == REG_STASH_CTRL) return 32'h1;
    if (addr == REG_SF_INJECT) return 32'h3 | (32'((1 << reg_way_bits()) - 1) << 4) | (32'((1 << cfg.set_w) - 1) << 16);
    if (addr == REG_EVC_CTRL) return 32'h1;
    if (addr >= 12'h200 && addr < 12'h300 && addr[3:0] == 4'h0) return 32'h1F;
    return 32'h0;
  endfunction

  // Reset value of a register below the debug half
  function automatic logic [31:0] reg_reset_value(logic [11:0] addr);
    bit large_build;
    large_build = cfg.n_req > 4;
    case (addr)
      REG_ID: return ID_VALUE;
      REG_VERSION: return VERSION_VALUE;
      REG_BUILD0: return large_build ? 32'h1000_1010 : 32'h0400_0804;
      REG_BUILD1: return large_build ? 32'h0000_6080 : 32'h0000_1820;
      REG_INT_ENABLE: return INT_ENABLE_RESET;
      REG_WI_THROTTLE: return WI_THROTTLE_RESET;
      REG_QOS_AGE: return QOS_AGE_RESET;
      REG_STASH_CTRL: return STASH_CTRL_RESET;
      default: begin
        if (addr >= 12'h200 && addr < 12'h300 && addr[3:0] == 4'h0) return 32'(addr[7:4]);
        return 32'h0;
      end
    endcase
  endfunction

  function automatic logic [31:0] strobe_merge(logic [31:0] old_value, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] bytes;
    bytes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    return (old_value & ~bytes) | (data & bytes);
  endfunction
