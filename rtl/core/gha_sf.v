// Galago-HA snoop filter pipeline
`include "gha_defs.vh"
`include "gha_sf.vh"

// Every snoop filter access is an op that issues at S1, reads its whole set at
// S2, gets the row with its syndromes and corrections at S3, is matched and
// given a victim at S4, presents its record to the decision at S5 and writes
// the row back at S6. The pipeline never stalls, and an op that the tracker chains at
// S3 turns into a bubble. After reset a sweep writes every row empty, one row a
// cycle in all four banks, before the first op may issue.
module gha_sf #(
    parameter N_REQ   = 16,
    parameter N_TRK   = 128,
    parameter SF_WAYS = 16,
    parameter SF_SETS = 4096
) (
    input wire clk,
    input wire rst_n,

    output wire sweep_done,
    output wire sweep_last,

    // new requests from ingress
    input  wire                       new_valid,
    input  wire [  `GHA_REQ_OP_W-1:0] new_opcode,
    input  wire [  $clog2(N_REQ)-1:0] new_src,
    input  wire [     `GHA_TXN_W-1:0] new_txn_id,
    input  wire [     `GHA_QOS_W-1:0] new_qos,
    input  wire [    `GHA_LINE_W-1:0] new_line,
    input  wire [$clog2(SF_SETS)-1:0] new_set,
    input  wire [    `GHA_ATOP_W-1:0] new_atomic_op,
    input  wire [  `GHA_ATSIZE_W-1:0] new_atomic_size,
    input  wire [  `GHA_OFFSET_W-1:0] new_atomic_offset,
    input  wire                       new_malformed,
    input  wire                       new_stash,
    input  wire [    `GHA_NODE_W-1:0] new_stash_tgt,
    output wire                       new_grant,

    // handoff and finalize
    input  wire                       hf_valid,
    input  wire [ `GHA_OP_TYPE_W-1:0] hf_type,
    input  wire [  $clog2(N_TRK)-1:0] hf_trk,
    input  wire [  $clog2(N_TRK)-1:0] hf_trk2,
    input  wire [    `GHA_LINE_W-1:0] hf_line,
    input  wire [$clog2(SF_SETS)-1:0] hf_set,
    input  wire                       hf_now,
    input  wire                       hf_queue_valid,
    input  wire [$clog2(SF_SETS)-1:0] hf_queue_set,
    output wire                       hf_grant,

    // wake
    input  wire                       wake_valid,
    input  wire [  $clog2(N_TRK)-1:0] wake_trk,
    input  wire [    `GHA_LINE_W-1:0] wake_line,
    input  wire [$clog2(SF_SETS)-1:0] wake_set,
    output wire                       wake_grant,

    // back-invalidation
    input  wire                       bi_valid,
    input  wire [ `GHA_OP_TYPE_W-1:0] bi_type,
    input  wire [  $clog2(N_TRK)-1:0] bi_trk,
    input  wire [  $clog2(N_TRK)-1:0] bi_trk2,
    input  wire [    `GHA_LINE_W-1:0] bi_line,
    input  wire [$clog2(SF_SETS)-1:0] bi_set,
    output wire                       bi_grant,

    // exit walk
    input  wire                       walk_valid,
    input  wire [$clog2(SF_SETS)-1:0] walk_set,
    input  wire [  $clog2(N_REQ)-1:0] walk_req,
    input  wire [$clog2(SF_WAYS)-1:0] walk_cursor,
    output wire                       walk_grant,

    // issue masks for ingress
    output wire [                      `GHA_SF_BANKS-1:0] issue_bank_ok,
    output wire [                `GHA_SF_LOCK_STAGES-1:0] pipe_set_valid,
    output wire [`GHA_SF_LOCK_STAGES*$clog2(SF_SETS)-1:0] pipe_set,

    // S2
    output wire                       s2_valid,
    output wire [ `GHA_OP_TYPE_W-1:0] s2_type,
    output wire [  $clog2(N_TRK)-1:0] s2_trk,
    output wire [  $clog2(N_TRK)-1:0] s2_trk2,
    output wire [    `GHA_LINE_W-1:0] s2_line,
    output wire [$clog2(SF_SETS)-1:0] s2_set,
    output wire [  `GHA_REQ_OP_W-1:0] s2_opcode,
    output wire [  $clog2(N_REQ)-1:0] s2_src,
    output wire [     `GHA_TXN_W-1:0] s2_txn_id,
    output wire [     `GHA_QOS_W-1:0] s2_qos,
    output wire [    `GHA_ATOP_W-1:0] s2_atomic_op,
    output wire [  `GHA_ATSIZE_W-1:0] s2_atomic_size,
    output wire [  `GHA_OFFSET_W-1:0] s2_atomic_offset,
    output wire                       s2_malformed,
    output wire                       s2_stash,
    output wire [    `GHA_NODE_W-1:0] s2_stash_tgt,
    input  wire [  $clog2(N_TRK)-1:0] s2_alloc_trk,

    // S3
    input wire s3_chained,

    // S4
    output wire                       s4_valid,
    output wire [ `GHA_OP_TYPE_W-1:0] s4_type,
    output wire [  $clog2(N_TRK)-1:0] s4_trk,
    output wire [  $clog2(N_TRK)-1:0] s4_trk2,
    output wire [$clog2(SF_SETS)-1:0] s4_set,
    input  wire [        SF_WAYS-1:0] s4_busy_ways,
    input  wire [        SF_WAYS-1:0] s4_reserved_ways,
    input  wire [        SF_WAYS-1:0] way_disable,
    input  wire                       force_bcast,
    input  wire                       stash_en,

    // error injection
    input  wire                       inj_arm,
    input  wire                       inj_double,
    input  wire [$clog2(SF_SETS)-1:0] inj_set,
    input  wire [$clog2(SF_WAYS)-1:0] inj_way,
    output wire                       inj_done,

    // S5 record
    output wire                       s5_valid,
    output wire [ `GHA_OP_TYPE_W-1:0] s5_type,
    output wire [  $clog2(N_TRK)-1:0] s5_trk,
    output wire [  $clog2(N_TRK)-1:0] s5_trk2,
    output wire [    `GHA_LINE_W-1:0] s5_line,
    output wire [$clog2(SF_SETS)-1:0] s5_set,
    output wire                       s5_hit,
    output wire [$clog2(SF_WAYS)-1:0] s5_hit_way,
    output wire [          N_REQ-1:0] s5_presence,
    output wire                       s5_owner_valid,
    output wire [  $clog2(N_REQ)-1:0] s5_owner,
    output wire                       s5_wildcard,
    output wire                       s5_no_good_way,
    output wire                       s5_way_valid,
    output wire [$clog2(SF_WAYS)-1:0] s5_way,
    output wire                       s5_way_free,
    output wire [    `GHA_LINE_W-1:0] s5_victim_line,
    output wire [          N_REQ-1:0] s5_victim_presence,
    output wire                       s5_victim_owner_valid,
    output wire [  $clog2(N_REQ)-1:0] s5_victim_owner,
    output wire                       s5_victim_busy,
    output wire                       s5_walk_found,
    output wire                       s5_walk_wild,
    output wire                       s5_walk_more,
    output wire [$clog2(SF_WAYS)-1:0] s5_walk_way,
    output wire [    `GHA_LINE_W-1:0] s5_walk_line,
    output wire                       s5_force_bcast,
    output wire                       s5_stash_en,

    // S5 write command
    input wire                       wr_en,
    input wire [$clog2(SF_WAYS)-1:0] wr_way,
    input wire                       wr_valid,
    input wire [          N_REQ-1:0] wr_presence,
    input wire                       wr_owner_valid,
    input wire [  $clog2(N_REQ)-1:0] wr_owner,

    // error log
    output wire                       ecc_corr_valid,
    output wire                       ecc_uncorr_valid,
    output wire [$clog2(SF_SETS)-1:0] ecc_set,
    output wire [$clog2(SF_WAYS)-1:0] ecc_way,
    output wire [     `GHA_ECC_W-1:0] ecc_syndrome,

    // events
    output wire evt_op_issue,
    output wire evt_hit,
    output wire evt_miss,
    output wire evt_victim,
    output wire evt_bank_block,

    // victim way reserved by the decision at S5
    input wire victim_taken
);

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);
  localparam SET_W = $clog2(SF_SETS);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam TAG_W = `GHA_LINE_W - SET_W;
  localparam ROW_W = SET_W - `GHA_SF_BANK_W;
  localparam DEPTH = SF_SETS / `GHA_SF_BANKS;
  localparam BANKS = `GHA_SF_BANKS;
  localparam BANK_W = `GHA_SF_BANK_W;
  localparam ECC_W = `GHA_ECC_W;
  localparam LINE_W = `GHA_LINE_W;
  localparam TYPE_W = `GHA_OP_TYPE_W;

  // entry fields, bit 0 first
  localparam F_VALID = 0;
  localparam F_TAG = 1;
  localparam F_PRESENCE = F_TAG + TAG_W;
  localparam F_OWNER_VALID = F_PRESENCE + N_REQ;
  localparam F_OWNER = F_OWNER_VALID + 1;
  localparam EN_W = F_OWNER + REQ_W;
  localparam CW = EN_W + ECC_W;
  localparam PLRU_W = SF_WAYS - 1;
  localparam ROW_BITS = SF_WAYS * CW + PLRU_W;

  // Injected errors flip the valid bit, and the lowest tag bit as well for a
  // double error.
  localparam INJ_FIRST = F_VALID;
  localparam INJ_SECOND = F_TAG;

  // An all-zero entry has all-zero check bits, so the empty row is zero.
  localparam [ROW_BITS-1:0] EMPTY_ROW = {ROW_BITS{1'b0}};
  localparam [ROW_W-1:0] LAST_ROW = {ROW_W{1'b1}};

  // reset sweep
  // The sweep enables the banks from the reset state, so that row 0 is written in cycle 0 and the
  // last row in cycle DEPTH - 1. Row 0 is also written while reset is held, which is harmless.
  reg              sweep_done_reg;
  reg  [ROW_W-1:0] sweep_row_reg;

  wire             sweeping = !sweep_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_done_reg <= 1'b0;
      sweep_row_reg  <= {ROW_W{1'b0}};
    end else begin
      if (sweeping) begin
        sweep_row_reg <= sweep_row_reg + 1'b1;
        if (sweep_row_reg == LAST_ROW) begin
          sweep_done_reg <= 1'b1;
        end
      end
    end
  end

  assign sweep_done = sweep_done_reg;
  assign sweep_last = sweeping && (sweep_row_reg == LAST_ROW);

  // S1 issue
  reg                      s2_valid_reg;
  reg  [       TYPE_W-1:0] s2_type_reg;
  reg  [        TRK_W-1:0] s2_trk_reg;
  reg  [        TRK_W-1:0] s2_trk2_reg;
  reg  [       LINE_W-1:0] s2_line_reg;
  reg  [        SET_W-1:0] s2_set_reg;
  reg  [`GHA_REQ_OP_W-1:0] s2_opcode_reg;
  reg  [        REQ_W-1:0] s2_src_reg;
  reg  [   `GHA_TXN_W-1:0] s2_txn_id_reg;
  reg  [   `GHA_QOS_W-1:0] s2_qos_reg;
  reg  [  `GHA_ATOP_W-1:0] s2_atomic_op_reg;
  reg  [`GHA_ATSIZE_W-1:0] s2_atomic_size_reg;
  reg  [`GHA_OFFSET_W-1:0] s2_atomic_offset_reg;
  reg                      s2_malformed_reg;
  reg                      s2_stash_reg;
  reg  [  `GHA_NODE_W-1:0] s2_stash_tgt_reg;

  // what-if overrides, taken at issue and carried with the op
  reg  [      SF_WAYS-1:0] s2_way_disable_reg;
  reg                      s2_force_bcast_reg;
  reg  [      SF_WAYS-1:0] s3_way_disable_reg;
  reg                      s3_force_bcast_reg;
  reg  [      SF_WAYS-1:0] s4_way_disable_reg;
  reg                      s4_force_bcast_reg;
  reg                      s5_force_bcast_reg;
  reg                      s2_stash_en_reg;
  reg                      s3_stash_en_reg;
  reg                      s4_stash_en_reg;
  reg                      s5_stash_en_reg;

  reg                      s3_valid_reg;
  reg  [       TYPE_W-1:0] s3_type_reg;
  reg  [        TRK_W-1:0] s3_trk_reg;
  reg  [        TRK_W-1:0] s3_trk2_reg;
  reg  [       LINE_W-1:0] s3_line_reg;
  reg  [        SET_W-1:0] s3_set_reg;

  reg                      s4_valid_reg;
  reg  [       TYPE_W-1:0] s4_type_reg;
  reg  [        TRK_W-1:0] s4_trk_reg;
  reg  [        TRK_W-1:0] s4_trk2_reg;
  reg  [       LINE_W-1:0] s4_line_reg;
  reg  [        SET_W-1:0] s4_set_reg;
  reg  [     ROW_BITS-1:0] s4_row_reg;
  reg  [SF_WAYS*ECC_W-1:0] s4_syndrome_reg;
  reg  [      SF_WAYS-1:0] s4_way_fixed_reg;
  reg  [      SF_WAYS-1:0] s4_way_uncorr_reg;

  reg                      s5_valid_reg;

  wire                     issue_valid;
  wire [       TYPE_W-1:0] issue_type;
  wire [        TRK_W-1:0] issue_trk;
  wire [        TRK_W-1:0] issue_trk2;
  wire [       LINE_W-1:0] issue_line;
  wire [        SET_W-1:0] issue_set;
  wire [`GHA_REQ_OP_W-1:0] issue_opcode;
  wire [        REQ_W-1:0] issue_src;
  wire [   `GHA_TXN_W-1:0] issue_txn_id;
  wire [   `GHA_QOS_W-1:0] issue_qos;
  wire                     bank_block;

  // chained ops give up their interlock and write slot from S4 on
  wire                     s3_drop = s3_valid_reg && s3_chained;

  reg  [        SET_W-1:0] s5_set_reg;

  assign pipe_set_valid = {s5_valid_reg, s4_valid_reg, s3_valid_reg, s2_valid_reg};
  assign pipe_set = {s5_set_reg, s4_set_reg, s3_set_reg, s2_set_reg};

  gha_sf_issue #(
      .N_REQ  (N_REQ),
      .N_TRK  (N_TRK),
      .SF_SETS(SF_SETS)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .sweep_done    (sweep_done_reg),
      .hf_valid      (hf_valid),
      .hf_type       (hf_type),
      .hf_trk        (hf_trk),
      .hf_trk2       (hf_trk2),
      .hf_line       (hf_line),
      .hf_set        (hf_set),
      .hf_now        (hf_now),
      .hf_queue_valid(hf_queue_valid),
      .hf_queue_set  (hf_queue_set),
      .hf_grant      (hf_grant),
      .wake_valid    (wake_valid),
      .wake_trk      (wake_trk),
      .wake_line     (wake_line),
      .wake_set      (wake_set),
      .wake_grant    (wake_grant),
      .bi_valid      (bi_valid),
      .bi_type       (bi_type),
      .bi_trk        (bi_trk),
      .bi_trk2       (bi_trk2),
      .bi_line       (bi_line),
      .bi_set        (bi_set),
      .bi_grant      (bi_grant),
      .new_valid     (new_valid),
      .new_opcode    (new_opcode),
      .new_src       (new_src),
      .new_txn_id    (new_txn_id),
      .new_qos       (new_qos),
      .new_line      (new_line),
      .new_set       (new_set),
      .new_grant     (new_grant),
      .walk_valid    (walk_valid),
      .walk_set      (walk_set),
      .walk_req      (walk_req),
      .walk_cursor   ({{(TRK_W - WAY_W) {1'b0}}, walk_cursor}),
      .walk_grant    (walk_grant),
      .pipe_set_valid(pipe_set_valid),
      .pipe_set      (pipe_set),
      .s3_drop       (s3_drop),
      .issue_bank_ok (issue_bank_ok),
      .issue_valid   (issue_valid),
      .issue_type    (issue_type),
      .issue_trk     (issue_trk),
      .issue_trk2    (issue_trk2),
      .issue_line    (issue_line),
      .issue_set     (issue_set),
      .issue_opcode  (issue_opcode),
      .issue_src     (issue_src),
      .issue_txn_id  (issue_txn_id),
      .issue_qos     (issue_qos),
      .bank_block    (bank_block)
  );

  // S2 read
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= issue_valid;
    end
    s2_type_reg   <= issue_type;
    s2_trk_reg    <= issue_trk;
    s2_trk2_reg   <= issue_trk2;
    s2_line_reg   <= issue_line;
    s2_set_reg    <= issue_set;
    s2_opcode_reg <= issue_opcode;
    s2_src_reg    <= issue_src;
    s2_txn_id_reg <= issue_txn_id;
    s2_qos_reg    <= issue_qos;
  end

  // Atomic and stash fields are taken from ingress without the grant, because only a NEW op
  // reads them.
  always @(posedge clk) begin
    s2_atomic_op_reg     <= new_atomic_op;
    s2_atomic_size_reg   <= new_atomic_size;
    s2_atomic_offset_reg <= new_atomic_offset;
    s2_malformed_reg     <= new_malformed;
    s2_stash_reg         <= new_stash;
    s2_stash_tgt_reg     <= new_stash_tgt;
  end

  assign s2_valid = s2_valid_reg;
  assign s2_type = s2_type_reg;
  assign s2_trk = s2_trk_reg;
  assign s2_trk2 = s2_trk2_reg;
  assign s2_line = s2_line_reg;
  assign s2_set = s2_set_reg;
  assign s2_opcode = s2_opcode_reg;
  assign s2_src = s2_src_reg;
  assign s2_txn_id = s2_txn_id_reg;
  assign s2_qos = s2_qos_reg;
  assign s2_atomic_op = s2_atomic_op_reg;
  assign s2_atomic_size = s2_atomic_size_reg;
  assign s2_atomic_offset = s2_atomic_offset_reg;
  assign s2_malformed = s2_malformed_reg;
  assign s2_stash = s2_stash_reg;
  assign s2_stash_tgt = s2_stash_tgt_reg;

  // override copies
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_way_disable_reg <= {SF_WAYS{1'b0}};
      s2_force_bcast_reg <= 1'b0;
      s3_way_disable_reg <= {SF_WAYS{1'b0}};
      s3_force_bcast_reg <= 1'b0;
      s4_way_disable_reg <= {SF_WAYS{1'b0}};
      s4_force_bcast_reg <= 1'b0;
      s5_force_bcast_reg <= 1'b0;
      s2_stash_en_reg <= 1'b1;
      s3_stash_en_reg <= 1'b1;
      s4_stash_en_reg <= 1'b1;
      s5_stash_en_reg <= 1'b1;
    end else begin
      s2_way_disable_reg <= way_disable;
      s2_force_bcast_reg <= force_bcast;
      s3_way_disable_reg <= s2_way_disable_reg;
      s3_force_bcast_reg <= s2_force_bcast_reg;
      s4_way_disable_reg <= s3_way_disable_reg;
      s4_force_bcast_reg <= s3_force_bcast_reg;
      s5_force_bcast_reg <= s4_force_bcast_reg;
      s2_stash_en_reg <= stash_en;
      s3_stash_en_reg <= s2_stash_en_reg;
      s4_stash_en_reg <= s3_stash_en_reg;
      s5_stash_en_reg <= s4_stash_en_reg;
    end
  end

  assign s5_force_bcast = s5_force_bcast_reg;
  assign s5_stash_en = s5_stash_en_reg;

  // S3 syndromes and correction
  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
    s3_type_reg <= s2_type_reg;
    s3_trk_reg  <= (s2_type_reg == `GHA_OP_NEW) ? s2_alloc_trk : s2_trk_reg;
    s3_trk2_reg <= s2_trk2_reg;
    s3_line_reg <= s2_line_reg;
    s3_set_reg  <= s2_set_reg;
  end

  // The bank read at S2 is kept one-hot, so the row select at S3 starts
  // straight from a register instead of a decode of the set.
  wire    [   BANKS-1:0] s2_bank_read;
  reg     [   BANKS-1:0] s3_bank_reg;
  wire    [ROW_BITS-1:0] bank_rdata   [0:BANKS-1];
  reg     [ROW_BITS-1:0] s3_row;
  integer                bank_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_bank_reg <= {BANKS{1'b0}};
    end else begin
      s3_bank_reg <= s2_bank_read;
    end
  end

  always @(*) begin
    s3_row = {ROW_BITS{1'b0}};
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      s3_row = s3_row | (bank_rdata[bank_index] & {ROW_BITS{s3_bank_reg[bank_index]}});
    end
  end

  wire [SF_WAYS*ECC_W-1:0] s3_syndrome;
  wire [ROW_BITS-1:0] s3_fixed_row;
  wire [SF_WAYS-1:0] s3_way_fixed;
  wire [SF_WAYS-1:0] s3_way_uncorr;

  // The RAM output has most of the cycle to spare, so correction sits here
  // rather than ahead of the tag match and victim choice at S4.
  genvar way;
  generate
    for (way = 0; way < SF_WAYS; way = way + 1) begin : g_syndrome
      wire [ECC_W-1:0] check;
      wire [ECC_W-1:0] syndrome;

      gha_secded_enc #(
          .DATA_W(EN_W)
      ) u_enc (
          .data (s3_row[way*CW+:EN_W]),
          .check(check)
      );

      assign syndrome = check ^ s3_row[way*CW+EN_W+:ECC_W];
      assign s3_syndrome[way*ECC_W+:ECC_W] = syndrome;

      gha_secded_dec #(
          .DATA_W(EN_W)
      ) u_dec (
          .data         (s3_row[way*CW+:EN_W]),
          .check        (s3_row[way*CW+EN_W+:ECC_W]),
          .syndrome     (syndrome),
          .data_fixed   (s3_fixed_row[way*CW+:EN_W]),
          .check_fixed  (s3_fixed_row[way*CW+EN_W+:ECC_W]),
          .corrected    (s3_way_fixed[way]),
          .uncorrectable(s3_way_uncorr[way])
      );
    end
  endgenerate

  assign s3_fixed_row[ROW_BITS-1:SF_WAYS*CW] = s3_row[ROW_BITS-1:SF_WAYS*CW];

  // S4 lookup
  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg && !s3_chained;
    end
    s4_type_reg     <= s3_type_reg;
    s4_trk_reg      <= s3_trk_reg;
    s4_trk2_reg     <= s3_trk2_reg;
    s4_line_reg     <= s3_line_reg;
    s4_set_reg      <= s3_set_reg;
    s4_row_reg        <= s3_fixed_row;
    s4_syndrome_reg   <= s3_syndrome;
    s4_way_fixed_reg  <= s3_way_fixed;
    s4_way_uncorr_reg <= s3_way_uncorr;
  end

  assign s4_valid = s4_valid_reg;
  assign s4_type  = s4_type_reg;
  assign s4_trk   = s4_trk_reg;
  assign s4_trk2  = s4_trk2_reg;
  assign s4_set   = s4_set_reg;

  wire [ROW_BITS-1:0] s4_fixed_row = s4_row_reg;
  wire [ SF_WAYS-1:0] s4_way_valid;
  wire [ SF_WAYS-1:0] s4_way_owner_valid;
  wire [ SF_WAYS-1:0] s4_way_uncorr = s4_way_uncorr_reg;
  wire                s4_any_fixed;
  wire                s4_hit;
  wire [   WAY_W-1:0] s4_hit_way;
  wire [   N_REQ-1:0] s4_hit_presence;
  wire                s4_hit_owner_valid;
  wire [   REQ_W-1:0] s4_hit_owner;
  wire                s4_ecc_corr;
  wire                s4_ecc_uncorr;
  wire [   WAY_W-1:0] s4_ecc_way;
  wire [   ECC_W-1:0] s4_ecc_syndrome;

  gha_sf_lookup #(
      .N_REQ  (N_REQ),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS)
  ) u_lookup (
      .row            (s4_fixed_row),
      .syndrome       (s4_syndrome_reg),
      .way_fixed      (s4_way_fixed_reg),
      .way_uncorr     (s4_way_uncorr_reg),
      .tag            (s4_line_reg[LINE_W-1:SET_W]),
      .way_valid      (s4_way_valid),
      .way_owner_valid(s4_way_owner_valid),
      .any_fixed      (s4_any_fixed),
      .hit            (s4_hit),
      .hit_way        (s4_hit_way),
      .hit_presence   (s4_hit_presence),
      .hit_owner_valid(s4_hit_owner_valid),
      .hit_owner      (s4_hit_owner),
      .ecc_corr       (s4_ecc_corr),
      .ecc_uncorr     (s4_ecc_uncorr),
      .ecc_way        (s4_ecc_way),
      .ecc_syndrome   (s4_ecc_syndrome)
  );

  wire              s4_victim_valid;
  wire [ WAY_W-1:0] s4_victim_way;
  wire              s4_victim_free;
  wire              s4_victim_busy;
  wire [LINE_W-1:0] s4_victim_line;
  wire [ N_REQ-1:0] s4_victim_presence;
  wire              s4_victim_owner_valid;
  wire [ REQ_W-1:0] s4_victim_owner;

  gha_sf_victim #(
      .N_REQ  (N_REQ),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS)
  ) u_victim (
      .fixed_row         (s4_fixed_row),
      .way_valid         (s4_way_valid),
      .way_owner_valid   (s4_way_owner_valid),
      .way_uncorr        (s4_way_uncorr),
      .busy_ways         (s4_busy_ways),
      .reserved_ways     (s4_reserved_ways),
      .way_disable       (s4_way_disable_reg),
      .set               (s4_set_reg),
      .victim_valid      (s4_victim_valid),
      .victim_way        (s4_victim_way),
      .victim_free       (s4_victim_free),
      .victim_busy       (s4_victim_busy),
      .victim_line       (s4_victim_line),
      .victim_presence   (s4_victim_presence),
      .victim_owner_valid(s4_victim_owner_valid),
      .victim_owner      (s4_victim_owner)
  );

  // exit walk pick
  gha_sf_walk #(
      .N_REQ  (N_REQ),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS)
  ) u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .s4_walk      (s4_valid_reg && (s4_type_reg == `GHA_OP_WALK)),
      .s4_req       (s4_trk_reg[REQ_W-1:0]),
      .s4_cursor    (s4_trk2_reg[WAY_W-1:0]),
      .s4_set       (s4_set_reg),
      .s4_fixed_row (s4_fixed_row),
      .s4_way_valid (s4_way_valid),
      .s4_way_uncorr(s4_way_uncorr),
      .s5_walk_found(s5_walk_found),
      .s5_walk_wild (s5_walk_wild),
      .s5_walk_more (s5_walk_more),
      .s5_walk_way  (s5_walk_way),
      .s5_walk_line (s5_walk_line)
  );

  // S5 record
  reg [  TYPE_W-1:0] s5_type_reg;
  reg [   TRK_W-1:0] s5_trk_reg;
  reg [   TRK_W-1:0] s5_trk2_reg;
  reg [  LINE_W-1:0] s5_line_reg;
  reg                s5_hit_reg;
  reg [   WAY_W-1:0] s5_hit_way_reg;
  reg [   N_REQ-1:0] s5_presence_reg;
  reg                s5_owner_valid_reg;
  reg [   REQ_W-1:0] s5_owner_reg;
  reg                s5_wildcard_reg;
  reg                s5_no_good_way_reg;
  reg                s5_way_valid_reg;
  reg [   WAY_W-1:0] s5_way_reg;
  reg                s5_way_free_reg;
  reg [  LINE_W-1:0] s5_victim_line_reg;
  reg [   N_REQ-1:0] s5_victim_presence_reg;
  reg                s5_victim_owner_valid_reg;
  reg [   REQ_W-1:0] s5_victim_owner_reg;
  reg                s5_victim_busy_reg;
  reg [ROW_BITS-1:0] s5_row_reg;
  reg                s5_fixed_reg;

  reg                ecc_corr_reg;
  reg                ecc_uncorr_reg;
  reg [   SET_W-1:0] ecc_set_reg;
  reg [   WAY_W-1:0] ecc_way_reg;
  reg [   ECC_W-1:0] ecc_syndrome_reg;

  reg                evt_op_issue_reg;
  reg                evt_hit_reg;
  reg                evt_miss_reg;
  reg                evt_victim_reg;
  reg                evt_bank_block_reg;

  // a walk op looks up no line of its own
  wire s4_lookup = s4_valid_reg && (s4_type_reg != `GHA_OP_WALK);

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_valid_reg <= 1'b0;
      ecc_corr_reg <= 1'b0;
      ecc_uncorr_reg <= 1'b0;
      evt_op_issue_reg <= 1'b0;
      evt_hit_reg <= 1'b0;
      evt_miss_reg <= 1'b0;
      evt_victim_reg <= 1'b0;
      evt_bank_block_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
      ecc_corr_reg <= s4_valid_reg && s4_ecc_corr;
      ecc_uncorr_reg <= s4_valid_reg && s4_ecc_uncorr;
      evt_op_issue_reg <= issue_valid;
      evt_hit_reg <= s4_lookup && s4_hit;
      evt_miss_reg <= s4_lookup && !s4_hit;
      evt_victim_reg <= s4_lookup && !s4_hit && s4_victim_valid && !s4_victim_free;
      evt_bank_block_reg <= bank_block;
    end
    s5_type_reg <= s4_type_reg;
    s5_trk_reg <= s4_trk_reg;
    s5_trk2_reg <= s4_trk2_reg;
    s5_line_reg <= s4_line_reg;
    s5_set_reg <= s4_set_reg;
    s5_hit_reg <= s4_hit;
    s5_hit_way_reg <= s4_hit_way;
    s5_presence_reg <= s4_hit_presence;
    s5_owner_valid_reg <= s4_hit_owner_valid;
    s5_owner_reg <= s4_hit_owner;
    s5_wildcard_reg <= !s4_hit && (|s4_way_uncorr);
    s5_no_good_way_reg <= &s4_way_uncorr;
    s5_way_valid_reg <= s4_victim_valid;
    s5_way_reg <= s4_victim_way;
    s5_way_free_reg <= s4_victim_free;
    s5_victim_line_reg <= s4_victim_line;
    s5_victim_presence_reg <= s4_victim_presence;
    s5_victim_owner_valid_reg <= s4_victim_owner_valid;
    s5_victim_owner_reg <= s4_victim_owner;
    s5_victim_busy_reg <= s4_victim_busy;
    s5_row_reg <= s4_fixed_row;
    s5_fixed_reg <= s4_any_fixed;
    ecc_set_reg <= s4_set_reg;
    ecc_way_reg <= s4_ecc_way;
    ecc_syndrome_reg <= s4_ecc_syndrome;
  end

  assign s5_valid = s5_valid_reg;
  assign s5_type = s5_type_reg;
  assign s5_trk = s5_trk_reg;
  assign s5_trk2 = s5_trk2_reg;
  assign s5_line = s5_line_reg;
  assign s5_set = s5_set_reg;
  assign s5_hit = s5_hit_reg;
  assign s5_hit_way = s5_hit_way_reg;
  assign s5_presence = s5_presence_reg;
  assign s5_owner_valid = s5_owner_valid_reg;
  assign s5_owner = s5_owner_reg;
  assign s5_wildcard = s5_wildcard_reg;
  assign s5_no_good_way = s5_no_good_way_reg;
  assign s5_way_valid = s5_way_valid_reg;
  assign s5_way = s5_way_reg;
  assign s5_way_free = s5_way_free_reg;
  assign s5_victim_line = s5_victim_line_reg;
  assign s5_victim_presence = s5_victim_presence_reg;
  assign s5_victim_owner_valid = s5_victim_owner_valid_reg;
  assign s5_victim_owner = s5_victim_owner_reg;
  assign s5_victim_busy = s5_victim_busy_reg;

  assign ecc_corr_valid = ecc_corr_reg;
  assign ecc_uncorr_valid = ecc_uncorr_reg;
  assign ecc_set = ecc_set_reg;
  assign ecc_way = ecc_way_reg;
  assign ecc_syndrome = ecc_syndrome_reg;

  assign evt_op_issue = evt_op_issue_reg;
  assign evt_hit = evt_hit_reg;
  assign evt_miss = evt_miss_reg;
  // A miss counts only when the decision reserves its victim. A fill op, a miss that yields to an
  // older waiting miss and one with no recall tracker free all look at a victim without taking it.
  assign evt_victim = evt_victim_reg && victim_taken;
  assign evt_bank_block = evt_bank_block_reg;

  // S6 write
  reg s6_write_reg;
  reg [SET_W-1:0] s6_set_reg;
  reg [ROW_BITS-1:0] s6_row_reg;
  reg s6_wr_en_reg;
  reg [WAY_W-1:0] s6_wr_way_reg;
  reg [EN_W-1:0] s6_entry_reg;
  reg s6_inj_reg;
  reg s6_inj_double_reg;
  reg [WAY_W-1:0] s6_inj_way_reg;

  wire s6_write_next = s5_valid_reg && (wr_en || s5_fixed_reg);

  // The write command comes late from the decision, so its fields load as
  // they are and the valid bit clears an invalid entry at S6.
  wire [EN_W-1:0] wr_entry = {
    wr_owner, wr_owner_valid, wr_presence, s5_line_reg[LINE_W-1:SET_W], wr_valid
  };

  // The row and write enable are zero without an op, so the sweep can write s6_wdata as its
  // empty row. A sweep multiplexer on the write data would load one net with every data pin of
  // every bank.
  always @(posedge clk) begin
    if (!rst_n) begin
      s6_write_reg <= 1'b0;
      s6_inj_reg   <= 1'b0;
      s6_wr_en_reg <= 1'b0;
    end else begin
      s6_write_reg <= s6_write_next;
      s6_inj_reg   <= inj_arm && s6_write_next && (s5_set_reg == inj_set);
      s6_wr_en_reg <= s5_valid_reg && wr_en;
    end
    s6_set_reg        <= s5_set_reg;
    s6_row_reg        <= s5_valid_reg ? s5_row_reg : EMPTY_ROW;
    s6_wr_way_reg     <= wr_way;
    s6_entry_reg      <= wr_entry;
    s6_inj_double_reg <= inj_double;
    s6_inj_way_reg    <= inj_way;
  end

  assign inj_done = s6_inj_reg;

  wire [ EN_W-1:0] s6_entry = s6_entry_reg & {EN_W{s6_entry_reg[F_VALID]}};
  wire [ECC_W-1:0] s6_entry_check;

  gha_secded_enc #(
      .DATA_W(EN_W)
  ) u_entry_enc (
      .data (s6_entry),
      .check(s6_entry_check)
  );

  wire [PLRU_W-1:0] s6_touched_tree;
  wire [SF_WAYS-1:0] s6_victim_unused;
  wire s6_victim_valid_unused;

  gha_plru #(
      .WAYS(SF_WAYS)
  ) u_touch (
      .tree        (s6_row_reg[SF_WAYS*CW+:PLRU_W]),
      .candidates  ({SF_WAYS{1'b0}}),
      .victim      (s6_victim_unused),
      .victim_valid(s6_victim_valid_unused),
      .touch_way   (s6_wr_way_reg),
      .touch_tree  (s6_touched_tree)
  );

  wire [ROW_BITS-1:0] s6_wdata;

  generate
    for (way = 0; way < SF_WAYS; way = way + 1) begin : g_write_way
      wire replace = s6_wr_en_reg && (s6_wr_way_reg == way);
      wire inject = s6_inj_reg && (s6_inj_way_reg == way);
      wire [CW-1:0] word = replace ? {s6_entry_check, s6_entry} : s6_row_reg[way*CW+:CW];
      reg [CW-1:0] flip;

      always @(*) begin
        flip = {CW{1'b0}};
        flip[INJ_FIRST] = inject;
        flip[INJ_SECOND] = inject && s6_inj_double_reg;
      end

      assign s6_wdata[way*CW+:CW] = word ^ flip;
    end
  endgenerate

  assign s6_wdata[SF_WAYS*CW+:PLRU_W] = s6_wr_en_reg ? s6_touched_tree :
      s6_row_reg[SF_WAYS*CW+:PLRU_W];

  // banks
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire read = s2_valid_reg && (s2_set_reg[BANK_W-1:0] == bank);

      assign s2_bank_read[bank] = read;
      wire write = s6_write_reg && (s6_set_reg[BANK_W-1:0] == bank);
      wire ce = sweeping || read || write;
      wire we = sweeping || write;
      wire [ROW_W-1:0] addr = sweeping ? sweep_row_reg :
                              write ? s6_set_reg[SET_W-1:BANK_W] : s2_set_reg[SET_W-1:BANK_W];
      wire [ROW_BITS-1:0] wdata = s6_wdata;

      gha_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(ROW_BITS)
      ) u_ram (
          .clk  (clk),
          .ce   (ce),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // verilator lint_off UNUSEDSIGNAL
  // The victim half of the touch PLRU is not used.
  wire unused_ok = &{1'b0, s6_victim_unused, s6_victim_valid_unused};
  // verilator lint_on UNUSEDSIGNAL

endmodule
