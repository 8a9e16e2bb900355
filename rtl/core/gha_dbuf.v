// Data buffer with one line slot a tracker and the partial-write merge
`include "gha_defs.vh"

// Each slot is split over two 1R1W banks, beat 0 and beat 1. A mesh beat is
// decoded in the cycle after the port and written in the next, ahead of any
// AXI R beat for that bank. A beat that must be combined with bytes already in
// its slot (the requester's WrData and an owner's SnpRespData, in either order)
// goes to a small merge queue instead, which reads the stored beat, overlays it
// byte by byte and writes it back, and holds that beat's credit until then. Only
// the WrData of a WriteUniquePtl brings byte enables. We note at allocation which
// trackers serve one and take every other WrData as a full line. An atomic's WrData
// is its operand, which goes through the merge queue into an operand RAM, and the
// atomic itself runs in gha_dbuf_exec on the slot's beat and that operand. A
// WriteUniquePtl with a stash also reads memory, and its R beats fill only the
// bytes that neither message has written.
module gha_dbuf #(
    parameter N_REQ = 16,
    parameter N_TRK = 128
) (
    input wire clk,
    input wire rst_n,

    // mesh data port
    input wire s_dat_valid,
    input wire [`GHA_DAT_OP_W-1:0] s_dat_opcode,
    input wire [`GHA_NODE_W-1:0] s_dat_src,
    input wire [`GHA_HTID_W-1:0] s_dat_htid,
    input wire s_dat_beat,
    input wire [`GHA_DATA_W-1:0] s_dat_data,
    input wire [`GHA_BE_W-1:0] s_dat_be,
    input wire s_dat_poison,
    output wire s_dat_crd_rtn,
    input wire sweep_done,

    // AXI R beats
    input wire r_wr_valid,
    input wire [$clog2(N_TRK)-1:0] r_wr_trk,
    input wire r_wr_beat,
    input wire [`GHA_DATA_W-1:0] r_wr_data,
    input wire r_wr_poison,
    output wire r_wr_ready,

    // slot state from the trackers
    input wire alloc_valid,
    input wire [$clog2(N_TRK)-1:0] alloc_trk,
    input wire alloc_partial,
    input wire alloc_atomic,
    input wire alloc_stash,
    input wire slot_clear_valid,
    input wire [$clog2(N_TRK)-1:0] slot_clear_trk,
    input wire slot_reset_valid,
    input wire [$clog2(N_TRK)-1:0] slot_reset_trk,
    input wire [N_TRK-1:0] expect_wrdata,
    input wire [N_TRK-1:0] expect_snpdata,

    // both beats of a message written
    output wire wrdata_done_valid,
    output wire [$clog2(N_TRK)-1:0] wrdata_done_trk,
    output wire snpdata_done_valid,
    output wire [$clog2(N_TRK)-1:0] snpdata_done_trk,
    output wire dat_poison,

    // read client A, CompData
    input wire rda_valid,
    input wire [$clog2(N_TRK)-1:0] rda_trk,
    input wire rda_beat,
    output wire rda_ready,
    output wire [`GHA_DATA_W-1:0] rda_data,
    output wire rda_poison,
    output wire rda_poison_any,
    output wire rda_data_valid,

    // read client B, AXI W
    input wire rdb_valid,
    input wire [$clog2(N_TRK)-1:0] rdb_trk,
    input wire rdb_beat,
    output wire rdb_ready,
    output wire [`GHA_DATA_W-1:0] rdb_data,
    output wire [`GHA_BE_W-1:0] rdb_strb,
    output wire rdb_data_valid,

    // atomic execute
    input wire ex_valid,
    output wire ex_ready,
    input wire [$clog2(N_TRK)-1:0] ex_trk,
    input wire [`GHA_REQ_OP_W-1:0] ex_opcode,
    input wire [`GHA_ATOP_W-1:0] ex_atomic_op,
    input wire [`GHA_ATSIZE_W-1:0] ex_size,
    input wire [5:0] ex_offset,
    input wire ex_keep,
    input wire ex_pass,
    input wire [$clog2(N_TRK)-1:0] ex_pass_trk,
    output wire ex_done_valid,
    output wire [$clog2(N_TRK)-1:0] ex_done_trk,
    output wire ex_done_err,
    output wire ex_done_dirty,
    output wire ex_done_failed,

    // error log
    output wire err_valid,
    output wire [`GHA_ERRC_W-1:0] err_class,
    output wire [$clog2(N_REQ)-1:0] err_src,
    output wire [`GHA_LINE_W-1:0] err_line
);

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);
  localparam HTID_W = `GHA_HTID_W;
  localparam DATA_W = `GHA_DATA_W;
  localparam BE_W = `GHA_BE_W;
  localparam BEATS = 2;
  localparam IDX_W = TRK_W + 1;
  localparam CRD_W = `GHA_CRD_CNT_W;
  localparam [CRD_W-1:0] DAT_CREDITS = `GHA_DAT_IN_CREDITS;
  localparam [HTID_W:0] HTID_LIMIT = N_TRK[HTID_W:0];
  localparam MERGE_DEPTH = `GHA_DAT_IN_CREDITS;

  // message kinds
  localparam KIND_WR = 1'b0;
  localparam KIND_SNP = 1'b1;

  // merge queue entry
  localparam M_DATA_LSB = 0;
  localparam M_KEEP_LSB = M_DATA_LSB + DATA_W;
  localparam M_POISON_BIT = M_KEEP_LSB + BE_W;
  localparam M_KIND_BIT = M_POISON_BIT + 1;
  localparam M_BEAT_BIT = M_KIND_BIT + 1;
  localparam M_OPERAND_BIT = M_BEAT_BIT + 1;
  localparam M_SLOT_LSB = M_OPERAND_BIT + 1;
  localparam M_ENTRY_W = M_SLOT_LSB + TRK_W;

  // merge states
  localparam [1:0] MERGE_IDLE = 2'd0;
  localparam [1:0] MERGE_READ = 2'd1;
  localparam [1:0] MERGE_WRITE = 2'd2;

  // input register
  reg in_valid_reg;
  reg [`GHA_DAT_OP_W-1:0] in_opcode_reg;
  reg [`GHA_NODE_W-1:0] in_src_reg;
  reg [HTID_W-1:0] in_htid_reg;
  reg in_beat_reg;
  reg [DATA_W-1:0] in_data_reg;
  reg [BE_W-1:0] in_be_reg;
  reg in_poison_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_dat_valid;
    end
  end

  always @(posedge clk) begin
    if (s_dat_valid) begin
      in_opcode_reg <= s_dat_opcode;
      in_src_reg <= s_dat_src;
      in_htid_reg <= s_dat_htid;
      in_beat_reg <= s_dat_beat;
      in_data_reg <= s_dat_data;
      in_be_reg <= s_dat_be;
      in_poison_reg <= s_dat_poison;
    end
  end

  // slot state, in flops
  reg [N_TRK*BEATS-1:0] seen_wr_reg;
  reg [N_TRK*BEATS-1:0] seen_snp_reg;
  reg [N_TRK*BEATS-1:0] written_wr_reg;
  reg [N_TRK*BEATS-1:0] written_snp_reg;
  reg [N_TRK*BEATS-1:0] full_reg;
  reg [N_TRK*BEATS-1:0] beat_poison_reg;
  reg [N_TRK-1:0] msg_poison_wr_reg;
  reg [N_TRK-1:0] msg_poison_snp_reg;
  reg [N_TRK*BEATS*BE_W-1:0] mask_reg;
  reg [N_TRK*BEATS-1:0] whole_wr_reg;
  reg [N_TRK-1:0] partial_reg;
  reg [N_TRK-1:0] atomic_reg;
  reg [N_TRK-1:0] stash_reg;
  reg [N_TRK-1:0] operand_beat_reg;
  reg [N_TRK-1:0] dirty_reg;
  reg [N_TRK-1:0] failed_reg;

  // execute unit outputs used ahead of its instance
  wire [1:0] ex_rd_bank;
  wire ex_rd_operand;
  wire [1:0] ex_wr_bank;
  wire [TRK_W-1:0] ex_wr_trk;
  wire [DATA_W-1:0] ex_wr_data[0:BEATS-1];
  wire [1:0] ex_wr_bank_next;
  wire ex_pass_valid;
  wire [1:0] ex_pass_poison;
  wire ex_pass_dirty;
  wire ex_pass_failed;
  wire ex_old_wr_valid;
  wire [TRK_W-1:0] ex_old_wr_trk;
  wire [DATA_W-1:0] ex_old_wr_data;

  // An offered execute keeps the other clients off its banks and off the operand RAM whether or
  // not it is taken, so that their ready signals never wait for the execute's own checks.
  wire [1:0] ex_claim = {ex_offset[5] || ex_pass, !ex_offset[5] || ex_pass} & {2{ex_valid}};

  // decode
  wire [TRK_W-1:0] dec_slot = in_htid_reg[TRK_W-1:0];
  wire [IDX_W-1:0] dec_idx = {dec_slot, in_beat_reg};
  wire dec_in_range = ({1'b0, in_htid_reg} < HTID_LIMIT);
  wire dec_is_wr = (in_opcode_reg == `GHA_DAT_WR_DATA);
  wire dec_is_snp = (in_opcode_reg == `GHA_DAT_SNP_RESP_DATA);
  wire [BE_W-1:0] dec_mask = mask_reg[{dec_idx, {$clog2(BE_W) {1'b0}}}+:BE_W];
  wire dec_expect = dec_is_wr ? expect_wrdata[dec_slot] : expect_snpdata[dec_slot];
  wire dec_seen = dec_is_wr ? seen_wr_reg[dec_idx] : seen_snp_reg[dec_idx];
  wire dec_take = in_valid_reg && dec_in_range && (dec_is_wr || dec_is_snp) && dec_expect && !dec_seen;
  wire dec_drop = in_valid_reg && !dec_take;
  wire dec_operand = dec_take && dec_is_wr && atomic_reg[dec_slot];

  wire [BE_W-1:0] dec_be = partial_reg[dec_slot] ? in_be_reg : {BE_W{1'b1}};

  // A beat that would meet an atomic's write in its bank goes round through the merge queue,
  // since the direct stage cannot wait. A WrData beat without byte enables stays direct and
  // loses the bank instead, because its SnpRespData would go direct too and could overtake it.
  wire dec_empty_wr = dec_is_wr && partial_reg[dec_slot] && (in_be_reg == {BE_W{1'b0}});
  // Owner data of a stash slot queues behind an R beat already taken, which may still wait to
  // be merged, so that the R beat can never overwrite it.
  wire dec_snp_merge = (dec_mask != {BE_W{1'b0}}) || (stash_reg[dec_slot] && full_reg[dec_idx]);
  wire dec_merge = dec_take && ((dec_is_wr ? full_reg[dec_idx] : dec_snp_merge) ||
      dec_operand || (ex_wr_bank_next[in_beat_reg] && !dec_empty_wr));
  wire dec_direct = dec_take && !dec_merge;
  wire dec_kind = dec_is_snp ? KIND_SNP : KIND_WR;
  wire [BE_W-1:0] dec_keep = dec_operand ? {BE_W{1'b1}} : dec_is_wr ? dec_be : ~dec_mask;

  // direct write stage
  reg c_valid_reg;
  reg [TRK_W-1:0] c_slot_reg;
  reg c_beat_reg;
  reg c_kind_reg;
  reg c_poison_reg;
  reg [DATA_W-1:0] c_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= dec_direct;
    end
  end

  always @(posedge clk) begin
    if (dec_direct) begin
      c_slot_reg   <= dec_slot;
      c_beat_reg   <= in_beat_reg;
      c_kind_reg   <= dec_kind;
      c_poison_reg <= in_poison_reg;
      c_data_reg   <= in_data_reg;
    end
  end

  wire [IDX_W-1:0] c_idx = {c_slot_reg, c_beat_reg};
  wire [IDX_W-1:0] c_other_idx = {c_slot_reg, ~c_beat_reg};
  wire c_done = c_kind_reg ? written_snp_reg[c_other_idx] : written_wr_reg[c_other_idx];

  // merge queue
  wire [M_ENTRY_W-1:0] merge_push_data = {
    dec_slot, dec_operand, in_beat_reg, dec_kind, in_poison_reg, dec_keep, in_data_reg
  };
  wire [M_ENTRY_W-1:0] merge_head;
  wire merge_empty;
  wire merge_full;
  wire [$clog2(MERGE_DEPTH+1)-1:0] merge_count;
  wire merge_wr_fire;
  wire merge_pop;

  gha_fifo #(
      .WIDTH(M_ENTRY_W),
      .DEPTH(MERGE_DEPTH)
  ) u_merge_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dec_merge),
      .push_data(merge_push_data),
      .pop      (merge_pop),
      .pop_data (merge_head),
      .empty    (merge_empty),
      .full     (merge_full),
      .count    (merge_count)
  );

  wire [TRK_W-1:0] head_slot = merge_head[M_SLOT_LSB+:TRK_W];
  wire head_beat = merge_head[M_BEAT_BIT];
  wire head_operand = merge_head[M_OPERAND_BIT];
  wire [BE_W-1:0] m_keep = merge_head[M_KEEP_LSB+:BE_W];

  // The head stays put until its write, so we hold its control fields from the read on. That
  // keeps the queue's read multiplexer off the written flags and the write arbitration.
  reg [TRK_W-1:0] m_slot_reg;
  reg m_beat_reg;
  reg m_kind_reg;
  reg m_poison_reg;
  reg m_operand_reg;
  reg m_from_r_reg;
  wire [TRK_W-1:0] m_slot = m_slot_reg;
  wire m_beat = m_beat_reg;
  wire m_kind = m_kind_reg;
  wire m_poison = m_poison_reg;
  wire [DATA_W-1:0] m_data = merge_head[M_DATA_LSB+:DATA_W];
  wire [IDX_W-1:0] m_idx = {m_slot, m_beat};
  wire [IDX_W-1:0] m_other_idx = {m_slot, ~m_beat};
  wire m_done = !m_from_r_reg &&
      (m_operand_reg || (m_kind ? written_snp_reg[m_other_idx] : written_wr_reg[m_other_idx]));

  reg [1:0] merge_state_reg;
  reg [DATA_W-1:0] merged_reg;
  wire [DATA_W-1:0] bank_rd_data[0:BEATS-1];
  wire [DATA_W-1:0] merge_stored = bank_rd_data[m_beat];

  // R beat of a stash slot waiting to be merged, taken ahead of the queue
  reg rm_valid_reg;
  reg [TRK_W-1:0] rm_slot_reg;
  reg rm_beat_reg;
  reg [DATA_W-1:0] rm_data_reg;

  wire [TRK_W-1:0] src_slot = rm_valid_reg ? rm_slot_reg : head_slot;
  wire src_beat = rm_valid_reg ? rm_beat_reg : head_beat;
  wire src_operand = !rm_valid_reg && head_operand;
  wire merge_rd = (merge_state_reg == MERGE_IDLE) && (rm_valid_reg || !merge_empty) &&
      (src_operand || !ex_claim[src_beat]);

  // The merge write gives way to a direct write of the same bank or slot, and
  // to one that completes a message when the merge would too, so that at most
  // one done report leaves a cycle and the written flags see one update a slot.
  // An operand waits for the old-value write of an atomic, and a slot beat for an atomic's
  // write to its bank.
  wire merge_ex_busy = m_operand_reg ? ex_old_wr_valid : ex_wr_bank[m_beat];
  assign merge_wr_fire = (merge_state_reg == MERGE_WRITE) &&
      !(c_valid_reg && ((c_beat_reg == m_beat) || (c_slot_reg == m_slot) || (c_done && m_done))) &&
      !merge_ex_busy;
  assign merge_pop = merge_wr_fire && !m_from_r_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      merge_state_reg <= MERGE_IDLE;
    end else begin
      case (merge_state_reg)
        MERGE_IDLE: begin
          if (merge_rd) begin
            merge_state_reg <= MERGE_READ;
          end
        end
        MERGE_READ: begin
          merge_state_reg <= MERGE_WRITE;
        end
        MERGE_WRITE: begin
          if (merge_wr_fire) begin
            merge_state_reg <= MERGE_IDLE;
          end
        end
        default: begin
          merge_state_reg <= MERGE_IDLE;
        end
      endcase
    end
  end

  // An R beat keeps only the bytes that no message of its slot has brought so far. Those that
  // come later are queued behind it and overwrite it. It looks up the requester's mask through
  // client B's multiplexer, which gives way to it for that cycle, because a second multiplexer
  // over every beat of every slot would be as large as that one.
  wire r_merge_mask = (merge_state_reg == MERGE_READ) && m_from_r_reg;
  wire [IDX_W-1:0] mask_idx = r_merge_mask ? m_idx : {rdb_trk, rdb_beat};
  wire [BE_W-1:0] shared_mask = mask_reg[{mask_idx, {$clog2(BE_W) {1'b0}}}+:BE_W];
  wire [BE_W-1:0] rm_keep = ~(shared_mask | {BE_W{seen_snp_reg[m_idx]}});
  wire [BE_W-1:0] overlay_keep = m_from_r_reg ? rm_keep : m_keep;
  wire [DATA_W-1:0] overlay_data = m_from_r_reg ? rm_data_reg : m_data;

  // byte overlay
  integer byte_index;
  reg [DATA_W-1:0] merged_next;
  always @(*) begin
    for (byte_index = 0; byte_index < BE_W; byte_index = byte_index + 1) begin
      merged_next[byte_index*8+:8] = overlay_keep[byte_index] ?
          overlay_data[byte_index*8+:8] : merge_stored[byte_index*8+:8];
    end
  end

  always @(posedge clk) begin
    if (merge_rd) begin
      m_slot_reg <= src_slot;
      m_beat_reg <= src_beat;
      m_kind_reg <= merge_head[M_KIND_BIT];
      m_poison_reg <= merge_head[M_POISON_BIT];
      m_operand_reg <= src_operand;
      m_from_r_reg <= rm_valid_reg;
    end
    if (merge_state_reg == MERGE_READ) begin
      merged_reg <= merged_next;
    end
  end

  // A stash slot's R beat also waits while another is held for the merge, and while a mesh
  // beat of its own slot and beat sits in the decode, which could still go to the direct stage
  // and overwrite it there.
  wire r_stash = stash_reg[r_wr_trk];
  wire r_meets_dec = in_valid_reg && (dec_slot == r_wr_trk) && (in_beat_reg == r_wr_beat);
  wire r_stash_wait = r_stash && (rm_valid_reg || r_meets_dec);

  // R beats wait for a mesh or merge write to their bank
  wire r_bank_busy = (c_valid_reg && (c_beat_reg == r_wr_beat)) ||
      (merge_wr_fire && !m_operand_reg && (m_beat == r_wr_beat)) || ex_wr_bank[r_wr_beat];
  wire r_blocked = r_bank_busy || r_stash_wait;
  wire r_fire = r_wr_valid && !r_blocked;

  // The poison flags of the other slots take the R beat without the stash wait, which is always
  // clear for them. That keeps the stash lookup off their wide enable.
  wire r_fire_plain = r_wr_valid && !r_bank_busy;
  wire [IDX_W-1:0] r_idx = {r_wr_trk, r_wr_beat};

  // A stash slot's R beat is written whole while its beat has no mesh data yet, and otherwise
  // merged under that data.
  wire r_to_merge = r_stash && (seen_wr_reg[r_idx] || seen_snp_reg[r_idx]);

  always @(posedge clk) begin
    if (!rst_n) begin
      rm_valid_reg <= 1'b0;
    end else if (r_fire && r_to_merge) begin
      rm_valid_reg <= 1'b1;
    end else if (merge_wr_fire && m_from_r_reg) begin
      rm_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (r_fire && r_to_merge) begin
      rm_slot_reg <= r_wr_trk;
      rm_beat_reg <= r_wr_beat;
      rm_data_reg <= r_wr_data;
    end
  end

  // Owner data of an atomic's line stays over the memory beat, whichever came first.
  wire r_under_snp = atomic_reg[r_wr_trk] && seen_snp_reg[r_idx];
  assign r_wr_ready = !r_blocked;

  // Neither client reads a slot whose R beat is still held for the merge.
  wire rda_held = rm_valid_reg && (rm_slot_reg == rda_trk);
  wire rdb_held = rm_valid_reg && (rm_slot_reg == rdb_trk);

  // banks and read arbitration
  wire rda_atomic = atomic_reg[rda_trk];
  reg [BEATS-1:0] prio_b_reg;
  wire [BEATS-1:0] a_grant;
  wire [BEATS-1:0] b_grant;

  genvar bank;
  generate
    for (bank = 0; bank < BEATS; bank = bank + 1) begin : g_bank
      localparam [0:0] BANK_ID = bank;

      wire e_hit = ex_wr_bank[bank];
      wire c_hit = c_valid_reg && (c_beat_reg == BANK_ID);
      wire m_hit = merge_wr_fire && !m_operand_reg && (m_beat == BANK_ID);
      wire r_hit = r_fire && !r_under_snp && !r_to_merge && (r_wr_beat == BANK_ID);
      wire wr_en = e_hit || c_hit || m_hit || r_hit;
      wire [TRK_W-1:0] wr_addr = e_hit ? ex_wr_trk : c_hit ? c_slot_reg : m_hit ? m_slot : r_wr_trk;
      wire [DATA_W-1:0] wr_data = e_hit ? ex_wr_data[bank] : c_hit ? c_data_reg :
          m_hit ? merged_reg : r_wr_data;

      // An execute reads ahead of every other client. Client A reads the bank for an atomic
      // tracker too, and takes the old value from the operand RAM read alongside.
      wire e_rd = ex_rd_bank[bank];
      wire m_rd = merge_rd && !src_operand && (src_beat == BANK_ID);
      wire a_req = rda_valid && !ex_valid && !rda_held && (rda_beat == BANK_ID);
      wire b_req = rdb_valid && !rdb_held && !r_merge_mask && (rdb_beat == BANK_ID);
      assign a_grant[bank] = a_req && !m_rd && (!b_req || !prio_b_reg[bank]);
      assign b_grant[bank] = b_req && !ex_claim[bank] && !m_rd && (!a_req || prio_b_reg[bank]);
      wire rd_en = e_rd || m_rd || a_grant[bank] || b_grant[bank];
      wire [TRK_W-1:0] rd_addr = e_rd ? ex_trk : m_rd ? src_slot : a_grant[bank] ? rda_trk : rdb_trk;

      // client A and B take turns on a conflict
      always @(posedge clk) begin
        if (!rst_n) begin
          prio_b_reg[bank] <= 1'b0;
        end else if (a_grant[bank] && b_req) begin
          prio_b_reg[bank] <= 1'b1;
        end else if (b_grant[bank] && a_req) begin
          prio_b_reg[bank] <= 1'b0;
        end
      end

      gha_ram_1r1w #(
          .DEPTH(N_TRK),
          .WIDTH(DATA_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(bank_rd_data[bank])
      );
    end
  endgenerate

  // operand RAM: operands in through the merge queue, old values from the execute unit
  wire operand_wr_en = ex_old_wr_valid || (merge_wr_fire && m_operand_reg);
  wire [TRK_W-1:0] operand_wr_addr = ex_old_wr_valid ? ex_old_wr_trk : m_slot;
  wire [DATA_W-1:0] operand_wr_data = ex_old_wr_valid ? ex_old_wr_data : merged_reg;
  wire operand_rd_a = rda_valid && rda_ready && rda_atomic;
  wire operand_rd_en = ex_rd_operand || operand_rd_a;
  wire [TRK_W-1:0] operand_rd_addr = ex_rd_operand ? ex_trk : rda_trk;
  wire [DATA_W-1:0] operand_rd_data;

  gha_ram_1r1w #(
      .DEPTH(N_TRK),
      .WIDTH(DATA_W)
  ) u_operand_ram (
      .clk    (clk),
      .wr_en  (operand_wr_en),
      .wr_addr(operand_wr_addr),
      .wr_data(operand_wr_data),
      .rd_en  (operand_rd_en),
      .rd_addr(operand_rd_addr),
      .rd_data(operand_rd_data)
  );

  assign rda_ready = |a_grant;
  assign rdb_ready = |b_grant;

  // slot state update
  reg [N_TRK*BEATS-1:0] seen_wr_next;
  reg [N_TRK*BEATS-1:0] seen_snp_next;
  reg [N_TRK*BEATS-1:0] written_wr_next;
  reg [N_TRK*BEATS-1:0] written_snp_next;
  reg [N_TRK*BEATS-1:0] full_next;
  reg [N_TRK*BEATS-1:0] beat_poison_next;
  reg [N_TRK-1:0] msg_poison_wr_next;
  reg [N_TRK-1:0] msg_poison_snp_next;
  reg [N_TRK*BEATS*BE_W-1:0] mask_next;
  reg [N_TRK*BEATS-1:0] whole_wr_next;
  reg [N_TRK-1:0] operand_beat_next;
  reg [N_TRK-1:0] dirty_next;
  reg [N_TRK-1:0] failed_next;
  integer slot;
  integer entry;

  always @(*) begin
    seen_wr_next = seen_wr_reg;
    seen_snp_next = seen_snp_reg;
    written_wr_next = written_wr_reg;
    written_snp_next = written_snp_reg;
    full_next = full_reg;
    beat_poison_next = beat_poison_reg;
    msg_poison_wr_next = msg_poison_wr_reg;
    msg_poison_snp_next = msg_poison_snp_reg;
    mask_next = mask_reg;
    whole_wr_next = whole_wr_reg;
    operand_beat_next = operand_beat_reg;
    dirty_next = dirty_reg;
    failed_next = failed_reg;

    // beat accepted, an operand closing both beats of its slot to WrData
    if (dec_take && dec_is_wr) begin
      seen_wr_next[dec_idx] = 1'b1;
      msg_poison_wr_next[dec_slot] = msg_poison_wr_reg[dec_slot] | in_poison_reg;
      if (dec_operand) begin
        seen_wr_next[{dec_slot, ~in_beat_reg}] = 1'b1;
        operand_beat_next[dec_slot] = in_beat_reg;
      end else begin
        mask_next[{dec_idx, {$clog2(BE_W) {1'b0}}}+:BE_W] = dec_be;
        whole_wr_next[dec_idx] = (dec_be == {BE_W{1'b1}});
      end
    end
    if (dec_take && dec_is_snp) begin
      seen_snp_next[dec_idx] = 1'b1;
      full_next[dec_idx] = 1'b1;
      msg_poison_snp_next[dec_slot] = msg_poison_snp_reg[dec_slot] | in_poison_reg;
    end

    // beats written
    if (c_valid_reg) begin
      beat_poison_next[c_idx] = c_poison_reg | (stash_reg[c_slot_reg] & beat_poison_reg[c_idx]);
      if (c_kind_reg == KIND_SNP) begin
        written_snp_next[c_idx] = 1'b1;
      end else begin
        written_wr_next[c_idx] = 1'b1;
      end
    end
    if (merge_wr_fire && !m_operand_reg && !m_from_r_reg) begin
      beat_poison_next[m_idx] = beat_poison_reg[m_idx] | m_poison;
      if (m_kind == KIND_SNP) begin
        written_snp_next[m_idx] = 1'b1;
      end else begin
        written_wr_next[m_idx] = 1'b1;
      end
    end
    if (r_fire) begin
      full_next[r_idx] = 1'b1;
    end

    // Each entry checks its own owner data, which keeps the R index off the flag's select. A
    // stash slot keeps the poison of its messages alone, and its failed read is applied per
    // byte when the slot is read.
    for (entry = 0; entry < N_TRK * BEATS; entry = entry + 1) begin
      if (r_fire_plain && (r_idx == entry[IDX_W-1:0]) && !stash_reg[entry/BEATS] &&
          !(atomic_reg[entry/BEATS] && seen_snp_reg[entry])) begin
        beat_poison_next[entry] = r_wr_poison;
      end
    end

    // A failed read is noted as soon as its beat is offered, which keeps it off the late R ready.
    // Nothing reads the flag before both beats are in.
    if (r_wr_valid && r_wr_poison) begin
      failed_next[r_wr_trk] = 1'b1;
    end

    // line passed to the successor's slot
    if (ex_pass_valid) begin
      full_next[ex_wr_trk*BEATS+:BEATS] = {BEATS{1'b1}};
      beat_poison_next[ex_wr_trk*BEATS+:BEATS] = ex_pass_poison;
      dirty_next[ex_wr_trk] = ex_pass_dirty;
      failed_next[ex_wr_trk] = ex_pass_failed;
    end

    // slot cleared between trackers, and after a wildcard broadcast whose request is retried
    for (slot = 0; slot < N_TRK; slot = slot + 1) begin
      if ((slot_clear_valid && (slot_clear_trk == slot[TRK_W-1:0])) ||
          (slot_reset_valid && (slot_reset_trk == slot[TRK_W-1:0]))) begin
        seen_wr_next[slot*BEATS+:BEATS] = {BEATS{1'b0}};
        seen_snp_next[slot*BEATS+:BEATS] = {BEATS{1'b0}};
        written_wr_next[slot*BEATS+:BEATS] = {BEATS{1'b0}};
        written_snp_next[slot*BEATS+:BEATS] = {BEATS{1'b0}};
        full_next[slot*BEATS+:BEATS] = {BEATS{1'b0}};
        beat_poison_next[slot*BEATS+:BEATS] = {BEATS{1'b0}};
        msg_poison_wr_next[slot] = 1'b0;
        msg_poison_snp_next[slot] = 1'b0;
        mask_next[slot*BEATS*BE_W+:BEATS*BE_W] = {(BEATS * BE_W) {1'b0}};
        whole_wr_next[slot*BEATS+:BEATS] = {BEATS{1'b0}};
        dirty_next[slot] = 1'b0;
        failed_next[slot] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_wr_reg <= {(N_TRK * BEATS) {1'b0}};
      seen_snp_reg <= {(N_TRK * BEATS) {1'b0}};
      written_wr_reg <= {(N_TRK * BEATS) {1'b0}};
      written_snp_reg <= {(N_TRK * BEATS) {1'b0}};
      full_reg <= {(N_TRK * BEATS) {1'b0}};
      beat_poison_reg <= {(N_TRK * BEATS) {1'b0}};
      msg_poison_wr_reg <= {N_TRK{1'b0}};
      msg_poison_snp_reg <= {N_TRK{1'b0}};
      mask_reg <= {(N_TRK * BEATS * BE_W) {1'b0}};
      whole_wr_reg <= {(N_TRK * BEATS) {1'b0}};
      dirty_reg <= {N_TRK{1'b0}};
      failed_reg <= {N_TRK{1'b0}};
    end else begin
      seen_wr_reg <= seen_wr_next;
      seen_snp_reg <= seen_snp_next;
      written_wr_reg <= written_wr_next;
      written_snp_reg <= written_snp_next;
      full_reg <= full_next;
      beat_poison_reg <= beat_poison_next;
      msg_poison_wr_reg <= msg_poison_wr_next;
      msg_poison_snp_reg <= msg_poison_snp_next;
      mask_reg <= mask_next;
      whole_wr_reg <= whole_wr_next;
      dirty_reg <= dirty_next;
      failed_reg <= failed_next;
    end
  end

  // the operand's beat is only read once its done report has left
  always @(posedge clk) begin
    operand_beat_reg <= operand_beat_next;
  end

  // WriteUniquePtl trackers, set at allocation. Recalls never take WrData, so
  // their allocation does not touch the flag.
  always @(posedge clk) begin
    if (!rst_n) begin
      partial_reg <= {N_TRK{1'b0}};
      atomic_reg  <= {N_TRK{1'b0}};
      stash_reg   <= {N_TRK{1'b0}};
    end else if (alloc_valid) begin
      partial_reg[alloc_trk] <= alloc_partial;
      atomic_reg[alloc_trk]  <= alloc_atomic;
      stash_reg[alloc_trk]   <= alloc_stash;
    end
  end

  // done reports
  reg wrdata_done_reg;
  reg snpdata_done_reg;
  reg [TRK_W-1:0] done_trk_reg;
  reg done_poison_reg;
  wire done_from_c = c_valid_reg && c_done;
  wire done_from_merge = merge_wr_fire && m_done;
  wire done_kind = done_from_c ? c_kind_reg : m_kind;
  wire [TRK_W-1:0] done_slot = done_from_c ? c_slot_reg : m_slot;

  // Poison of both candidates is looked up in parallel, so the written flags
  // only pick between them at the end.
  wire c_msg_poison = (c_kind_reg == KIND_SNP) ?
      msg_poison_snp_reg[c_slot_reg] : msg_poison_wr_reg[c_slot_reg];
  wire m_msg_poison = (m_kind == KIND_SNP) ? msg_poison_snp_reg[m_slot] : msg_poison_wr_reg[m_slot];
  wire done_poison = done_from_c ? c_msg_poison : m_msg_poison;

  always @(posedge clk) begin
    if (!rst_n) begin
      wrdata_done_reg  <= 1'b0;
      snpdata_done_reg <= 1'b0;
    end else begin
      wrdata_done_reg  <= (done_from_c || done_from_merge) && (done_kind == KIND_WR);
      snpdata_done_reg <= (done_from_c || done_from_merge) && (done_kind == KIND_SNP);
    end
  end

  always @(posedge clk) begin
    if (done_from_c || done_from_merge) begin
      done_trk_reg <= done_slot;
      done_poison_reg <= done_poison;
    end
  end

  assign wrdata_done_valid = wrdata_done_reg;
  assign wrdata_done_trk = done_trk_reg;
  assign snpdata_done_valid = snpdata_done_reg;
  assign snpdata_done_trk = done_trk_reg;
  assign dat_poison = done_poison_reg;

  // read results
  reg rda_data_valid_reg;
  reg rda_bank_reg;
  reg rda_poison_reg;
  reg rda_poison_any_reg;
  reg rda_operand_reg;
  reg rdb_data_valid_reg;
  reg rdb_bank_reg;
  reg [BE_W-1:0] rdb_strb_reg;
  wire [IDX_W-1:0] rdb_idx = {rdb_trk, rdb_beat};
  wire [BE_W-1:0] rdb_mask = shared_mask;

  // After a failed read a stash slot's beat is poisoned where it needed memory, and memory is
  // written with the requester's bytes and the owner's beats alone.
  wire [BEATS-1:0] rda_slot_whole = whole_wr_reg[rda_trk*BEATS+:BEATS];
  wire [BEATS-1:0] rda_slot_snp = seen_snp_reg[rda_trk*BEATS+:BEATS];
  wire rda_failed_stash = stash_reg[rda_trk] && failed_reg[rda_trk];
  wire [BEATS-1:0] rda_slot_poison;
  genvar poison_beat;
  generate
    for (poison_beat = 0; poison_beat < BEATS; poison_beat = poison_beat + 1) begin : g_poison
      wire needed_read = !rda_slot_snp[poison_beat] && !rda_slot_whole[poison_beat];
      assign rda_slot_poison[poison_beat] = beat_poison_reg[rda_trk*BEATS+poison_beat] ||
          (rda_failed_stash && needed_read);
    end
  endgenerate
  wire rdb_failed_stash = stash_reg[rdb_trk] && failed_reg[rdb_trk];

  always @(posedge clk) begin
    if (!rst_n) begin
      rda_data_valid_reg <= 1'b0;
      rdb_data_valid_reg <= 1'b0;
    end else begin
      rda_data_valid_reg <= rda_valid && rda_ready;
      rdb_data_valid_reg <= rdb_valid && rdb_ready;
    end
  end

  always @(posedge clk) begin
    if (rda_valid && rda_ready) begin
      rda_bank_reg <= rda_beat;
      rda_poison_reg <= rda_atomic ? (|rda_slot_poison) : rda_slot_poison[rda_beat];
      rda_poison_any_reg <= |rda_slot_poison;
      rda_operand_reg <= rda_atomic;
    end
    if (rdb_valid && rdb_ready) begin
      rdb_bank_reg <= rdb_beat;
      rdb_strb_reg <= (full_reg[rdb_idx] && !rdb_failed_stash) ? {BE_W{1'b1}} :
          (rdb_mask | {BE_W{seen_snp_reg[rdb_idx]}});
    end
  end

  assign rda_data_valid = rda_data_valid_reg;
  assign rda_data = rda_operand_reg ? operand_rd_data : bank_rd_data[rda_bank_reg];
  assign rda_poison = rda_poison_reg;
  assign rda_poison_any = rda_poison_any_reg;
  assign rdb_data_valid = rdb_data_valid_reg;
  assign rdb_data = bank_rd_data[rdb_bank_reg];
  assign rdb_strb = rdb_strb_reg;

  // eight credits after the sweep, then one for every beat that leaves
  reg crd_granted_reg;
  reg [CRD_W-1:0] crd_owed_reg;
  reg crd_rtn_reg;
  wire crd_grant = sweep_done && !crd_granted_reg;
  wire crd_pulse = (crd_owed_reg != {CRD_W{1'b0}});
  wire crd_from_dec = in_valid_reg && !dec_merge;
  wire [CRD_W-1:0] crd_owed_next = crd_owed_reg + (crd_grant ? DAT_CREDITS : {CRD_W{1'b0}}) +
      {{(CRD_W - 1) {1'b0}}, crd_from_dec} + {{(CRD_W - 1) {1'b0}}, merge_pop} -
      {{(CRD_W - 1) {1'b0}}, crd_pulse};

  always @(posedge clk) begin
    if (!rst_n) begin
      crd_granted_reg <= 1'b0;
      crd_owed_reg <= {CRD_W{1'b0}};
      crd_rtn_reg <= 1'b0;
    end else begin
      if (crd_grant) begin
        crd_granted_reg <= 1'b1;
      end
      crd_owed_reg <= crd_owed_next;
      crd_rtn_reg  <= crd_pulse;
    end
  end

  assign s_dat_crd_rtn = crd_rtn_reg;

  // verilator lint_off UNUSEDSIGNAL
  // The merge queue cannot fill while credits are kept, and only the bound
  // checker reads its flags. Node ids above REQ_W bits are zero in the small
  // build.
  wire unused_ok = &{1'b0, merge_full, merge_count, in_src_reg};
  // verilator lint_on UNUSEDSIGNAL

  // atomic execution
  // Owner data makes the whole line, so a failed memory read under it does not count.
  wire [BEATS-1:0] slot_written_snp = written_snp_reg[ex_trk*BEATS+:BEATS];
  wire slot_owner_data = |slot_written_snp;

  gha_dbuf_exec #(
      .N_TRK(N_TRK)
  ) u_exec (
      .clk            (clk),
      .rst_n          (rst_n),
      .ex_valid       (ex_valid),
      .ex_ready       (ex_ready),
      .ex_trk         (ex_trk),
      .ex_opcode      (ex_opcode),
      .ex_atomic_op   (ex_atomic_op),
      .ex_size        (ex_size),
      .ex_offset      (ex_offset),
      .ex_keep        (ex_keep),
      .ex_pass        (ex_pass),
      .ex_pass_trk    (ex_pass_trk),
      .slot_poison    (beat_poison_reg[ex_trk*BEATS+:BEATS]),
      .slot_dirty     (dirty_reg[ex_trk] || slot_owner_data),
      .slot_failed    (failed_reg[ex_trk] && !slot_owner_data),
      .operand_poison (msg_poison_wr_reg[ex_trk]),
      .operand_beat   (operand_beat_reg[ex_trk]),
      .rd_bank        (ex_rd_bank),
      .rd_operand     (ex_rd_operand),
      .bank0_rd_data  (bank_rd_data[0]),
      .bank1_rd_data  (bank_rd_data[1]),
      .operand_rd_data(operand_rd_data),
      .wr_bank        (ex_wr_bank),
      .wr_trk         (ex_wr_trk),
      .wr_data0       (ex_wr_data[0]),
      .wr_data1       (ex_wr_data[1]),
      .wr_bank_next   (ex_wr_bank_next),
      .pass_valid     (ex_pass_valid),
      .pass_poison    (ex_pass_poison),
      .pass_dirty     (ex_pass_dirty),
      .pass_failed    (ex_pass_failed),
      .old_wr_valid   (ex_old_wr_valid),
      .old_wr_trk     (ex_old_wr_trk),
      .old_wr_data    (ex_old_wr_data),
      .ex_done_valid  (ex_done_valid),
      .ex_done_trk    (ex_done_trk),
      .ex_done_err    (ex_done_err),
      .ex_done_dirty  (ex_done_dirty),
      .ex_done_failed (ex_done_failed)
  );

  // Unexpected data. The drop is known at the decode, one cycle after the port, and that cycle
  // is its error event, as for the other ports.
  assign err_valid = dec_drop;
  assign err_class = `GHA_ERRC_UNEXPECTED_DAT;
  assign err_src   = in_src_reg[REQ_W-1:0];
  assign err_line  = {`GHA_LINE_W{1'b0}};

endmodule
