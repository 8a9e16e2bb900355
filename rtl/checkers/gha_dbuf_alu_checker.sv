// Bound assertions for the atomic ALU
`include "gha_defs.vh"

module gha_dbuf_alu_checker #(
    parameter TAG_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic [`GHA_REQ_OP_W-1:0] s_opcode,
    input logic [`GHA_ATOP_W-1:0] s_atomic_op,
    input logic [`GHA_ATSIZE_W-1:0] s_size,
    input logic [4:0] s_offset,
    input logic [255:0] s_old_beat,
    input logic s_old_forward,
    input logic [255:0] s_operand,
    input logic s_keep,
    input logic [TAG_W-1:0] s_tag,
    input logic m_valid,
    input logic [TAG_W-1:0] m_tag,
    input logic [255:0] m_new_beat,
    input logic [255:0] m_old_value
);

  // reference shared with the proof
  `include "gha_dbuf_alu_ref.vh"

  wire [255:0] old_beat = s_old_forward ? m_new_beat : s_old_beat;
  wire [255:0] expect_new = gha_dbuf_alu_new_beat(
      s_opcode, s_atomic_op, s_size, s_offset, old_beat, s_operand, s_keep
  );
  wire [255:0] expect_old = old_beat & gha_dbuf_alu_lanes(s_size, s_offset);

  // well-formed input, as the tracker checks it at ingress
  wire [5:0] bytes = 6'd1 << s_size;
  wire arith = (s_opcode == `GHA_REQ_ATOMIC_STORE) || (s_opcode == `GHA_REQ_ATOMIC_LOAD);
  wire aligned = (({1'b0, s_offset} & (bytes - 6'd1)) == 6'd0);
  wire size_ok = (s_opcode == `GHA_REQ_ATOMIC_COMPARE) ? (s_size <= `GHA_ATSIZE_16) :
      (s_size <= `GHA_ATSIZE_8);
  wire op_ok = arith || ((s_opcode == `GHA_REQ_ATOMIC_SWAP ||
      s_opcode == `GHA_REQ_ATOMIC_COMPARE) && s_atomic_op == 3'd0);

  // expectations three cycles on, and the last result for the hold check
  logic [2:0] pipe_valid;
  logic [TAG_W-1:0] pipe_tag[3];
  logic [255:0] pipe_new[3];
  logic [255:0] pipe_old[3];
  logic [255:0] last_new;
  logic have_result;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid  <= '0;
      have_result <= 1'b0;
    end else begin
      pipe_valid <= {pipe_valid[1:0], s_valid};
      if (m_valid) have_result <= 1'b1;
    end
    pipe_tag <= '{s_tag, pipe_tag[0], pipe_tag[1]};
    pipe_new <= '{expect_new, pipe_new[0], pipe_new[1]};
    pipe_old <= '{expect_old, pipe_old[0], pipe_old[1]};
    last_new <= m_new_beat;
  end

  a_well_formed :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> op_ok && size_ok && aligned);

  a_result_timing :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == pipe_valid[2]);

  a_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> m_tag == pipe_tag[2] && m_new_beat == pipe_new[2] && m_old_value == pipe_old[2]);

  // a forward may come any time after the result
  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      have_result && !m_valid |-> m_new_beat == last_new);

endmodule

bind gha_dbuf_alu gha_dbuf_alu_checker #(
    .TAG_W(TAG_W)
) u_checker (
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
