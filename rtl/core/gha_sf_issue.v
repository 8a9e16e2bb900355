// Snoop filter op issue: bank slots, set interlock and source priority
`include "gha_defs.vh"
`include "gha_sf.vh"

// One op issues a cycle, from the first source in the order handoff/finalize,
// wake, back-invalidation, new request, exit walk whose bank and set are both
// free. A handoff or finalize op raised by a CompAck or a last SnpResp in
// this cycle comes with its checks already made by the tracker, so the port
// reaches the pick through one bit. A walk op that has waited three cycles, whether passed
// over or held by its bank slot or set, takes the next slot its checks allow ahead of every
// other source, so the walk keeps one slot in four. An
// op reads its bank in S2 and writes it four cycles later in S6, so each bank
// keeps a shift register of the write slots it has promised. A bank is free
// for a new op unless the op now in S5 will write it next cycle. The set check
// compares against the sets of the ops in S2 to S5.
module gha_sf_issue #(
    parameter N_REQ   = 16,
    parameter N_TRK   = 128,
    parameter SF_SETS = 4096
) (
    input wire clk,
    input wire rst_n,

    input wire sweep_done,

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

    // new requests
    input  wire                       new_valid,
    input  wire [  `GHA_REQ_OP_W-1:0] new_opcode,
    input  wire [  $clog2(N_REQ)-1:0] new_src,
    input  wire [     `GHA_TXN_W-1:0] new_txn_id,
    input  wire [     `GHA_QOS_W-1:0] new_qos,
    input  wire [    `GHA_LINE_W-1:0] new_line,
    input  wire [$clog2(SF_SETS)-1:0] new_set,
    output wire                       new_grant,

    // exit walk
    input  wire                       walk_valid,
    input  wire [$clog2(SF_SETS)-1:0] walk_set,
    input  wire [  $clog2(N_REQ)-1:0] walk_req,
    input  wire [  $clog2(N_TRK)-1:0] walk_cursor,
    output wire                       walk_grant,

    // pipeline occupancy
    input  wire [                `GHA_SF_LOCK_STAGES-1:0] pipe_set_valid,
    input  wire [`GHA_SF_LOCK_STAGES*$clog2(SF_SETS)-1:0] pipe_set,
    input  wire                                           s3_drop,
    output wire [                      `GHA_SF_BANKS-1:0] issue_bank_ok,

    // picked op
    output wire                       issue_valid,
    output reg  [ `GHA_OP_TYPE_W-1:0] issue_type,
    output reg  [  $clog2(N_TRK)-1:0] issue_trk,
    output reg  [  $clog2(N_TRK)-1:0] issue_trk2,
    output reg  [    `GHA_LINE_W-1:0] issue_line,
    output reg  [$clog2(SF_SETS)-1:0] issue_set,
    output wire [  `GHA_REQ_OP_W-1:0] issue_opcode,
    output wire [  $clog2(N_REQ)-1:0] issue_src,
    output wire [     `GHA_TXN_W-1:0] issue_txn_id,
    output wire [     `GHA_QOS_W-1:0] issue_qos,

    output wire bank_block
);

  localparam TRK_W = $clog2(N_TRK);
  localparam SET_W = $clog2(SF_SETS);
  localparam BANKS = `GHA_SF_BANKS;
  localparam BANK_W = `GHA_SF_BANK_W;
  localparam STAGES = `GHA_SF_LOCK_STAGES;
  localparam SLOTS = 4;
  localparam SLOT_S3 = 1;
  localparam SLOT_S5 = 3;

  localparam SRC_HF = 0;
  localparam SRC_WAKE = 1;
  localparam SRC_BI = 2;
  localparam SRC_NEW = 3;
  localparam SRC_WALK = 4;
  localparam SOURCES = 5;
  localparam [1:0] WALK_PASSED_MAX = 2'd3;

  // write slot shift registers, one a bank, S2 first
  reg  [SLOTS-1:0] slot_reg  [0:BANKS-1];

  wire [BANKS-1:0] bank_free;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      assign bank_free[bank] = sweep_done && !slot_reg[bank][SLOT_S5];
    end
  endgenerate

  assign issue_bank_ok = bank_free;

  // candidate checks
  wire [SOURCES-1:0] source_valid = {walk_valid, new_valid, bi_valid, wake_valid, hf_queue_valid};
  wire [SOURCES*SET_W-1:0] source_set = {walk_set, new_set, bi_set, wake_set, hf_queue_set};
  wire [SOURCES-1:0] source_bank_ok;
  wire [SOURCES-1:0] source_set_ok;
  wire [SOURCES-1:0] checked;
  wire [SOURCES-1:0] candidate;

  genvar source;
  genvar stage;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_source
      wire [ SET_W-1:0] set = source_set[source*SET_W+:SET_W];
      wire [STAGES-1:0] set_clash;
      for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
        assign set_clash[stage] = pipe_set_valid[stage] && (pipe_set[stage*SET_W+:SET_W] == set);
      end
      assign source_bank_ok[source] = bank_free[set[BANK_W-1:0]];
      assign source_set_ok[source] = ~|set_clash;
      assign checked[source] = source_valid[source] && source_bank_ok[source] &&
          source_set_ok[source];
    end
  endgenerate

  assign candidate = {checked[SOURCES-1:1], checked[SRC_HF] || hf_now};

  // fixed priority pick, with the walk's turn on top
  reg [1:0] walk_passed_reg;
  wire walk_turn = candidate[SRC_WALK] && (walk_passed_reg == WALK_PASSED_MAX);
  wire [SOURCES-1:0] grant;
  assign grant[SRC_HF] = candidate[SRC_HF] && !walk_turn;
  assign grant[SRC_WAKE] = candidate[SRC_WAKE] && !candidate[SRC_HF] && !walk_turn;
  assign grant[SRC_BI] = candidate[SRC_BI] && !candidate[SRC_HF] && !candidate[SRC_WAKE] &&
      !walk_turn;
  assign grant[SRC_NEW] = candidate[SRC_NEW] && !candidate[SRC_HF] && !candidate[SRC_WAKE] &&
      !candidate[SRC_BI] && !walk_turn;
  assign grant[SRC_WALK] = candidate[SRC_WALK] && (walk_turn || !(|candidate[SRC_NEW:SRC_HF]));

  // The count runs while a walk op waits for any reason. Clearing it in a cycle where only the
  // bank slot or set held the walk back would let other ops' slots starve it under load.
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_passed_reg <= 2'd0;
    end else if (!walk_valid || grant[SRC_WALK]) begin
      walk_passed_reg <= 2'd0;
    end else if (walk_passed_reg != WALK_PASSED_MAX) begin
      walk_passed_reg <= walk_passed_reg + 2'd1;
    end
  end

  assign hf_grant = grant[SRC_HF];
  assign wake_grant = grant[SRC_WAKE];
  assign bi_grant = grant[SRC_BI];
  assign new_grant = grant[SRC_NEW];
  assign walk_grant = grant[SRC_WALK];
  assign issue_valid = |grant;
  // an op raised by an answer and held back by its bank counts in its own cycle
  wire hf_bank_block = hf_valid && !bank_free[hf_set[BANK_W-1:0]];
  assign bank_block = sweep_done && (|(source_valid[SOURCES-1:1] & ~source_bank_ok[SOURCES-1:1]) ||
      hf_bank_block);

  // Grants exclude each other, so the op fields are an AND-OR of the
  // sources rather than a priority chain behind the late grants. With no
  // grant the fields are those of the new request.
  wire [SOURCES-1:0] pick = {
    grant[SRC_WALK], !(|{grant[SRC_WALK], grant[SRC_BI:SRC_HF]}), grant[SRC_BI:SRC_HF]
  };
  wire [TRK_W-1:0] walk_trk = {{(TRK_W - $clog2(N_REQ)) {1'b0}}, walk_req};

  always @(*) begin
    issue_type = (hf_type & {`GHA_OP_TYPE_W{pick[SRC_HF]}}) |
        (`GHA_OP_WAKE & {`GHA_OP_TYPE_W{pick[SRC_WAKE]}}) |
        (bi_type & {`GHA_OP_TYPE_W{pick[SRC_BI]}}) |
        (`GHA_OP_NEW & {`GHA_OP_TYPE_W{pick[SRC_NEW]}}) |
        (`GHA_OP_WALK & {`GHA_OP_TYPE_W{pick[SRC_WALK]}});
    issue_trk = (hf_trk & {TRK_W{pick[SRC_HF]}}) | (wake_trk & {TRK_W{pick[SRC_WAKE]}}) |
        (bi_trk & {TRK_W{pick[SRC_BI]}}) | (walk_trk & {TRK_W{pick[SRC_WALK]}});
    issue_trk2 = (hf_trk2 & {TRK_W{pick[SRC_HF]}}) | (bi_trk2 & {TRK_W{pick[SRC_BI]}}) |
        (walk_cursor & {TRK_W{pick[SRC_WALK]}});
    issue_line = (hf_line & {`GHA_LINE_W{pick[SRC_HF]}}) |
        (wake_line & {`GHA_LINE_W{pick[SRC_WAKE]}}) | (bi_line & {`GHA_LINE_W{pick[SRC_BI]}}) |
        (new_line & {`GHA_LINE_W{pick[SRC_NEW]}});
    issue_set = (hf_set & {SET_W{pick[SRC_HF]}}) | (wake_set & {SET_W{pick[SRC_WAKE]}}) |
        (bi_set & {SET_W{pick[SRC_BI]}}) | (new_set & {SET_W{pick[SRC_NEW]}}) |
        (walk_set & {SET_W{pick[SRC_WALK]}});
  end

  // request fields travel with NEW ops only
  assign issue_opcode = grant[SRC_NEW] ? new_opcode : {`GHA_REQ_OP_W{1'b0}};
  assign issue_src = grant[SRC_NEW] ? new_src : {$clog2(N_REQ) {1'b0}};
  assign issue_txn_id = grant[SRC_NEW] ? new_txn_id : {`GHA_TXN_W{1'b0}};
  assign issue_qos = grant[SRC_NEW] ? new_qos : {`GHA_QOS_W{1'b0}};

  // write slot bookkeeping
  // The bank of the issued op is taken from each source's own set, so the
  // slot register does not wait for the set multiplexer.
  wire [SOURCES*BANK_W-1:0] source_bank = {
    walk_set[BANK_W-1:0],
    new_set[BANK_W-1:0],
    bi_set[BANK_W-1:0],
    wake_set[BANK_W-1:0],
    hf_set[BANK_W-1:0]
  };

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_slot
      localparam [BANK_W-1:0] BANK_ID = bank;
      wire [SOURCES-1:0] in_bank;
      for (source = 0; source < SOURCES; source = source + 1) begin : g_in_bank
        assign in_bank[source] = (source_bank[source*BANK_W+:BANK_W] == BANK_ID);
      end
      always @(posedge clk) begin
        if (!rst_n) begin
          slot_reg[bank] <= {SLOTS{1'b0}};
        end else begin
          slot_reg[bank][0] <= |(grant & in_bank);
          slot_reg[bank][SLOT_S3] <= slot_reg[bank][0];
          slot_reg[bank][SLOT_S3+1] <= slot_reg[bank][SLOT_S3] && !s3_drop;
          slot_reg[bank][SLOT_S5] <= slot_reg[bank][SLOT_S3+1];
        end
      end
    end
  endgenerate

endmodule
