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

  function automatic logic [31:0] sf_inject_value(int set, int way, bit double_bit);
    return (32'(set) << 16) | (32'(way) << 4) | (32'(double_bit) << 1) | 32'h1;
  endfunction
