// Atomic execution in the data buffer
`include "gha_defs.vh"

// An accepted execute reads the target beat of its slot and its operand in the same cycle, runs
// them through the ALU and writes the new beat four cycles later, together with the old value
// into the operand entry. When the line is passed, the other beat and the line's flags ride along
// and land in the successor's slot in that same cycle, so both beats arrive at once. A successor
// accepted exactly three cycles behind its predecessor takes the line from the predecessor's
// insert stage instead of its slot, which is how a run reaches one atomic every third cycle.
module gha_dbuf_exec #(
    parameter N_TRK = 128
) (
    input wire clk,
    input wire rst_n,

    // execute command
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

    // state of the executing slot, looked up with ex_trk
    input wire [1:0] slot_poison,
    input wire slot_dirty,
    input wire slot_failed,
    input wire operand_poison,
    input wire operand_beat,

    // reads in the accept cycle, data one cycle later
    output wire [1:0] rd_bank,
    output wire rd_operand,
    input wire [`GHA_DATA_W-1:0] bank0_rd_data,
    input wire [`GHA_DATA_W-1:0] bank1_rd_data,
    input wire [`GHA_DATA_W-1:0] operand_rd_data,

    // line writes, and the banks written in the next cycle
    output wire [1:0] wr_bank,
    output wire [$clog2(N_TRK)-1:0] wr_trk,
    output wire [`GHA_DATA_W-1:0] wr_data0,
    output wire [`GHA_DATA_W-1:0] wr_data1,
    output wire [1:0] wr_bank_next,
    output wire pass_valid,
    output wire [1:0] pass_poison,
    output wire pass_dirty,
    output wire pass_failed,

    // old value into the operand entry
    output wire old_wr_valid,
    output wire [$clog2(N_TRK)-1:0] old_wr_trk,
    output wire [`GHA_DATA_W-1:0] old_wr_data,

    // done report
    output wire ex_done_valid,
    output wire [$clog2(N_TRK)-1:0] ex_done_trk,
    output wire ex_done_err,
    output wire ex_done_dirty,
    output wire ex_done_failed
);

  localparam TRK_W = $clog2(N_TRK);
  localparam DATA_W = `GHA_DATA_W;
  localparam ALU_W = 256;

  // pipeline stages, named after the ALU stage the atomic sits in
  reg read_valid_reg;
  reg align_valid_reg;
  reg operate_valid_reg;
  reg insert_valid_reg;
  reg [TRK_W-1:0] read_trk_reg;
  reg [TRK_W-1:0] align_trk_reg;
  reg [TRK_W-1:0] operate_trk_reg;
  reg [TRK_W-1:0] insert_trk_reg;
  reg [TRK_W-1:0] read_dest_reg;
  reg [TRK_W-1:0] align_dest_reg;
  reg [TRK_W-1:0] operate_dest_reg;
  reg [TRK_W-1:0] insert_dest_reg;
  reg read_pass_reg;
  reg align_pass_reg;
  reg operate_pass_reg;
  reg insert_pass_reg;
  reg read_beat_reg;
  reg align_beat_reg;
  reg operate_beat_reg;
  reg insert_beat_reg;
  reg read_err_reg;
  reg align_err_reg;
  reg operate_err_reg;
  reg insert_err_reg;
  reg [1:0] read_poison_reg;
  reg [1:0] align_poison_reg;
  reg [1:0] operate_poison_reg;
  reg [1:0] insert_poison_reg;
  reg read_dirty_reg;
  reg align_dirty_reg;
  reg operate_dirty_reg;
  reg insert_dirty_reg;
  reg read_failed_reg;
  reg align_failed_reg;
  reg operate_failed_reg;
  reg insert_failed_reg;

  // The successor's slot is written in its predecessor's insert cycle. Three cycles behind, we
  // forward from the insert stage. One or two cycles behind, the result is not there yet, and
  // four behind, the slot read would miss the write while the insert stage may already hold
  // another result, so in those cases the command waits.
  wire read_hit = read_valid_reg && read_pass_reg && (read_dest_reg == ex_trk);
  wire align_hit = align_valid_reg && align_pass_reg && (align_dest_reg == ex_trk);
  wire operate_hit = operate_valid_reg && operate_pass_reg && (operate_dest_reg == ex_trk);
  wire insert_hit = insert_valid_reg && insert_pass_reg && (insert_dest_reg == ex_trk);

  assign ex_ready = !(read_hit || align_hit || insert_hit);
  wire accept = ex_valid && ex_ready;
  wire beat = ex_offset[5];

  // line flags, from the predecessor when forwarded
  wire [1:0] line_poison = operate_hit ? operate_poison_reg : slot_poison;
  wire line_dirty = operate_hit ? operate_dirty_reg : slot_dirty;
  wire line_failed = operate_hit ? operate_failed_reg : slot_failed;
  wire keep = ex_keep || operand_poison || (operand_beat != beat) || (|line_poison) || line_failed;

  assign rd_bank = {beat || ex_pass, !beat || ex_pass} & {2{accept}};
  assign rd_operand = accept;

  // read stage
  reg read_forward_reg;
  reg read_pred_beat_reg;
  reg [`GHA_REQ_OP_W-1:0] read_opcode_reg;
  reg [`GHA_ATOP_W-1:0] read_atomic_op_reg;
  reg [`GHA_ATSIZE_W-1:0] read_size_reg;
  reg [4:0] read_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      align_valid_reg <= 1'b0;
      operate_valid_reg <= 1'b0;
      insert_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= accept;
      align_valid_reg <= read_valid_reg;
      operate_valid_reg <= align_valid_reg;
      insert_valid_reg <= operate_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      read_trk_reg <= ex_trk;
      read_dest_reg <= ex_pass ? ex_pass_trk : ex_trk;
      read_pass_reg <= ex_pass;
      read_beat_reg <= beat;
      read_err_reg <= keep;
      read_poison_reg <= line_poison;
      read_dirty_reg <= line_dirty;
      read_failed_reg <= line_failed;
      read_forward_reg <= operate_hit;
      read_pred_beat_reg <= operate_beat_reg;
      read_opcode_reg <= ex_opcode;
      read_atomic_op_reg <= ex_atomic_op;
      read_size_reg <= ex_size;
      read_offset_reg <= ex_offset[4:0];
    end
    if (read_valid_reg) begin
      align_trk_reg <= read_trk_reg;
      align_dest_reg <= read_dest_reg;
      align_pass_reg <= read_pass_reg;
      align_beat_reg <= read_beat_reg;
      align_err_reg <= read_err_reg;
      align_poison_reg <= read_poison_reg;
      align_dirty_reg <= read_dirty_reg;
      align_failed_reg <= read_failed_reg;
    end
    if (align_valid_reg) begin
      operate_trk_reg <= align_trk_reg;
      operate_dest_reg <= align_dest_reg;
      operate_pass_reg <= align_pass_reg;
      operate_beat_reg <= align_beat_reg;
      operate_err_reg <= align_err_reg;
      operate_poison_reg <= align_poison_reg;
      operate_dirty_reg <= align_dirty_reg;
      operate_failed_reg <= align_failed_reg;
    end
    if (operate_valid_reg) begin
      insert_trk_reg <= operate_trk_reg;
      insert_dest_reg <= operate_dest_reg;
      insert_pass_reg <= operate_pass_reg;
      insert_beat_reg <= operate_beat_reg;
      insert_err_reg <= operate_err_reg;
      insert_poison_reg <= operate_poison_reg;
      insert_dirty_reg <= operate_dirty_reg;
      insert_failed_reg <= operate_failed_reg;
    end
  end

  // beats of the line at the read stage
  wire [ALU_W-1:0] bank0_beat = bank0_rd_data;
  wire [ALU_W-1:0] bank1_beat = bank1_rd_data;
  wire [ALU_W-1:0] operand_beat_data = operand_rd_data;
  wire [ALU_W-1:0] alu_new_beat;
  wire [ALU_W-1:0] alu_old_value;
  reg [ALU_W-1:0] carry_align_reg;
  reg [ALU_W-1:0] carry_operate_reg;
  reg [ALU_W-1:0] carry_insert_reg;
  wire forward_same = read_forward_reg && (read_beat_reg == read_pred_beat_reg);
  wire forward_other = read_forward_reg && (read_beat_reg != read_pred_beat_reg);

  // The old beat never comes from the ALU output here, since a forward of the same beat goes
  // through the ALU's own input, which keeps the run's loop inside the ALU.
  wire [ALU_W-1:0] bank_target = read_beat_reg ? bank1_beat : bank0_beat;
  wire [ALU_W-1:0] bank_other = read_beat_reg ? bank0_beat : bank1_beat;
  wire [ALU_W-1:0] old_beat = forward_other ? carry_insert_reg : bank_target;
  wire [ALU_W-1:0] other_beat = forward_same ? carry_insert_reg :
      forward_other ? alu_new_beat : bank_other;

  // other beat of a passed line
  always @(posedge clk) begin
    if (read_valid_reg && read_pass_reg) begin
      carry_align_reg <= other_beat;
    end
    if (align_valid_reg && align_pass_reg) begin
      carry_operate_reg <= carry_align_reg;
    end
    if (operate_valid_reg && operate_pass_reg) begin
      carry_insert_reg <= carry_operate_reg;
    end
  end

  wire alu_valid;
  wire [TRK_W-1:0] alu_tag;

  gha_dbuf_alu #(
      .TAG_W(TRK_W)
  ) u_alu (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (read_valid_reg),
      .s_opcode     (read_opcode_reg),
      .s_atomic_op  (read_atomic_op_reg),
      .s_size       (read_size_reg),
      .s_offset     (read_offset_reg),
      .s_old_beat   (old_beat),
      .s_old_forward(forward_same),
      .s_operand    (operand_beat_data),
      .s_keep       (read_err_reg),
      .s_tag        (read_trk_reg),
      .m_valid      (alu_valid),
      .m_tag        (alu_tag),
      .m_new_beat   (alu_new_beat),
      .m_old_value  (alu_old_value)
  );

  // writes in the insert cycle
  wire [ALU_W-1:0] beat0_data = insert_beat_reg ? carry_insert_reg : alu_new_beat;
  wire [ALU_W-1:0] beat1_data = insert_beat_reg ? alu_new_beat : carry_insert_reg;

  assign wr_bank = {insert_beat_reg || insert_pass_reg, !insert_beat_reg || insert_pass_reg} &
      {2{insert_valid_reg}};
  assign wr_bank_next = {operate_beat_reg || operate_pass_reg, !operate_beat_reg ||
      operate_pass_reg} & {2{operate_valid_reg}};
  assign wr_trk = insert_dest_reg;
  assign wr_data0 = beat0_data[DATA_W-1:0];
  assign wr_data1 = beat1_data[DATA_W-1:0];
  assign pass_valid = insert_valid_reg && insert_pass_reg;
  assign pass_poison = insert_poison_reg;
  assign pass_dirty = insert_dirty_reg;
  assign pass_failed = insert_failed_reg;
  assign old_wr_valid = alu_valid;
  assign old_wr_trk = alu_tag;
  assign old_wr_data = alu_old_value[DATA_W-1:0];

  // done report
  reg done_valid_reg;
  reg [TRK_W-1:0] done_trk_reg;
  reg done_err_reg;
  reg done_dirty_reg;
  reg done_failed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= insert_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (insert_valid_reg) begin
      done_trk_reg <= insert_trk_reg;
      done_err_reg <= insert_err_reg;
      done_dirty_reg <= insert_dirty_reg;
      done_failed_reg <= insert_failed_reg;
    end
  end

  assign ex_done_valid = done_valid_reg;
  assign ex_done_trk = done_trk_reg;
  assign ex_done_err = done_err_reg;
  assign ex_done_dirty = done_dirty_reg;
  assign ex_done_failed = done_failed_reg;

endmodule
