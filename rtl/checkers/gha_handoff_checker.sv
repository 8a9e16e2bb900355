// Handoff budget: the successor's first snoop or AR within 5 cycles of the answer
`include "gha_defs.vh"
`include "gha_sf.vh"

module gha_handoff_checker #(
    parameter N_TRK   = 128,
    parameter SF_SETS = 4096
) (
    input wire clk,
    input wire rst_n,

    // answer on the port, and the entries it would hand off
    input wire s_rsp_valid,
    input wire [`GHA_RSP_OP_W-1:0] s_rsp_opcode,
    input wire [`GHA_HTID_W-1:0] s_rsp_htid,
    input wire [N_TRK-1:0] ack_armed,
    input wire [N_TRK-1:0] snp_armed,
    input wire [N_TRK-1:0] ack_exp,
    input wire [N_TRK-1:0] has_next,
    input wire [N_TRK*$clog2(N_TRK)-1:0] next_flat,
    input wire [N_TRK*$clog2(SF_SETS)-1:0] set_flat,
    input wire hf_queue_valid,

    // issue
    input wire [`GHA_SF_LOCK_STAGES-1:0] pipe_set_valid,
    input wire [`GHA_SF_LOCK_STAGES*$clog2(SF_SETS)-1:0] pipe_set,
    input wire [`GHA_SF_BANKS-1:0] issue_bank_ok,
    input wire walk_turn,

    // snoop engine
    input wire snp_cur_valid,
    input wire snp_rd_pending,
    input wire snp_queue_empty,
    input wire snp_credit_any,

    // read path
    input wire ar_queue_empty,
    input wire ar_fetch_valid,
    input wire ar_free,
    input wire rd_slot_free,

    // ports
    input wire m_snp_valid,
    input wire [`GHA_HTID_W-1:0] m_snp_htid,
    input wire m_axi_arvalid,
    input wire [`GHA_HTID_W-1:0] m_axi_arid,

    input wire free_valid,
    input wire [$clog2(N_TRK)-1:0] free_trk
);

  localparam TRK_W = $clog2(N_TRK);
  localparam SET_W = $clog2(SF_SETS);
  localparam STAGES = `GHA_SF_LOCK_STAGES;
  localparam BANK_W = `GHA_SF_BANK_W;
  localparam AGE_W = 3;
  localparam [AGE_W-1:0] DECIDE_AGE = 4;
  localparam [AGE_W-1:0] BUDGET = 5;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // start of a watch
  // The answer's last-answer test and the head's fields are read from the tracker's registers, so a
  // delay anywhere between the port and the op still counts from the port cycle.
  wire [TRK_W-1:0] head = s_rsp_htid[TRK_W-1:0];
  wire head_ok = s_rsp_htid < N_TRK;
  wire last_answer = s_rsp_valid && head_ok &&
      ((s_rsp_opcode == `GHA_RSP_COMP_ACK && ack_armed[head]) ||
       (s_rsp_opcode == `GHA_RSP_SNP_RESP && snp_armed[head]));
  wire raise = last_answer && ack_exp[head] && has_next[head] && !hf_queue_valid;
  wire [TRK_W-1:0] successor = next_flat[head*TRK_W+:TRK_W];
  wire [SET_W-1:0] head_set = set_flat[head*SET_W+:SET_W];

  reg set_clear;
  integer stage;
  always @(*) begin
    set_clear = 1'b1;
    for (stage = 0; stage < STAGES; stage = stage + 1) begin
      if (pipe_set_valid[stage] && pipe_set[stage*SET_W+:SET_W] == head_set) set_clear = 1'b0;
    end
  end

  wire can_issue = set_clear && issue_bank_ok[head_set[BANK_W-1:0]] && !walk_turn;
  wire start = raise && can_issue;

  // path state in the cycle of the successor's decision
  wire snoop_path_free = !snp_cur_valid && !snp_rd_pending && snp_queue_empty && snp_credit_any;
  wire read_path_free = ar_queue_empty && !ar_fetch_valid && ar_free && rd_slot_free;

  // one watch a successor, from the answer to its first snoop or AR or its free
  reg [N_TRK-1:0] open_reg;
  reg [AGE_W-1:0] age_reg[N_TRK];
  reg [N_TRK-1:0] snoop_free_reg;
  reg [N_TRK-1:0] read_free_reg;
  longint start_cycle[N_TRK];
  longint cycle;

  wire [TRK_W-1:0] snoop_trk = m_snp_htid[TRK_W-1:0];
  wire [TRK_W-1:0] read_trk = m_axi_arid[TRK_W-1:0];
  wire snoop_hit = m_snp_valid && open_reg[snoop_trk];
  wire read_hit = m_axi_arvalid && open_reg[read_trk];

  wire snoop_met = snoop_hit && age_reg[snoop_trk] <= BUDGET;
  wire snoop_late = snoop_hit && age_reg[snoop_trk] > BUDGET && snoop_free_reg[snoop_trk];

  // A snoop and an AR of one successor in the same cycle count as one first message.
  wire read_alone = read_hit && !(snoop_hit && snoop_trk == read_trk);
  wire read_met = read_hit && age_reg[read_trk] <= BUDGET;
  wire read_late = read_hit && age_reg[read_trk] > BUDGET && read_free_reg[read_trk];

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // counts for the log
  longint raised_count;
  longint checked_count;
  longint met_count;
  longint excused_count;
  longint none_count;
  longint late_count;

  // Every register below takes one write a cycle, each bit from one statement.
  reg [N_TRK-1:0] open_next;
  always @(*) begin
    for (int trk = 0; trk < N_TRK; trk++) begin
      open_next[trk] = open_reg[trk];
      if ((snoop_hit && snoop_trk == trk) || (read_hit && read_trk == trk) || (free_valid && free_trk == trk))
        open_next[trk] = 1'b0;
      if (start && successor == trk) open_next[trk] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) open_reg <= '0;
    else open_reg <= open_next;
  end

  always @(posedge clk) begin
    for (int trk = 0; trk < N_TRK; trk++) begin
      if (start && successor == trk) begin
        age_reg[trk] <= 1;
        start_cycle[trk] <= cycle;
      end else if (open_reg[trk] && age_reg[trk] <= BUDGET) begin
        age_reg[trk] <= age_reg[trk] + 1'b1;
      end
      if (open_reg[trk] && age_reg[trk] == DECIDE_AGE) begin
        snoop_free_reg[trk] <= snoop_path_free;
        read_free_reg[trk]  <= read_path_free;
      end
    end
  end

  wire snoop_counted_late = snoop_late || (read_hit && read_trk == snoop_trk && read_late);
  wire freed_silent = free_valid && open_reg[free_trk] && !(snoop_hit && snoop_trk == free_trk) &&
      !(read_hit && read_trk == free_trk);

  always @(posedge clk) begin
    if (rst_n) begin
      raised_count <= raised_count + raise;
      checked_count <= checked_count + start;
      met_count <= met_count + (snoop_met ? 1 : 0) + (read_alone && read_met ? 1 : 0);
      late_count <= late_count + (snoop_hit && !snoop_met && snoop_counted_late ? 1 : 0) +
          (read_alone && read_late ? 1 : 0);
      excused_count <= excused_count + (snoop_hit && !snoop_met && !snoop_counted_late ? 1 : 0) +
          (read_alone && !read_met && !read_late ? 1 : 0);
      none_count <= none_count + freed_silent;
    end
  end

  initial begin
    raised_count = 0;
    checked_count = 0;
    met_count = 0;
    excused_count = 0;
    none_count = 0;
    late_count = 0;
  end

  a_handoff_snoop :
  assert property (!snoop_late)
  else
    $error(
        "handoff budget: successor %0d, answer in cycle %0d, expected its snoop by cycle %0d, seen in cycle %0d",
        $sampled(
            snoop_trk
        ),
        $sampled(
            start_cycle[snoop_trk]
        ),
        $sampled(
            start_cycle[snoop_trk]
        ) + BUDGET,
        $sampled(
            cycle
        )
    );

  a_handoff_read :
  assert property (!read_late)
  else
    $error(
        "handoff budget: successor %0d, answer in cycle %0d, expected its AR by cycle %0d, seen in cycle %0d",
        $sampled(
            read_trk
        ),
        $sampled(
            start_cycle[read_trk]
        ),
        $sampled(
            start_cycle[read_trk]
        ) + BUDGET,
        $sampled(
            cycle
        )
    );

  c_handoff_met :
  cover property (snoop_met || read_met);

  final begin
    $display(
        "handoff budget: %0d handoffs raised by an answer, %0d watched, %0d met, %0d late, %0d excused, %0d without snoop or AR",
        raised_count, checked_count, met_count, late_count, excused_count, none_count);
  end

endmodule
