// Unit testbench of the data buffer and its partial-write merge
`include "gha_defs.vh"

module tb_dbuf;

`ifdef GHA_LARGE
  parameter N_REQ = 16;
  parameter N_TRK = 128;
`else
  parameter N_REQ = 4;
  parameter N_TRK = 32;
`endif
  parameter RANDOM_ROUNDS = 12;
  parameter TIMEOUT_CYCLES = 400000;

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);
  localparam BEAT_BYTES = `GHA_BE_W;
  localparam CREDITS = `GHA_DAT_IN_CREDITS;
  localparam A_REREADS = 3;

  typedef logic [`GHA_DATA_W-1:0] beat_data_t;
  typedef logic [`GHA_BE_W-1:0] beat_be_t;

  // mesh beat with the idle cycles to leave before it
  typedef struct {
    logic [`GHA_DAT_OP_W-1:0] opcode;
    logic [`GHA_NODE_W-1:0] src;
    logic [`GHA_HTID_W-1:0] htid;
    logic beat;
    beat_data_t data;
    beat_be_t be;
    logic poison;
    int gap;
  } flit_t;

  typedef struct {
    int slot;
    logic beat;
    beat_data_t data;
    logic poison;
  } r_beat_t;

  typedef struct {
    int   slot;
    logic beat;
  } read_t;

  typedef struct {
    int slot;
    bit partial;
    bit atomic;
    bit stash;
  } alloc_t;

  // SLOT_STASH is a WriteUniquePtl with a stash that reads memory. One whose stash was dropped
  // is a SLOT_MESH slot allocated with the stash flag.
  typedef enum int {
    SLOT_IDLE,
    SLOT_MESH,
    SLOT_R,
    SLOT_ATOMIC,
    SLOT_STASH
  } slot_kind_e;

  // one atomic, with the line it works on and the cycles to wait before it is offered
  typedef struct {
    int slot;
    int line;
    bit pass;
    int pass_slot;
    logic [`GHA_REQ_OP_W-1:0] opcode;
    logic [`GHA_ATOP_W-1:0] atomic_op;
    logic [`GHA_ATSIZE_W-1:0] size;
    logic [5:0] addr;
    beat_data_t operand;
    bit operand_poison;
    bit keep;
    int gap;
  } atomic_t;

  typedef struct {
    int slot;
    bit err;
    bit dirty;
    bit failed;
    int accepted;
  } done_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic s_dat_valid;
  logic [`GHA_DAT_OP_W-1:0] s_dat_opcode;
  logic [`GHA_NODE_W-1:0] s_dat_src;
  logic [`GHA_HTID_W-1:0] s_dat_htid;
  logic s_dat_beat;
  beat_data_t s_dat_data;
  beat_be_t s_dat_be;
  logic s_dat_poison;
  logic s_dat_crd_rtn;
  logic sweep_done;
  logic r_wr_valid;
  logic [TRK_W-1:0] r_wr_trk;
  logic r_wr_beat;
  beat_data_t r_wr_data;
  logic r_wr_poison;
  logic r_wr_ready;
  logic alloc_valid;
  logic [TRK_W-1:0] alloc_trk;
  logic alloc_partial;
  logic alloc_atomic;
  logic alloc_stash;
  logic slot_clear_valid;
  logic [TRK_W-1:0] slot_clear_trk;
  logic slot_reset_valid;
  logic [TRK_W-1:0] slot_reset_trk;
  logic [N_TRK-1:0] expect_wrdata;
  logic [N_TRK-1:0] expect_snpdata;
  logic wrdata_done_valid;
  logic [TRK_W-1:0] wrdata_done_trk;
  logic snpdata_done_valid;
  logic [TRK_W-1:0] snpdata_done_trk;
  logic dat_poison;
  logic rda_valid;
  logic [TRK_W-1:0] rda_trk;
  logic rda_beat;
  logic rda_ready;
  beat_data_t rda_data;
  logic rda_poison;
  logic rda_poison_any;
  logic rda_data_valid;
  logic rdb_valid;
  logic [TRK_W-1:0] rdb_trk;
  logic rdb_beat;
  logic rdb_ready;
  beat_data_t rdb_data;
  beat_be_t rdb_strb;
  logic rdb_data_valid;
  logic ex_valid;
  logic ex_ready;
  logic [TRK_W-1:0] ex_trk;
  logic [`GHA_REQ_OP_W-1:0] ex_opcode;
  logic [`GHA_ATOP_W-1:0] ex_atomic_op;
  logic [`GHA_ATSIZE_W-1:0] ex_size;
  logic [5:0] ex_offset;
  logic ex_keep;
  logic ex_pass;
  logic [TRK_W-1:0] ex_pass_trk;
  logic ex_done_valid;
  logic [TRK_W-1:0] ex_done_trk;
  logic ex_done_err;
  logic ex_done_dirty;
  logic ex_done_failed;
  logic err_valid;
  logic [`GHA_ERRC_W-1:0] err_class;
  logic [REQ_W-1:0] err_src;
  logic [`GHA_LINE_W-1:0] err_line;

  gha_dbuf #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_dat_valid       (s_dat_valid),
      .s_dat_opcode      (s_dat_opcode),
      .s_dat_src         (s_dat_src),
      .s_dat_htid        (s_dat_htid),
      .s_dat_beat        (s_dat_beat),
      .s_dat_data        (s_dat_data),
      .s_dat_be          (s_dat_be),
      .s_dat_poison      (s_dat_poison),
      .s_dat_crd_rtn     (s_dat_crd_rtn),
      .sweep_done        (sweep_done),
      .r_wr_valid        (r_wr_valid),
      .r_wr_trk          (r_wr_trk),
      .r_wr_beat         (r_wr_beat),
      .r_wr_data         (r_wr_data),
      .r_wr_poison       (r_wr_poison),
      .r_wr_ready        (r_wr_ready),
      .alloc_valid       (alloc_valid),
      .alloc_trk         (alloc_trk),
      .alloc_partial     (alloc_partial),
      .alloc_atomic      (alloc_atomic),
      .alloc_stash       (alloc_stash),
      .slot_clear_valid  (slot_clear_valid),
      .slot_clear_trk    (slot_clear_trk),
      .slot_reset_valid  (slot_reset_valid),
      .slot_reset_trk    (slot_reset_trk),
      .expect_wrdata     (expect_wrdata),
      .expect_snpdata    (expect_snpdata),
      .wrdata_done_valid (wrdata_done_valid),
      .wrdata_done_trk   (wrdata_done_trk),
      .snpdata_done_valid(snpdata_done_valid),
      .snpdata_done_trk  (snpdata_done_trk),
      .dat_poison        (dat_poison),
      .rda_valid         (rda_valid),
      .rda_trk           (rda_trk),
      .rda_beat          (rda_beat),
      .rda_ready         (rda_ready),
      .rda_data          (rda_data),
      .rda_poison        (rda_poison),
      .rda_poison_any    (rda_poison_any),
      .rda_data_valid    (rda_data_valid),
      .rdb_valid         (rdb_valid),
      .rdb_trk           (rdb_trk),
      .rdb_beat          (rdb_beat),
      .rdb_ready         (rdb_ready),
      .rdb_data          (rdb_data),
      .rdb_strb          (rdb_strb),
      .rdb_data_valid    (rdb_data_valid),
      .ex_valid          (ex_valid),
      .ex_ready          (ex_ready),
      .ex_trk            (ex_trk),
      .ex_opcode         (ex_opcode),
      .ex_atomic_op      (ex_atomic_op),
      .ex_size           (ex_size),
      .ex_offset         (ex_offset),
      .ex_keep           (ex_keep),
      .ex_pass           (ex_pass),
      .ex_pass_trk       (ex_pass_trk),
      .ex_done_valid     (ex_done_valid),
      .ex_done_trk       (ex_done_trk),
      .ex_done_err       (ex_done_err),
      .ex_done_dirty     (ex_done_dirty),
      .ex_done_failed    (ex_done_failed),
      .err_valid         (err_valid),
      .err_class         (err_class),
      .err_src           (err_src),
      .err_line          (err_line)
  );

  // Byte-level model of every slot. Byte enables count only for a
  // WriteUniquePtl, so wr_be of any other slot is all ones whatever was sent.
  slot_kind_e kind[N_TRK];
  bit want_wr[N_TRK];
  bit want_snp[N_TRK];
  bit partial[N_TRK];
  beat_data_t wr_data[N_TRK][2];
  beat_be_t wr_be[N_TRK][2];
  beat_be_t wr_sent_be[N_TRK][2];
  bit wr_poison[N_TRK][2];
  beat_data_t snp_data[N_TRK][2];
  bit snp_poison[N_TRK][2];
  beat_data_t r_data[N_TRK][2];
  bit r_poison[N_TRK][2];
  bit wr_taken[N_TRK][2];
  bit snp_taken[N_TRK][2];
  bit wr_reported[N_TRK];
  bit snp_reported[N_TRK];
  int r_written[N_TRK];
  int reads_left[N_TRK];
  bit retry_after[N_TRK];
  int slots_open;

  // atomic slots: the line seen by each, operands and what the buffer reports
  beat_data_t line_data[N_TRK][2];
  bit line_dirty[N_TRK];
  bit line_failed[N_TRK];
  bit line_poison[N_TRK];
  bit operand_reported[N_TRK];
  bit operand_poison[N_TRK];
  int atomic_done_count;
  int old_reads_left;
  int line_reads_left;
  int forwards;
  int stalls;
  int atomics_executed;
  done_t done_queue[$];
  beat_data_t old_expected[$];

  // queues of the drivers
  flit_t mesh_queue[$];
  r_beat_t r_queue[$];
  read_t a_queue[$];
  read_t b_queue[$];
  int expected_src[$];
  int clear_queue[$];
  int reset_queue[$];
  alloc_t alloc_queue[$];
  read_t old_queue[$];

  int passed;
  int failed;
  int errors_expected;
  int credits;
  int cycle;
  int r_refused;
  int r_with_mesh;
  int merged_orders;
  bit stash_reads_queued[N_TRK];
  int stash_orders;
  int stash_lines;
  int stash_failed_lines;
  int stash_poisoned_beats;
  int stash_r_merged;
  int stash_r_direct;
  int stash_reads_held;
  int stash_r_waits;
  int full_line_reads;
  int reserved_slots;
  int retried_slots;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic beat_data_t random_beat();
    beat_data_t value;
    for (int word = 0; word < `GHA_DATA_W / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic beat_be_t random_be();
    case ($urandom_range(
        5
    ))
      0: return '1;
      1: return '0;
      2: return beat_be_t'(1) << $urandom_range(BEAT_BYTES - 1);
      3: return ~(beat_be_t'(1) << $urandom_range(BEAT_BYTES - 1));
      default: return $urandom;
    endcase
  endfunction

  // expected beat, the requester's bytes over the owner's line
  function automatic beat_be_t model_strb(input int slot, input int beat);
    if (want_snp[slot]) return '1;
    return wr_be[slot][beat];
  endfunction

  function automatic beat_data_t model_data(input int slot, input int beat);
    beat_data_t value = 'x;
    for (int index = 0; index < BEAT_BYTES; index++) begin
      if (want_wr[slot] && wr_be[slot][beat][index]) begin
        value[index*8+:8] = wr_data[slot][beat][index*8+:8];
      end else if (want_snp[slot]) begin
        value[index*8+:8] = snp_data[slot][beat][index*8+:8];
      end
    end
    return value;
  endfunction

  // A partial write with a stash: the requester's bytes, else the owner's, else memory. After a
  // failed read memory gets the requester's bytes and the owner's beats alone, and a CompData
  // beat is poisoned where it needed the read or where its own messages were.
  function automatic bit stash_failed(input int slot);
    return r_poison[slot][0] || r_poison[slot][1];
  endfunction

  function automatic beat_be_t stash_covered(input int slot, input int beat);
    if (want_snp[slot]) return '1;
    return want_wr[slot] ? wr_be[slot][beat] : '0;
  endfunction

  function automatic beat_be_t stash_strb(input int slot, input int beat);
    return stash_failed(slot) ? stash_covered(slot, beat) : '1;
  endfunction

  function automatic beat_data_t stash_data(input int slot, input int beat);
    beat_data_t value;
    for (int index = 0; index < BEAT_BYTES; index++) begin
      if (want_wr[slot] && wr_be[slot][beat][index]) begin
        value[index*8+:8] = wr_data[slot][beat][index*8+:8];
      end else if (want_snp[slot]) begin
        value[index*8+:8] = snp_data[slot][beat][index*8+:8];
      end else begin
        value[index*8+:8] = r_data[slot][beat][index*8+:8];
      end
    end
    return value;
  endfunction

  function automatic bit stash_poison(input int slot, input int beat);
    return (want_wr[slot] && wr_poison[slot][beat]) || (want_snp[slot] && snp_poison[slot][beat]) ||
        (stash_failed(slot) && stash_covered(slot, beat) != '1);
  endfunction

  function automatic bit same_bytes(input beat_data_t value, input beat_data_t expected,
                                    input beat_be_t strb);
    for (int index = 0; index < BEAT_BYTES; index++) begin
      if (strb[index] && value[index*8+:8] !== expected[index*8+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit slot_complete(input int slot);
    return (!want_wr[slot] || wr_reported[slot]) && (!want_snp[slot] || snp_reported[slot]);
  endfunction

  // reset, sweep and the credit grant
  initial begin
    s_dat_valid = 1'b0;
    sweep_done = 1'b0;
    r_wr_valid = 1'b0;
    alloc_valid = 1'b0;
    slot_clear_valid = 1'b0;
    slot_reset_valid = 1'b0;
    expect_wrdata = '0;
    expect_snpdata = '0;
    rda_valid = 1'b0;
    rdb_valid = 1'b0;
    ex_valid = 1'b0;
    ex_trk = '0;
    ex_opcode = '0;
    ex_atomic_op = '0;
    ex_size = '0;
    ex_offset = '0;
    ex_keep = 1'b0;
    ex_pass = 1'b0;
    ex_pass_trk = '0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // mesh side, credits and one beat a cycle
  int gap_left;
  always @(posedge clk) begin
    if (!rst_n) begin
      credits  = 0;
      gap_left = 0;
      s_dat_valid <= 1'b0;
    end else begin
      if (s_dat_crd_rtn) credits++;
      s_dat_valid <= 1'b0;
      if (mesh_queue.size() > 0) begin
        if (gap_left == 0 && mesh_queue[0].gap > 0) begin
          gap_left = mesh_queue[0].gap;
          mesh_queue[0].gap = 0;
        end
        if (gap_left > 0) begin
          gap_left--;
        end else if (credits > 0) begin
          flit_t flit;
          flit = mesh_queue.pop_front();
          credits--;
          s_dat_valid <= 1'b1;
          s_dat_opcode <= flit.opcode;
          s_dat_src <= flit.src;
          s_dat_htid <= flit.htid;
          s_dat_beat <= flit.beat;
          s_dat_data <= flit.data;
          s_dat_be <= flit.be;
          s_dat_poison <= flit.poison;
        end
      end
    end
  end

  // AXI R side, valid held until taken
  logic [2:0] mesh_history;
  always @(posedge clk) begin
    if (!rst_n) begin
      r_wr_valid   <= 1'b0;
      mesh_history <= '0;
    end else begin
      mesh_history <= {mesh_history[1:0], s_dat_valid};
      if (r_wr_valid && !r_wr_ready) r_refused++;
      if (r_wr_valid && r_wr_ready) begin
        int slot;
        slot = r_wr_trk;
        if (mesh_history[1]) r_with_mesh++;
        r_written[slot]++;
        if (r_written[slot] == 2 && kind[slot] == SLOT_R) begin
          for (int repeat_index = 0; repeat_index < A_REREADS; repeat_index++) begin
            a_queue.push_back('{slot: slot, beat: 1'b0});
            a_queue.push_back('{slot: slot, beat: 1'b1});
          end
        end
        void'(r_queue.pop_front());
      end
      if (r_queue.size() > 0 && (!r_wr_valid || r_wr_ready) && ($urandom_range(
              3
          ) != 0 || r_wr_valid)) begin
        r_wr_valid <= 1'b1;
        r_wr_trk <= TRK_W'(r_queue[0].slot);
        r_wr_beat <= r_queue[0].beat;
        r_wr_data <= r_queue[0].data;
        r_wr_poison <= r_queue[0].poison;
      end else if (r_wr_valid && r_wr_ready) begin
        r_wr_valid <= 1'b0;
      end
    end
  end

  // Allocations reach the buffer one a cycle, ahead of any data of their slot.
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid <= 1'b0;
    end else begin
      alloc_valid <= 1'b0;
      if (alloc_queue.size() > 0) begin
        alloc_t next;
        next = alloc_queue.pop_front();
        alloc_valid <= 1'b1;
        alloc_trk <= TRK_W'(next.slot);
        alloc_partial <= next.partial;
        alloc_atomic <= next.atomic;
        alloc_stash <= next.stash;
      end
    end
  end

  // Slots are cleared as their trackers end, one a cycle. After reset they
  // start clean without a clear.
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_clear_valid <= 1'b0;
    end else begin
      slot_clear_valid <= 1'b0;
      if (clear_queue.size() > 0) begin
        slot_clear_valid <= 1'b1;
        slot_clear_trk   <= TRK_W'(clear_queue.pop_front());
      end
    end
  end

  // A slot whose broadcast has ended is cleared for the retry of its request, which keeps the
  // tracker and its allocation.
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reset_valid <= 1'b0;
    end else begin
      slot_reset_valid <= 1'b0;
      if (reset_queue.size() > 0) begin
        int slot;
        slot = reset_queue.pop_front();
        slot_reset_valid <= 1'b1;
        slot_reset_trk   <= TRK_W'(slot);
        retry_after[slot] = 1'b0;
      end
    end
  end

  // done reports
  always @(posedge clk) begin
    if (rst_n) begin
      check(!(wrdata_done_valid && snpdata_done_valid), "two done reports in one cycle");
      if (wrdata_done_valid && kind[wrdata_done_trk] == SLOT_ATOMIC) begin
        int slot;
        slot = wrdata_done_trk;
        check(!operand_reported[slot], $sformatf("operand done twice for slot %0d", slot));
        check(dat_poison == operand_poison[slot], $sformatf("operand poison of slot %0d", slot));
        operand_reported[slot] = 1'b1;
        expect_wrdata[slot] <= 1'b0;
      end else if (wrdata_done_valid) begin
        int slot;
        slot = wrdata_done_trk;
        check((kind[slot] == SLOT_MESH || kind[slot] == SLOT_STASH) && want_wr[slot], $sformatf(
              "WrData done for slot %0d", slot));
        check(!wr_reported[slot], $sformatf("WrData done twice for slot %0d", slot));
        check(wr_taken[slot][0] && wr_taken[slot][1], $sformatf("WrData done early, slot %0d", slot
              ));
        check(dat_poison == (wr_poison[slot][0] | wr_poison[slot][1]), $sformatf(
              "WrData poison of slot %0d", slot));
        wr_reported[slot] = 1'b1;
        expect_wrdata[slot] <= 1'b0;
        if (kind[slot] == SLOT_MESH && slot_complete(slot)) begin
          b_queue.push_back('{slot: slot, beat: 1'b0});
          b_queue.push_back('{slot: slot, beat: 1'b1});
        end
      end
      if (snpdata_done_valid) begin
        int slot;
        slot = snpdata_done_trk;
        check((kind[slot] != SLOT_IDLE && kind[slot] != SLOT_R) && want_snp[slot], $sformatf(
              "SnpRespData done for slot %0d", slot));
        check(!snp_reported[slot], $sformatf("SnpRespData done twice for slot %0d", slot));
        check(snp_taken[slot][0] && snp_taken[slot][1], $sformatf(
              "SnpRespData done early, slot %0d", slot));
        check(dat_poison == (snp_poison[slot][0] | snp_poison[slot][1]), $sformatf(
              "SnpRespData poison of slot %0d", slot));
        snp_reported[slot] = 1'b1;
        expect_snpdata[slot] <= 1'b0;
        if (kind[slot] == SLOT_MESH && slot_complete(slot)) begin
          b_queue.push_back('{slot: slot, beat: 1'b0});
          b_queue.push_back('{slot: slot, beat: 1'b1});
        end
      end
      if (err_valid) begin
        check(err_class == `GHA_ERRC_UNEXPECTED_DAT, "error class");
        check(expected_src.size() > 0, "error report without a dropped beat");
        if (expected_src.size() > 0) begin
          check(int'(err_src) == expected_src.pop_front(), "error source");
        end
      end
    end
  end

  // A stash slot is read by both clients once its messages are reported and both R beats are
  // taken. The reads are queued in the cycle that the last of them is seen, so that they can meet
  // an R beat still held for the merge.
  always @(posedge clk) begin
    if (rst_n) begin
      if (r_wr_valid && r_wr_ready && kind[r_wr_trk] == SLOT_STASH) begin
        if (u_dut.r_to_merge) stash_r_merged++;
        else stash_r_direct++;
      end
      if (r_wr_valid && !r_wr_ready && u_dut.r_stash_wait) stash_r_waits++;
      if (u_dut.rm_valid_reg && ((rda_valid && rda_trk == u_dut.rm_slot_reg) ||
                                 (rdb_valid && rdb_trk == u_dut.rm_slot_reg)))
        stash_reads_held++;
      for (int slot = 0; slot < N_TRK; slot++) begin
        if (kind[slot] == SLOT_STASH && !stash_reads_queued[slot] && r_written[slot] == 2 &&
            slot_complete(slot)) begin
          stash_reads_queued[slot] = 1'b1;
          stash_lines++;
          if (stash_failed(slot)) stash_failed_lines++;
          for (int beat = 0; beat < 2; beat++) begin
            a_queue.push_back('{slot: slot, beat: beat[0]});
            b_queue.push_back('{slot: slot, beat: beat[0]});
          end
        end
      end
    end
  end

  // read client B with the merged line and strobes
  read_t b_current;
  bit b_pending;
  read_t b_granted;
  always @(posedge clk) begin
    if (!rst_n) begin
      rdb_valid <= 1'b0;
      b_pending = 1'b0;
    end else begin
      if (rdb_data_valid && kind[b_granted.slot] == SLOT_ATOMIC) begin
        check(b_pending, "client B data without a grant");
        check(rdb_strb === '1, $sformatf(
              "slot %0d strobes %h after an atomic", b_granted.slot, rdb_strb));
        check(rdb_data === line_data[b_granted.slot][b_granted.beat], $sformatf(
              "slot %0d beat %0d line after atomics: %h, expected %h",
              b_granted.slot,
              b_granted.beat,
              rdb_data,
              line_data[b_granted.slot][b_granted.beat]
              ));
        line_reads_left--;
      end else if (rdb_data_valid && kind[b_granted.slot] == SLOT_STASH) begin
        int slot;
        int beat;
        beat_be_t strb;
        slot = b_granted.slot;
        beat = b_granted.beat;
        strb = stash_strb(slot, beat);
        check(b_pending, "client B data without a grant");
        check(rdb_strb === strb, $sformatf(
              "stash slot %0d beat %0d strobes %h, expected %h", slot, beat, rdb_strb, strb));
        check(same_bytes(rdb_data, stash_data(slot, beat), strb), $sformatf(
              "stash slot %0d beat %0d memory write data", slot, beat));
        reads_left[slot]--;
        if (reads_left[slot] == 0) begin
          kind[slot] = SLOT_IDLE;
          clear_queue.push_back(slot);
          slots_open--;
        end
      end else if (rdb_data_valid) begin
        int slot;
        int beat;
        beat_be_t strb;
        beat_data_t expected;
        bit same;
        slot = b_granted.slot;
        beat = b_granted.beat;
        strb = model_strb(slot, beat);
        expected = model_data(slot, beat);
        same = 1'b1;
        check(b_pending, "client B data without a grant");
        for (int index = 0; index < BEAT_BYTES; index++) begin
          if (strb[index] && rdb_data[index*8+:8] !== expected[index*8+:8]) same = 1'b0;
        end
        check(rdb_strb === strb, $sformatf(
              "slot %0d beat %0d strobes %h, expected %h", slot, beat, rdb_strb, strb));
        check(same, $sformatf("slot %0d beat %0d merged data", slot, beat));
        if (want_wr[slot] && !partial[slot] && wr_sent_be[slot][beat] != '1) full_line_reads++;
        reads_left[slot]--;
        if (reads_left[slot] == 0) begin
          kind[slot] = SLOT_IDLE;
          if (retry_after[slot]) reset_queue.push_back(slot);
          else clear_queue.push_back(slot);
          slots_open--;
        end
      end
      b_pending = 1'b0;
      if (rdb_valid && rdb_ready) begin
        b_granted = b_current;
        b_pending = 1'b1;
        void'(b_queue.pop_front());
      end
      rdb_valid <= 1'b0;
      if (b_queue.size() > 0 && $urandom_range(3) != 0) begin
        b_current = b_queue[0];
        rdb_valid <= 1'b1;
        rdb_trk   <= TRK_W'(b_current.slot);
        rdb_beat  <= b_current.beat;
      end
    end
  end

  // read client A, R data read back several times while the mesh runs
  read_t a_current;
  bit a_current_old;
  bit a_pending;
  bit a_old;
  read_t a_granted;
  always @(posedge clk) begin
    if (!rst_n) begin
      rda_valid <= 1'b0;
      a_pending = 1'b0;
    end else begin
      if (rda_data_valid && a_old) begin
        beat_data_t expected;
        expected = old_expected.pop_front();
        check(a_pending, "client A data without a grant");
        check(rda_data === expected, $sformatf(
              "slot %0d old value %h, expected %h", a_granted.slot, rda_data, expected));
        check(rda_poison === line_poison[a_granted.slot], $sformatf(
              "slot %0d old value poison", a_granted.slot));
        check(rda_poison_any === line_poison[a_granted.slot], $sformatf(
              "slot %0d old value poison of either beat", a_granted.slot));
        old_reads_left--;
      end else if (rda_data_valid && kind[a_granted.slot] == SLOT_STASH) begin
        int slot;
        int beat;
        bit any;
        slot = a_granted.slot;
        beat = a_granted.beat;
        any = stash_poison(slot, 0) || stash_poison(slot, 1);
        check(a_pending, "client A data without a grant");
        check(same_bytes(rda_data, stash_data(slot, beat), stash_strb(slot, beat)), $sformatf(
              "stash slot %0d beat %0d CompData %h, expected %h", slot, beat, rda_data,
              stash_data(slot, beat)));
        check(rda_poison === stash_poison(slot, beat), $sformatf(
              "stash slot %0d beat %0d CompData poison %0d", slot, beat, rda_poison));
        check(rda_poison_any === any, $sformatf(
              "stash slot %0d beat %0d poison of either beat %0d", slot, beat, rda_poison_any));
        if (rda_poison) stash_poisoned_beats++;
        reads_left[slot]--;
        if (reads_left[slot] == 0) begin
          kind[slot] = SLOT_IDLE;
          clear_queue.push_back(slot);
          slots_open--;
        end
      end else if (rda_data_valid) begin
        int slot;
        int beat;
        slot = a_granted.slot;
        beat = a_granted.beat;
        check(a_pending, "client A data without a grant");
        check(rda_poison_any === (r_poison[slot][0] || r_poison[slot][1]), $sformatf(
              "slot %0d beat %0d R poison of either beat", slot, beat));
        check(rda_data === r_data[slot][beat], $sformatf(
              "slot %0d beat %0d R data %h, expected %h", slot, beat, rda_data, r_data[slot][beat]
              ));
        check(rda_poison === r_poison[slot][beat], $sformatf(
              "slot %0d beat %0d R poison", slot, beat));
        reads_left[slot]--;
        if (reads_left[slot] == 0) begin
          kind[slot] = SLOT_IDLE;
          clear_queue.push_back(slot);
          slots_open--;
        end
      end
      a_pending = 1'b0;
      if (rda_valid && rda_ready) begin
        a_granted = a_current;
        a_pending = 1'b1;
        a_old = a_current_old;
        if (a_current_old) void'(old_queue.pop_front());
        else void'(a_queue.pop_front());
      end
      rda_valid <= 1'b0;
      if (old_queue.size() > 0 && $urandom_range(3) != 0) begin
        a_current = old_queue[0];
        a_current_old = 1'b1;
        rda_valid <= 1'b1;
        rda_trk   <= TRK_W'(a_current.slot);
        rda_beat  <= a_current.beat;
      end else if (a_queue.size() > 0 && $urandom_range(3) != 0) begin
        a_current = a_queue[0];
        a_current_old = 1'b0;
        rda_valid <= 1'b1;
        rda_trk   <= TRK_W'(a_current.slot);
        rda_beat  <= a_current.beat;
      end
    end
  end

  // Two threads may open slots at once, so we wait until our allocation has been applied.
  task automatic wait_alloc();
    @(posedge clk);
    while (alloc_queue.size() > 0) @(posedge clk);
    @(posedge clk);
  endtask

  // open a slot as the trackers would at allocation
  task automatic open_slot(input int slot, input slot_kind_e slot_kind, input bit with_wr,
                           input bit with_snp, input bit is_partial, input bit with_stash = 1'b0,
                           input bit allocate = 1'b1);
    kind[slot] = slot_kind;
    want_wr[slot] = with_wr;
    want_snp[slot] = with_snp;
    partial[slot] = is_partial;
    wr_taken[slot] = '{0, 0};
    snp_taken[slot] = '{0, 0};
    wr_reported[slot] = 1'b0;
    snp_reported[slot] = 1'b0;
    r_written[slot] = 0;
    reads_left[slot] = (slot_kind == SLOT_R) ? 2 * A_REREADS : (slot_kind == SLOT_STASH) ? 4 : 2;
    stash_reads_queued[slot] = 1'b0;
    slots_open++;
    for (int beat = 0; beat < 2; beat++) begin
      wr_data[slot][beat] = random_beat();
      wr_sent_be[slot][beat] = empty_be ? '0 : random_be();
      wr_be[slot][beat] = is_partial ? wr_sent_be[slot][beat] : '1;
      wr_poison[slot][beat] = ($urandom_range(7) == 0);
      snp_data[slot][beat] = random_beat();
      snp_poison[slot][beat] = ($urandom_range(7) == 0);
      r_data[slot][beat] = random_beat();
      r_poison[slot][beat] = ($urandom_range(5) == 0);
    end
    expect_wrdata[slot]  <= with_wr;
    expect_snpdata[slot] <= with_snp;
    if (allocate) begin
      alloc_queue.push_back('{slot: slot, partial: is_partial, atomic: 1'b0, stash: with_stash});
      wait_alloc();
    end else begin
      @(posedge clk);
    end
  endtask

  function automatic flit_t message_beat(input int slot, input bit snoop, input int beat,
                                         input int gap);
    flit_t flit;
    flit.opcode = snoop ? `GHA_DAT_SNP_RESP_DATA : `GHA_DAT_WR_DATA;
    flit.src = `GHA_NODE_W'($urandom_range(N_REQ - 1));
    flit.htid = `GHA_HTID_W'(slot);
    flit.beat = beat[0];
    flit.data = snoop ? snp_data[slot][beat] : wr_data[slot][beat];
    flit.be = snoop ? beat_be_t'($urandom) : wr_sent_be[slot][beat];
    flit.poison = snoop ? snp_poison[slot][beat] : wr_poison[slot][beat];
    flit.gap = gap;
    return flit;
  endfunction

  // We walk the beats in send order. The first copy of each expected beat is
  // taken and anything else is dropped and logged.
  task automatic send_flits(input flit_t flits[$]);
    foreach (flits[index]) begin
      flit_t flit = flits[index];
      int slot = flit.htid;
      bit take = 1'b0;
      if (slot < N_TRK && (kind[slot] == SLOT_MESH || kind[slot] == SLOT_STASH)) begin
        if (flit.opcode == `GHA_DAT_WR_DATA && want_wr[slot] && !wr_taken[slot][flit.beat]) begin
          take = 1'b1;
          wr_taken[slot][flit.beat] = 1'b1;
          wr_data[slot][flit.beat] = flit.data;
          wr_sent_be[slot][flit.beat] = flit.be;
          wr_be[slot][flit.beat] = partial[slot] ? flit.be : '1;
          wr_poison[slot][flit.beat] = flit.poison;
        end
        if (flit.opcode == `GHA_DAT_SNP_RESP_DATA && want_snp[slot] &&
            !snp_taken[slot][flit.beat]) begin
          take = 1'b1;
          snp_taken[slot][flit.beat] = 1'b1;
          snp_data[slot][flit.beat] = flit.data;
          snp_poison[slot][flit.beat] = flit.poison;
        end
      end
      if (!take) begin
        errors_expected++;
        expected_src.push_back(int'(flit.src) % N_REQ);
      end
      mesh_queue.push_back(flit);
    end
  endtask

  task automatic wait_idle(input string phase);
    int start = cycle;
    while (slots_open > 0 || mesh_queue.size() > 0 || r_queue.size() > 0 ||
           clear_queue.size() > 0) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT_CYCLES) begin
        $error("%s: timeout with %0d slots open", phase, slots_open);
        $finish;
      end
    end
    repeat (8) @(posedge clk);
  endtask

  // one slot with its beats in a fixed order such as "W0S1S0W1"
  task automatic directed_order(input int slot, input string order, input bit with_wr,
                                input bit with_snp, input int max_gap, input bit r_traffic,
                                input bit is_partial);
    flit_t flits[$];
    open_slot(slot, SLOT_MESH, with_wr, with_snp, is_partial);
    for (int beat = 0; beat < 2; beat++) begin
      if (!is_partial && wr_sent_be[slot][beat] == '1)
        wr_sent_be[slot][beat] = ~beat_be_t'(1 << beat);
    end
    for (int index = 0; index + 1 < order.len(); index += 2) begin
      bit snoop = (order[index] == "S");
      int beat = order[index+1] - "0";
      flits.push_back(message_beat(slot, snoop, beat, $urandom_range(max_gap)));
    end
    if (r_traffic) begin
      int other = (slot + 1) % N_TRK;
      open_slot(other, SLOT_R, 1'b0, 1'b0, 1'b0);
      r_queue.push_back('{slot: other, beat: 1'b0, data: r_data[other][0],
                        poison: r_poison[other][0]});
      r_queue.push_back('{slot: other, beat: 1'b1, data: r_data[other][1],
                        poison: r_poison[other][1]});
    end
    send_flits(flits);
    if (with_wr && with_snp) merged_orders++;
    wait_idle(order);
  endtask

  // A write that met a wildcard: the broadcast's owner data is written to memory, the slot is
  // cleared for the retry, and the retry's WrData then goes out alone with its own strobes.
  task automatic directed_retry(input int slot, input bit is_partial, input int max_gap);
    flit_t flits[$];
    int start;
    open_slot(slot, SLOT_MESH, 1'b0, 1'b1, is_partial);
    retry_after[slot] = 1'b1;
    flits.push_back(message_beat(slot, 1'b1, 1, $urandom_range(max_gap)));
    flits.push_back(message_beat(slot, 1'b1, 0, $urandom_range(max_gap)));
    send_flits(flits);
    start = cycle;
    while (retry_after[slot] || kind[slot] != SLOT_IDLE) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT_CYCLES) begin
        $error("slot %0d: no reset after its broadcast", slot);
        $finish;
      end
    end
    @(posedge clk);
    open_slot(slot, SLOT_MESH, 1'b1, 1'b0, is_partial, 1'b0, 1'b0);
    for (int beat = 0; beat < 2; beat++) begin
      if (wr_sent_be[slot][beat] == '1) wr_sent_be[slot][beat] = ~beat_be_t'(1 << beat);
      wr_be[slot][beat] = is_partial ? wr_sent_be[slot][beat] : '1;
    end
    flits.delete();
    flits.push_back(message_beat(slot, 1'b0, 0, $urandom_range(max_gap)));
    flits.push_back(message_beat(slot, 1'b0, 1, $urandom_range(max_gap)));
    send_flits(flits);
    retried_slots++;
    wait_idle("retry after a broadcast");
  endtask

  // A partial write with a stash in a fixed arrival order such as "R0W1S0R1W0S1", each beat
  // handed to its driver after up to max_gap cycles. The R beats fail as asked, and message
  // poison is drawn at random unless poison_messages asks for it on one beat of each.
  task automatic directed_stash(input int slot, input string order, input bit with_snp,
                                input int max_gap, input bit fail[2], input bit poison_messages);
    open_slot(slot, SLOT_STASH, 1'b1, with_snp, 1'b1, 1'b1);
    for (int beat = 0; beat < 2; beat++) r_poison[slot][beat] = fail[beat];
    if (poison_messages) begin
      int beat = $urandom_range(1);
      wr_poison[slot][beat] = 1'b1;
      wr_poison[slot][!beat] = 1'b0;
      snp_poison[slot][!beat] = 1'b1;
      snp_poison[slot][beat] = 1'b0;
    end
    for (int index = 0; index + 1 < order.len(); index += 2) begin
      int beat = order[index+1] - "0";
      repeat ($urandom_range(max_gap)) @(posedge clk);
      if (order[index] == "R") begin
        r_queue.push_back('{slot: slot, beat: beat[0], data: r_data[slot][beat],
                          poison: r_poison[slot][beat]});
      end else begin
        flit_t flits[$];
        flits.push_back(message_beat(slot, order[index] == "S", beat, 0));
        send_flits(flits);
      end
    end
    stash_orders++;
    wait_idle(order);
  endtask

  // Every arrival order of the given beats in which R0 comes before R1, as AXI gives them.
  function automatic void stash_orders_of(input string tokens[$], ref string orders[$]);
    int count = tokens.size();
    int total = 1;
    for (int index = 2; index <= count; index++) total *= index;
    for (int code = 0; code < total; code++) begin
      string left[$] = tokens;
      string order = "";
      int rest = code;
      int r0_at = -1;
      int r1_at = -1;
      for (int place = 0; place < count; place++) begin
        int pick = rest % left.size();
        rest = rest / left.size();
        if (left[pick] == "R0") r0_at = place;
        if (left[pick] == "R1") r1_at = place;
        order = {order, left[pick]};
        left.delete(pick);
      end
      if (r0_at < r1_at) orders.push_back(order);
    end
  endfunction

  // many slots at once, beats of every message shuffled together, junk beats
  // among them, R beats alongside
  task automatic random_round(input int round);
    int slots[$];
    flit_t flits[$];
    int mesh_slots[$];
    int r_slots[$];
    int pending_r[$];
    int next_beat[N_TRK];
    int usable = N_TRK - reserved_slots;
    for (int slot = 0; slot < usable; slot++) slots.push_back(slot);
    slots.shuffle();
    foreach (slots[index]) begin
      int slot = slots[index];
      if (index < usable / 2) begin
        int shape = $urandom_range(5);
        bit with_wr = (shape != 0);
        bit with_snp = (shape != 1);
        bit is_partial = $urandom_range(3) != 0;
        int stash_pick = (with_wr && is_partial) ? $urandom_range(3) : 3;
        // a stash that reads memory, one that was dropped, or none
        if (stash_pick == 0) begin
          open_slot(slot, SLOT_STASH, with_wr, with_snp, 1'b1, 1'b1);
          pending_r.push_back(slot);
          next_beat[slot] = 0;
        end else begin
          open_slot(slot, SLOT_MESH, with_wr, with_snp, is_partial, stash_pick == 1);
        end
        mesh_slots.push_back(slot);
        for (int beat = 0; beat < 2; beat++) begin
          if (with_wr) flits.push_back(message_beat(slot, 1'b0, beat, 0));
          if (with_snp) flits.push_back(message_beat(slot, 1'b1, beat, 0));
        end
      end else if (index < usable / 2 + usable / 4) begin
        open_slot(slot, SLOT_R, 1'b0, 1'b0, $urandom_range(1));
        r_slots.push_back(slot);
        pending_r.push_back(slot);
        next_beat[slot] = 0;
      end
    end

    // junk beats, as repeats, beats for slots that expect nothing and wrong opcodes
    for (int junk = 0; junk < usable / 4; junk++) begin
      int slot = mesh_slots[$urandom_range(mesh_slots.size()-1)];
      flit_t flit = message_beat(slot, $urandom_range(1), $urandom_range(1), 0);
      case ($urandom_range(
          2
      ))
        0: flit.data = random_beat();
        1: flit.htid = `GHA_HTID_W'(r_slots[$urandom_range(r_slots.size()-1)]);
        default: flit.opcode = $urandom_range(1) ? `GHA_DAT_COMP_DATA : `GHA_DAT_FWD_DATA;
      endcase
      flits.push_back(flit);
    end
    flits.shuffle();
    foreach (flits[index]) flits[index].gap = ($urandom_range(4) == 0) ? $urandom_range(3) : 0;

    // R beats interleaved, beat 0 before beat 1 of each read
    while (pending_r.size() > 0) begin
      int pick = $urandom_range(pending_r.size() - 1);
      int slot = pending_r[pick];
      int beat = next_beat[slot];
      r_queue.push_back('{slot: slot, beat: beat[0], data: r_data[slot][beat],
                        poison: r_poison[slot][beat]});
      next_beat[slot]++;
      if (next_beat[slot] == 2) pending_r.delete(pick);
    end

    send_flits(flits);
    ->round_sent;
    wait_idle($sformatf("random round %0d", round));
  endtask

  // Reference of one atomic on a two-beat line, written byte by byte. Signed values are taken
  // to 64 bits by an arithmetic shift.
  function automatic beat_data_t atomic_model(input atomic_t op, inout beat_data_t line[2],
                                              input bit keep);
    int bytes = 1 << op.size;
    int offset = op.addr[4:0];
    int beat = op.addr[5];
    logic [127:0] value = '0;
    logic [127:0] operand = '0;
    logic [127:0] swap = '0;
    logic [127:0] result;
    longint signed_value;
    longint signed_operand;
    beat_data_t old_value = '0;
    for (int index = 0; index < bytes; index++) begin
      value[index*8+:8] = line[beat][(offset+index)*8+:8];
      operand[index*8+:8] = op.operand[(offset+index)*8+:8];
      old_value[(offset+index)*8+:8] = line[beat][(offset+index)*8+:8];
      if (op.opcode == `GHA_REQ_ATOMIC_COMPARE) begin
        swap[index*8+:8] = op.operand[((offset^bytes)+index)*8+:8];
      end
    end
    signed_value   = longint'(value[63:0] << (64 - 8 * bytes)) >>> (64 - 8 * bytes);
    signed_operand = longint'(operand[63:0] << (64 - 8 * bytes)) >>> (64 - 8 * bytes);
    if (bytes == 16) begin
      signed_value   = value[63:0];
      signed_operand = operand[63:0];
    end
    case (op.opcode)
      `GHA_REQ_ATOMIC_SWAP: result = operand;
      `GHA_REQ_ATOMIC_COMPARE: result = (value == operand) ? swap : value;
      default: begin
        case (op.atomic_op)
          `GHA_ATOP_ADD: result = value + operand;
          `GHA_ATOP_CLR: result = value & ~operand;
          `GHA_ATOP_EOR: result = value ^ operand;
          `GHA_ATOP_SET: result = value | operand;
          `GHA_ATOP_SMAX: result = (signed_value > signed_operand) ? value : operand;
          `GHA_ATOP_SMIN: result = (signed_value < signed_operand) ? value : operand;
          `GHA_ATOP_UMAX: result = (value > operand) ? value : operand;
          default: result = (value < operand) ? value : operand;
        endcase
      end
    endcase
    if (!keep) begin
      for (int index = 0; index < bytes; index++) begin
        line[beat][(offset+index)*8+:8] = result[index*8+:8];
      end
    end
    return old_value;
  endfunction

  event atomic_inputs_in;
  event round_sent;
  bit   hold_for_round;
  bit   empty_be;

  // mesh and R beats that met an atomic's bank write
  int   rerouted;
  int   r_held;
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.dec_take && u_dut.ex_wr_bank_next[u_dut.in_beat_reg] && !u_dut.dec_operand)
        rerouted++;
      if (r_wr_valid && u_dut.ex_wr_bank[r_wr_beat]) r_held++;
    end
  end

  // done reports of executes, in accept order five cycles on
  always @(posedge clk) begin
    if (rst_n && ex_done_valid) begin
      done_t expected;
      check(done_queue.size() > 0, "execute done without an execute");
      if (done_queue.size() > 0) begin
        expected = done_queue.pop_front();
        check(int'(ex_done_trk) == expected.slot, $sformatf(
              "execute done for slot %0d, expected %0d", ex_done_trk, expected.slot));
        check(cycle - expected.accepted == 5, $sformatf(
              "execute done %0d cycles after the accept", cycle - expected.accepted));
        check(ex_done_err == expected.err, $sformatf("slot %0d err %0d", expected.slot, ex_done_err
              ));
        check(ex_done_dirty == expected.dirty, $sformatf(
              "slot %0d dirty %0d", expected.slot, ex_done_dirty));
        check(ex_done_failed == expected.failed, $sformatf(
              "slot %0d failed %0d", expected.slot, ex_done_failed));
      end
      atomic_done_count++;
    end
  end

  task automatic open_atomic(input int slot, input bit with_snp);
    kind[slot] = SLOT_ATOMIC;
    want_wr[slot] = 1'b1;
    want_snp[slot] = with_snp;
    snp_taken[slot] = '{0, 0};
    snp_reported[slot] = 1'b0;
    operand_reported[slot] = 1'b0;
    r_written[slot] = 0;
    expect_wrdata[slot]  <= 1'b1;
    expect_snpdata[slot] <= with_snp;
    alloc_queue.push_back('{slot: slot, partial: 1'b0, atomic: 1'b1, stash: 1'b0});
    wait_alloc();
  endtask

  // Set by the process that an atomic run forks to watch its inputs. It lives here rather than
  // as a ref argument, because Verilator keeps a task with a ref argument out of line and then
  // refuses its use of the module's variables.
  bit atomic_ready;

  task automatic wait_for(input string what, input int limit);
    int start = cycle;
    while (!atomic_ready) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $error("%s: timeout", what);
        failed++;
        return;
      end
    end
  endtask

  // Offer one execute after its gap and hold it until taken. Returns the accept cycle.
  // The offer is left up after the accept and dropped only ahead of a gap or by the run at its
  // end, so that ex_valid is written once in a time step. Verilator 5.052 keeps the first of two
  // nonblocking writes to a variable in one time step of a suspended process, and would lose a
  // back-to-back offer.
  task automatic execute(input atomic_t op, output int accepted);
    if (op.gap > 0) begin
      ex_valid <= 1'b0;
      repeat (op.gap) @(posedge clk);
    end
    ex_valid <= 1'b1;
    ex_trk <= TRK_W'(op.slot);
    ex_opcode <= op.opcode;
    ex_atomic_op <= op.atomic_op;
    ex_size <= op.size;
    ex_offset <= op.addr;
    ex_keep <= op.keep;
    ex_pass <= op.pass;
    ex_pass_trk <= TRK_W'(op.pass_slot);
    // Ready and the cycle count are read in the middle of the cycle, so that no simulator's order
    // of the clock edge's updates changes what we see.
    @(negedge clk);
    while (!ex_ready) begin
      stalls++;
      @(negedge clk);
    end
    check(ex_valid, $sformatf("slot %0d taken without an offer on the port", op.slot));
    accepted = cycle;
    @(posedge clk);
  endtask

  // A run of atomics on one line. The head's line comes from memory and, with an owner, from
  // its SnpRespData, in the order asked for. Each member's operand is sent, then the members
  // execute in order and each passes the line to the next.
  task automatic atomic_run(input atomic_t ops[$], input bit with_owner, input bit owner_first,
                            input bit r_poison_beat[2], input bit snp_poison_beat[2],
                            input int expected_gaps[$]);
    int head = ops[0].slot;
    int last = ops[ops.size()-1].slot;
    int accepted[$];
    beat_data_t line[2];
    beat_data_t memory_line[2];
    bit dirty;
    bit failed_read;
    bit poisoned;

    // open every member's slot and send the operands
    foreach (ops[index]) begin
      open_atomic(ops[index].slot, index == 0 && with_owner);
      operand_poison[ops[index].slot] = ops[index].operand_poison;
    end
    foreach (ops[index]) begin
      flit_t flit;
      flit.opcode = `GHA_DAT_WR_DATA;
      flit.src = `GHA_NODE_W'($urandom_range(N_REQ - 1));
      flit.htid = `GHA_HTID_W'(ops[index].slot);
      flit.beat = ops[index].addr[5];
      flit.data = ops[index].operand;
      flit.be = beat_be_t'($urandom);
      flit.poison = ops[index].operand_poison;
      flit.gap = $urandom_range(2);
      mesh_queue.push_back(flit);
    end

    // the head's line, owner data over memory data in the order asked for
    for (int beat = 0; beat < 2; beat++) begin
      memory_line[beat] = line_data[head][beat];
      snp_data[head][beat] = random_beat();
      snp_poison[head][beat] = snp_poison_beat[beat];
      snp_taken[head][beat] = with_owner;
    end
    if (with_owner && owner_first) begin
      for (int beat = 1; beat >= 0; beat--) begin
        mesh_queue.push_back(message_beat(head, 1'b1, beat, 0));
      end
      atomic_ready = 1'b0;
      fork
        begin
          while (!snp_reported[head]) @(posedge clk);
          atomic_ready = 1'b1;
        end
      join_none
      wait_for("owner data ahead of memory", 2000);
    end
    for (int beat = 0; beat < 2; beat++) begin
      r_queue.push_back('{slot: head, beat: beat[0], data: memory_line[beat],
                        poison: r_poison_beat[beat]});
    end
    if (with_owner && !owner_first) begin
      while (r_written[head] < 2) @(posedge clk);
      for (int beat = 0; beat < 2; beat++) begin
        mesh_queue.push_back(message_beat(head, 1'b1, beat, 0));
      end
    end

    // wait for every operand, both memory beats and the owner's answer
    atomic_ready = 1'b0;
    fork
      begin
        bit all_in;
        do begin
          @(posedge clk);
          all_in = (r_written[head] == 2) && (!with_owner || snp_reported[head]);
          foreach (ops[index]) all_in &= operand_reported[ops[index].slot];
        end while (!all_in);
        atomic_ready = 1'b1;
      end
    join_none
    wait_for("atomic inputs", 4000);
    ->atomic_inputs_in;
    if (hold_for_round) @(round_sent);

    // Expected line and flags. Owner data makes the whole line, so a failed memory read under it
    // counts for nothing, and the line is poisoned when either of its beats is.
    dirty = with_owner;
    failed_read = !with_owner && (r_poison_beat[0] || r_poison_beat[1]);
    poisoned = with_owner ? (snp_poison_beat[0] || snp_poison_beat[1]) : failed_read;
    for (int beat = 0; beat < 2; beat++) begin
      line[beat] = with_owner ? snp_data[head][beat] : memory_line[beat];
    end

    // execute in order, each old value and the done report checked against the model
    foreach (ops[index]) begin
      int when;
      bit keep;
      beat_data_t old_value;
      keep = ops[index].keep || ops[index].operand_poison || poisoned;
      old_value = atomic_model(ops[index], line, keep);
      execute(ops[index], when);
      accepted.push_back(when);
      done_queue.push_back('{slot: ops[index].slot, err: keep, dirty: dirty,
                           failed: failed_read, accepted: when});
      old_expected.push_back(old_value);
      line_poison[ops[index].slot] = poisoned;
      atomics_executed++;
    end
    ex_valid <= 1'b0;
    repeat (8) @(posedge clk);

    // cycles between accepts, three for a forward
    for (int index = 1; index < accepted.size(); index++) begin
      int gap = accepted[index] - accepted[index-1];
      if (gap == 3) forwards++;
      if (index - 1 < expected_gaps.size()) begin
        check(gap == expected_gaps[index-1], $sformatf(
              "member %0d accepted %0d cycles after %0d", index, gap, expected_gaps[index-1]));
      end
    end

    // old values on client A, the final line on client B from the last member's slot
    foreach (ops[index]) begin
      old_queue.push_back('{slot: ops[index].slot, beat: ops[index].addr[5]});
      old_reads_left++;
    end
    line_data[last] = line;
    b_queue.push_back('{slot: last, beat: 1'b0});
    b_queue.push_back('{slot: last, beat: 1'b1});
    line_reads_left += 2;
    atomic_ready = 1'b0;
    fork
      begin
        while (old_reads_left > 0 || line_reads_left > 0) @(posedge clk);
        atomic_ready = 1'b1;
      end
    join_none
    wait_for("atomic read back", 4000);

    foreach (ops[index]) begin
      kind[ops[index].slot] = SLOT_IDLE;
      clear_queue.push_back(ops[index].slot);
    end
    while (clear_queue.size() > 0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // An atomic with a given old field and operand at a random aligned place in the line.
  function automatic atomic_t make_atomic(
      input int slot, input logic [3:0] opcode, input logic [2:0] atomic_op, input int size,
      input logic [127:0] value, input logic [127:0] operand, input logic [127:0] swap);
    atomic_t op;
    int bytes = 1 << size;
    int offset = $urandom_range(31) & ~(bytes - 1);
    op.slot = slot;
    op.line = 0;
    op.pass = 1'b0;
    op.pass_slot = 0;
    op.opcode = opcode;
    op.atomic_op = atomic_op;
    op.size = size;
    op.addr = {$urandom_range(1) == 1, 5'(offset)};
    op.operand = random_beat();
    op.operand_poison = 1'b0;
    op.keep = 1'b0;
    op.gap = 0;
    for (int beat = 0; beat < 2; beat++) line_data[slot][beat] = random_beat();
    for (int index = 0; index < bytes; index++) begin
      line_data[slot][op.addr[5]][(offset+index)*8+:8] = value[index*8+:8];
      op.operand[(offset+index)*8+:8] = operand[index*8+:8];
      if (opcode == `GHA_REQ_ATOMIC_COMPARE) begin
        op.operand[((offset^bytes)+index)*8+:8] = swap[index*8+:8];
      end
    end
    return op;
  endfunction

  function automatic logic [127:0] field_ones(input int size);
    return (128'd1 << (8 << size)) - 1;
  endfunction

  // a single atomic, memory data only
  task automatic single_atomic(input atomic_t op);
    atomic_t ops[$];
    int no_gaps[$];
    ops.push_back(op);
    atomic_run(ops, 1'b0, 1'b0, '{0, 0}, '{0, 0}, no_gaps);
  endtask

  // every operation and size at its edges
  task automatic atomic_edges(input int slot);
    logic [3:0] arith[2] = '{`GHA_REQ_ATOMIC_STORE, `GHA_REQ_ATOMIC_LOAD};
    for (int size = 0; size < 4; size++) begin
      logic [127:0] ones = field_ones(size);
      logic [127:0] top = 128'd1 << ((8 << size) - 1);
      for (int op_index = 0; op_index < 8; op_index++) begin
        logic [2:0] atomic_op = 3'(op_index);
        logic [3:0] opcode = arith[(size+op_index)%2];
        // carry out of the field, then random values
        if (atomic_op == `GHA_ATOP_ADD) begin
          single_atomic(make_atomic(slot, opcode, atomic_op, size, ones, 128'd1, 0));
          single_atomic(make_atomic(slot, opcode, atomic_op, size, ones, ones, 0));
        end
        // most negative against most positive, both ways round, and equal values
        if (atomic_op >= `GHA_ATOP_SMAX) begin
          single_atomic(make_atomic(slot, opcode, atomic_op, size, top, top - 1, 0));
          single_atomic(make_atomic(slot, opcode, atomic_op, size, top - 1, top, 0));
          single_atomic(make_atomic(slot, opcode, atomic_op, size, ones, 128'd0, 0));
          single_atomic(make_atomic(slot, opcode, atomic_op, size, 128'd5, 128'd5, 0));
        end
        single_atomic(make_atomic(
                      slot,
                      opcode,
                      atomic_op,
                      size,
                      {$urandom, $urandom, $urandom, $urandom} & ones,
                      {$urandom, $urandom, $urandom, $urandom} & ones,
                      0
                      ));
      end
      single_atomic(make_atomic(
                    slot,
                    `GHA_REQ_ATOMIC_SWAP,
                    3'd0,
                    size,
                    {$urandom, $urandom, $urandom, $urandom} & ones,
                    {$urandom, $urandom, $urandom, $urandom} & ones,
                    0
                    ));
    end

    // compare hit and miss on every size, 16 bytes in both halves of the beat
    for (int size = 0; size < 5; size++) begin
      logic [127:0] ones = field_ones(size);
      for (int attempt = 0; attempt < 2; attempt++) begin
        logic [127:0] value = {$urandom, $urandom, $urandom, $urandom} & ones;
        logic [127:0] swap = {$urandom, $urandom, $urandom, $urandom} & ones;
        single_atomic(make_atomic(slot, `GHA_REQ_ATOMIC_COMPARE, 3'd0, size, value, value, swap));
        single_atomic(make_atomic(
                      slot,
                      `GHA_REQ_ATOMIC_COMPARE,
                      3'd0,
                      size,
                      value,
                      value ^ (128'd1 << (8 << size) - 1),
                      swap
                      ));
      end
    end
  endtask

  // random operation, size and place on a line already set
  function automatic atomic_t random_member(input int slot, input int gap, input int beat);
    atomic_t op;
    int kind_pick = $urandom_range(9);
    op.slot = slot;
    op.line = 0;
    op.pass = 1'b0;
    op.pass_slot = 0;
    op.opcode = (kind_pick < 6) ? `GHA_REQ_ATOMIC_LOAD : (kind_pick < 7) ? `GHA_REQ_ATOMIC_STORE :
        (kind_pick < 8) ? `GHA_REQ_ATOMIC_SWAP : `GHA_REQ_ATOMIC_COMPARE;
    op.atomic_op = (op.opcode == `GHA_REQ_ATOMIC_LOAD || op.opcode == `GHA_REQ_ATOMIC_STORE) ?
        3'($urandom_range(7)) : 3'd0;
    op.size = (op.opcode == `GHA_REQ_ATOMIC_COMPARE) ? 3'($urandom_range(4)) :
        3'($urandom_range(3));
    op.addr = {beat[0], 5'($urandom_range(31) & ~((1 << op.size) - 1))};
    op.operand = random_beat();
    op.operand_poison = 1'b0;
    op.keep = 1'b0;
    op.gap = gap;
    return op;
  endfunction

  // a run over the given slots, each member passing to the next
  function automatic void chain(ref atomic_t ops[$]);
    for (int index = 0; index + 1 < ops.size(); index++) begin
      ops[index].pass = 1'b1;
      ops[index].pass_slot = ops[index+1].slot;
    end
  endfunction

  // A long run on the reserved slots, spread out, while a random round starts on the others as
  // soon as the run's inputs are in. The run executes once the round's beats are queued, so that
  // the atomics' writes meet mesh, merge and R writes.
  task automatic atomic_beside_round(input int round);
    atomic_t ops[$];
    int no_gaps[$];
    for (int index = 0; index < reserved_slots; index++) begin
      int gap = (index == 0) ? 0 : $urandom_range(4);
      ops.push_back(random_member(N_TRK - reserved_slots + index, gap, $urandom_range(1)));
    end
    chain(ops);
    for (int beat = 0; beat < 2; beat++) line_data[ops[0].slot][beat] = random_beat();
    hold_for_round = 1'b1;
    fork
      begin
        @(atomic_inputs_in);
        random_round(round);
      end
      atomic_run(ops, $urandom_range(1), $urandom_range(1), '{0, 0}, '{0, 0}, no_gaps);
    join
    hold_for_round = 1'b0;
  endtask

  task automatic atomic_runs(input int first_slot);
    atomic_t ops[$];
    int gaps[$];
    int slots[4];
    for (int index = 0; index < 4; index++) slots[index] = (first_slot + 3 * index) % N_TRK;

    // counter: four AtomicLoad ADD on one field, offered at once, one every three cycles
    ops.delete();
    for (int index = 0; index < 4; index++) begin
      atomic_t op = random_member(slots[index], 0, 1);
      op.opcode = `GHA_REQ_ATOMIC_LOAD;
      op.atomic_op = `GHA_ATOP_ADD;
      op.size = `GHA_ATSIZE_8;
      op.addr = 6'h28;
      ops.push_back(op);
    end
    chain(ops);
    for (int beat = 0; beat < 2; beat++) line_data[slots[0]][beat] = random_beat();
    atomic_run(ops, 1'b0, 1'b0, '{0, 0}, '{0, 0}, '{3, 3, 3});

    // members on alternating beats, forwarded both ways
    ops.delete();
    for (int index = 0; index < 4; index++)
      ops.push_back(random_member(slots[index], 0, index % 2));
    chain(ops);
    for (int beat = 0; beat < 2; beat++) line_data[slots[0]][beat] = random_beat();
    atomic_run(ops, 1'b0, 1'b0, '{0, 0}, '{0, 0}, '{3, 3, 3});

    // offered four and six cycles behind: the first waits a cycle, the second reads its slot
    ops.delete();
    for (int index = 0; index < 3; index++)
      ops.push_back(random_member(slots[index], 0, index % 2));
    ops[1].gap = 3;
    ops[2].gap = 5;
    chain(ops);
    for (int beat = 0; beat < 2; beat++) line_data[slots[0]][beat] = random_beat();
    atomic_run(ops, 1'b0, 1'b0, '{0, 0}, '{0, 0}, '{5, 6});

    // poisoned operand in the middle of a run, and a keep from the tracker at its end
    ops.delete();
    for (int index = 0; index < 4; index++) ops.push_back(random_member(slots[index], 0, 0));
    ops[1].operand_poison = 1'b1;
    ops[3].keep = 1'b1;
    chain(ops);
    for (int beat = 0; beat < 2; beat++) line_data[slots[0]][beat] = random_beat();
    atomic_run(ops, 1'b0, 1'b0, '{0, 0}, '{0, 0}, '{3, 3, 3});

    // owner data over memory data, owner first and memory first, passed on
    for (int order = 0; order < 2; order++) begin
      ops.delete();
      for (int index = 0; index < 2; index++) ops.push_back(random_member(slots[index], 0, index));
      chain(ops);
      for (int beat = 0; beat < 2; beat++) line_data[slots[0]][beat] = random_beat();
      atomic_run(ops, 1'b1, order == 0, '{0, 0}, '{0, 0}, '{3});
    end

    // owner data over a failed memory read: the owner's line is used and passed on
    ops.delete();
    for (int index = 0; index < 2; index++) ops.push_back(random_member(slots[index], 0, index));
    chain(ops);
    for (int beat = 0; beat < 2; beat++) line_data[slots[0]][beat] = random_beat();
    atomic_run(ops, 1'b1, 1'b0, '{1, 1}, '{0, 0}, '{3});

    // failed memory read and poisoned owner data: every member keeps the line
    ops.delete();
    for (int index = 0; index < 3; index++) ops.push_back(random_member(slots[index], 0, 1));
    chain(ops);
    for (int beat = 0; beat < 2; beat++) line_data[slots[0]][beat] = random_beat();
    atomic_run(ops, 1'b0, 1'b0, '{0, 1}, '{0, 0}, '{3, 3});
    ops.delete();
    for (int index = 0; index < 3; index++) ops.push_back(random_member(slots[index], 0, 0));
    chain(ops);
    for (int beat = 0; beat < 2; beat++) line_data[slots[0]][beat] = random_beat();
    atomic_run(ops, 1'b1, 1'b1, '{0, 0}, '{1, 0}, '{3, 3});

    // random runs with random gaps
    for (int run = 0; run < 8; run++) begin
      int length = $urandom_range(4, 1);
      ops.delete();
      for (int index = 0; index < length; index++) begin
        ops.push_back(random_member(slots[index], $urandom_range(6), $urandom_range(1)));
      end
      chain(ops);
      for (int beat = 0; beat < 2; beat++) line_data[slots[0]][beat] = random_beat();
      atomic_run(ops, $urandom_range(1), $urandom_range(1), '{0, 0}, '{0, 0}, gaps);
    end
  endtask

  initial begin
    int slot;
    string orders[$];
    int seen_credits;
    int start;

    slot = 0;
    seen_credits = 0;
    orders = '{
        "W0W1S0S1",
        "S0S1W0W1",
        "W0S0W1S1",
        "S0W0S1W1",
        "W1S0S1W0",
        "S1W1W0S0",
        "W0S1S0W1",
        "S0W1W0S1",
        "W1W0S1S0",
        "S1S0W1W0"
    };

    for (int index = 0; index < N_TRK; index++) kind[index] = SLOT_IDLE;
    slots_open = 0;
    passed = 0;
    atomic_done_count = 0;
    atomics_executed = 0;
    forwards = 0;
    stalls = 0;
    old_reads_left = 0;
    line_reads_left = 0;
    failed = 0;
    errors_expected = 0;
    cycle = 0;
    r_refused = 0;
    r_with_mesh = 0;
    merged_orders = 0;
    stash_orders = 0;
    stash_lines = 0;
    stash_failed_lines = 0;
    stash_poisoned_beats = 0;
    stash_r_merged = 0;
    stash_r_direct = 0;
    stash_reads_held = 0;
    stash_r_waits = 0;
    full_line_reads = 0;
    reserved_slots = 0;
    retried_slots = 0;
    rerouted = 0;
    r_held = 0;

    // no credit before the sweep ends
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) begin
      @(posedge clk);
      if (s_dat_crd_rtn) seen_credits++;
    end
    check(seen_credits == 0, "credit returned before the sweep ended");
    sweep_done <= 1'b1;
    start = cycle;
    while (cycle - start < 20) begin
      @(posedge clk);
      if (s_dat_crd_rtn) seen_credits++;
    end
    check(seen_credits == CREDITS, $sformatf("%0d credits granted after the sweep", seen_credits));

    // every order of the four beats, back to back and spread out, with and
    // without R beats alongside
    foreach (orders[index]) begin
      for (int spread = 0; spread < 2; spread++) begin
        for (int with_r = 0; with_r < 2; with_r++) begin
          directed_order(slot, orders[index], 1'b1, 1'b1, spread * 3, with_r[0], 1'b1);
          slot = (slot + 2) % N_TRK;
        end
      end
    end

    // one message alone, the requester's bytes with strobes or the owner's full line
    directed_order(slot, "W0W1", 1'b1, 1'b0, 0, 1'b1, 1'b1);
    slot = (slot + 2) % N_TRK;
    directed_order(slot, "W1W0", 1'b1, 1'b0, 2, 1'b0, 1'b1);
    slot = (slot + 2) % N_TRK;
    directed_order(slot, "S0S1", 1'b0, 1'b1, 0, 1'b1, 1'b0);
    slot = (slot + 2) % N_TRK;
    directed_order(slot, "S1S0", 1'b0, 1'b1, 2, 1'b0, 1'b0);
    slot = (slot + 2) % N_TRK;

    // WrData of any other request is a full line, whatever its byte enables
    // say, alone and beside owner data in both orders
    directed_order(slot, "W0W1", 1'b1, 1'b0, 0, 1'b1, 1'b0);
    slot = (slot + 2) % N_TRK;
    directed_order(slot, "W1W0", 1'b1, 1'b0, 2, 1'b0, 1'b0);
    slot = (slot + 2) % N_TRK;
    directed_order(slot, "S0S1W0W1", 1'b1, 1'b1, 0, 1'b0, 1'b0);
    slot = (slot + 2) % N_TRK;
    directed_order(slot, "W1W0S1S0", 1'b1, 1'b1, 1, 1'b1, 1'b0);
    slot = (slot + 2) % N_TRK;

    // a write retried after its broadcast, partial and full
    for (int variant = 0; variant < 4; variant++) begin
      directed_retry(slot, variant < 2, (variant % 2) * 3);
      slot = (slot + 2) % N_TRK;
    end

    // a partial write with a stash: every arrival order of WrData, owner data and R, with and
    // without owner data, reads good and failed on either beat, and poisoned messages
    begin
      string with_owner[$];
      string without_owner[$];
      stash_orders_of('{"W0", "W1", "S0", "S1", "R0", "R1"}, with_owner);
      stash_orders_of('{"W0", "W1", "R0", "R1"}, without_owner);
      foreach (with_owner[index]) begin
        automatic bit fail[2] = '{index % 4 == 1, index % 4 == 2};
        directed_stash(slot, with_owner[index], 1'b1, (index % 3 == 0) ? 0 : 3, fail,
                       index % 4 == 3);
        slot = (slot + 2) % N_TRK;
      end
      foreach (without_owner[index]) begin
        for (int variant = 0; variant < 4; variant++) begin
          automatic bit fail[2] = '{variant == 1, variant == 2};
          directed_stash(slot, without_owner[index], 1'b0, (variant % 2) * 3, fail, variant == 3);
          slot = (slot + 2) % N_TRK;
        end
      end
    end

    for (int round = 0; round < RANDOM_ROUNDS; round++) random_round(round);

    // atomics: every operation and size at its edges, then runs passing the line
    atomic_edges(3);
    atomic_runs(5);

    // atomic runs beside a random round on the other slots, so that their writes meet mesh, merge
    // and R writes in the banks
    reserved_slots = 12;
    for (int round = 0; round < 8; round++) atomic_beside_round(RANDOM_ROUNDS + round);

    // WrData without byte enables beside atomics, which must not be overtaken by its SnpRespData
    empty_be = 1'b1;
    for (int round = 0; round < 8; round++) atomic_beside_round(RANDOM_ROUNDS + 8 + round);
    empty_be = 1'b0;
    check(done_queue.size() == 0, $sformatf("%0d executes without a done report", done_queue.size()
          ));
    check(atomic_done_count == atomics_executed, "execute done count");
    check(forwards > 0, "no member took its line from the insert stage");
    check(stalls > 0, "no execute was held off");
    check(rerouted > 0, "no mesh beat met an atomic's write");
    check(r_held > 0, "no R beat met an atomic's write");

    repeat (20) @(posedge clk);
    check(expected_src.size() == 0, $sformatf("%0d dropped beats not logged", expected_src.size()));
    check(credits == CREDITS, $sformatf("mesh holds %0d credits at the end", credits));
    check(r_refused > 0, "no R beat waited for a mesh write");
    check(r_with_mesh > 0, "no R beat was written beside a mesh beat");
    check(full_line_reads > 0, "no full-line WrData with partial byte enables was read back");
    check(retried_slots == 4, "not every write was retried after its broadcast");
    check(stash_lines > 0 && stash_failed_lines > 0, "no stash line, or none after a failed read");
    check(stash_poisoned_beats > 0, "no poisoned CompData beat of a stash");
    check(stash_r_merged > 0 && stash_r_direct > 0, "stash R beats not both merged and direct");
    check(stash_reads_held > 0, "no read met an R beat held for the merge");
    check(stash_r_waits > 0, "no stash R beat waited for the merge or the decode");
    $display("dbuf: %0d stash orders, %0d stash lines, %0d after a failed read", stash_orders,
             stash_lines, stash_failed_lines);
    $display("dbuf: stash R beats %0d merged, %0d written whole, %0d waits, %0d reads held",
             stash_r_merged, stash_r_direct, stash_r_waits, stash_reads_held);
    $display("dbuf: %0d merge orders, %0d dropped beats, %0d R beats refused", merged_orders,
             errors_expected, r_refused);
    $display("dbuf: %0d full-line WrData beats with partial byte enables read back",
             full_line_reads);
    $display("dbuf: %0d atomics executed, %0d forwarded, %0d cycles held off", atomics_executed,
             forwards, stalls);
    $display("dbuf: %0d mesh beats and %0d R beats met an atomic's write", rerouted, r_held);
    $display("dbuf: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
