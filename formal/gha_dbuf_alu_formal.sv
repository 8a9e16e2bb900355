// Formal harness of the atomic ALU against a reference expression
`default_nettype none
`include "gha_defs.vh"

module gha_dbuf_alu_formal #(
    parameter GROUP = 0
) (
    input wire clk,
    input wire rst_n,
    input wire s_valid,
    input wire [`GHA_REQ_OP_W-1:0] s_opcode,
    input wire [`GHA_ATOP_W-1:0] s_atomic_op,
    input wire [`GHA_ATSIZE_W-1:0] s_size,
    input wire [4:0] s_offset,
    input wire [255:0] s_old_beat,
    input wire s_old_forward,
    input wire [255:0] s_operand,
    input wire s_keep,
    input wire [6:0] s_tag
);

  // operation groups, one a task
  localparam GROUP_ADD = 0;
  localparam GROUP_LOGIC = 1;
  localparam GROUP_MINMAX = 2;
  localparam GROUP_SWAP = 3;
  localparam GROUP_COMPARE = 4;

  wire m_valid;
  wire [6:0] m_tag;
  wire [255:0] m_new_beat;
  wire [255:0] m_old_value;

  gha_dbuf_alu #(
      .TAG_W(7)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_valid),
      .s_opcode(s_opcode),
      .s_atomic_op(s_atomic_op),
      .s_size(s_size),
      .s_offset(s_offset),
      .s_old_beat(s_old_beat),
      .s_old_forward(s_old_forward),
      .s_operand(s_operand),
      .s_keep(s_keep),
      .s_tag(s_tag),
      .m_valid(m_valid),
      .m_tag(m_tag),
      .m_new_beat(m_new_beat),
      .m_old_value(m_old_value)
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // well-formed requests of the task's group
  wire arith = (s_opcode == `GHA_REQ_ATOMIC_STORE) || (s_opcode == `GHA_REQ_ATOMIC_LOAD);
  wire [5:0] bytes = 6'd1 << s_size;
  wire aligned = (({1'b0, s_offset} & (bytes - 6'd1)) == 6'd0);
  reg group_ok;

  always @(*) begin
    case (GROUP)
      GROUP_ADD: group_ok = arith && s_atomic_op == `GHA_ATOP_ADD;
      GROUP_LOGIC:
      group_ok = arith && (s_atomic_op == `GHA_ATOP_CLR || s_atomic_op == `GHA_ATOP_EOR ||
                           s_atomic_op == `GHA_ATOP_SET);
      GROUP_MINMAX: group_ok = arith && s_atomic_op >= `GHA_ATOP_SMAX;
      GROUP_SWAP: group_ok = s_opcode == `GHA_REQ_ATOMIC_SWAP && s_atomic_op == 3'd0;
      default: group_ok = s_opcode == `GHA_REQ_ATOMIC_COMPARE && s_atomic_op == 3'd0;
    endcase
  end

  wire size_ok = (s_opcode == `GHA_REQ_ATOMIC_COMPARE) ? (s_size <= `GHA_ATSIZE_16) :
      (s_size <= `GHA_ATSIZE_8);

  always @(*) begin
    if (!started) assume (!rst_n);
    if (s_valid) assume (group_ok && size_ok && aligned);
  end

  // reference shared with the checker
  `include "gha_dbuf_alu_ref.vh"

  wire [255:0] old_beat = s_old_forward ? m_new_beat : s_old_beat;
  wire [255:0] expect_new = gha_dbuf_alu_new_beat(
      s_opcode, s_atomic_op, s_size, s_offset, old_beat, s_operand, s_keep
  );
  wire [255:0] expect_old = old_beat & gha_dbuf_alu_lanes(s_size, s_offset);

  // three cycles of expectations
  reg [2:0] pipe_valid;
  reg [6:0] pipe_tag[0:2];
  reg [255:0] pipe_new[0:2];
  reg [255:0] pipe_old[0:2];
  reg have_result;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid  <= 3'b000;
      have_result <= 1'b0;
    end else begin
      pipe_valid  <= {pipe_valid[1:0], s_valid};
      have_result <= have_result || m_valid;
    end
    pipe_tag[0] <= s_tag;
    pipe_new[0] <= expect_new;
    pipe_old[0] <= expect_old;
    pipe_tag[1] <= pipe_tag[0];
    pipe_new[1] <= pipe_new[0];
    pipe_old[1] <= pipe_old[0];
    pipe_tag[2] <= pipe_tag[1];
    pipe_new[2] <= pipe_new[1];
    pipe_old[2] <= pipe_old[1];
  end

  // results
  always @(*) begin
    if (rst_n && started) begin
      assert (m_valid == pipe_valid[2]);
      if (m_valid) begin
        assert (m_tag == pipe_tag[2]);
        assert (m_new_beat == pipe_new[2]);
        assert (m_old_value == pipe_old[2]);
      end
    end
  end

  // the new beat waits for a later forward
  reg [255:0] last_new;
  always @(posedge clk) last_new <= m_new_beat;
  always @(*) begin
    if (rst_n && started && have_result && !m_valid) assert (m_new_beat == last_new);
  end

  // every size of the group, and a forward
  always @(*) begin
    if (rst_n && started) begin
      cover (m_valid && pipe_valid[0] && s_old_forward == 1'b0);
      cover (s_valid && s_old_forward && m_valid && s_size == `GHA_ATSIZE_1);
      cover (s_valid && s_old_forward && m_valid && s_size == `GHA_ATSIZE_8);
    end
  end

endmodule
