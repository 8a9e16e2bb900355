// The data buffer and the trackers take the execute command's tracker and fields only with
// exec_valid (the accept, the bank and operand reads, pass_go), and exec_ready only counts while
// exec_valid is set. The proof compares the command masked outside exec_valid.
`include "gha_defs.vh"

module equiv_m82 #(
    parameter N_TRK = 128
) (
    input wire clk,
    input wire rst_n,
    input wire [N_TRK-1:0] atomic_live,
    input wire [N_TRK-1:0] atomic_inputs_in,
    input wire [N_TRK-1:0] final_pend,
    input wire [N_TRK*`GHA_REQ_OP_W-1:0] opcode_flat,
    input wire [N_TRK*`GHA_ATOP_W-1:0] atomic_op_flat,
    input wire [N_TRK*`GHA_ATSIZE_W-1:0] atomic_size_flat,
    input wire [N_TRK*`GHA_OFFSET_W-1:0] atomic_offset_flat,
    input wire [N_TRK-1:0] has_next,
    input wire [N_TRK*$clog2(N_TRK)-1:0] next_flat,
    input wire free_valid,
    input wire [$clog2(N_TRK)-1:0] free_trk,
    input wire exec_ready,
    input wire exec_done_valid,
    input wire [$clog2(N_TRK)-1:0] exec_done_trk,
    output wire exec_valid,
    output wire [$clog2(N_TRK)-1:0] exec_trk,
    output wire [`GHA_REQ_OP_W-1:0] exec_opcode,
    output wire [`GHA_ATOP_W-1:0] exec_atomic_op,
    output wire [`GHA_ATSIZE_W-1:0] exec_size,
    output wire [`GHA_OFFSET_W-1:0] exec_offset,
    output wire exec_pass,
    output wire [$clog2(N_TRK)-1:0] exec_pass_trk,
    output wire pass_go,
    output wire [$clog2(N_TRK)-1:0] pass_from,
    output wire [$clog2(N_TRK)-1:0] pass_to,
    output wire [N_TRK-1:0] exec_done,
    output wire [N_TRK-1:0] exec_started,
    output wire evt_atomic_exec,
    output wire evt_line_pass
);

  localparam TRK_W = $clog2(N_TRK);

  // kept internal, so that the proof does not cut the mask at them
  wire [TRK_W-1:0] raw_trk;
  wire [`GHA_REQ_OP_W-1:0] raw_opcode;
  wire [`GHA_ATOP_W-1:0] raw_atomic_op;
  wire [`GHA_ATSIZE_W-1:0] raw_size;
  wire [`GHA_OFFSET_W-1:0] raw_offset;
  wire [TRK_W-1:0] raw_pass_from;

  gha_trk_atomic #(
      .N_TRK(N_TRK)
  ) u_atomic (
      .clk               (clk),
      .rst_n             (rst_n),
      .atomic_live       (atomic_live),
      .atomic_inputs_in  (atomic_inputs_in),
      .final_pend        (final_pend),
      .opcode_flat       (opcode_flat),
      .atomic_op_flat    (atomic_op_flat),
      .atomic_size_flat  (atomic_size_flat),
      .atomic_offset_flat(atomic_offset_flat),
      .has_next          (has_next),
      .next_flat         (next_flat),
      .free_valid        (free_valid),
      .free_trk          (free_trk),
      .exec_valid        (exec_valid),
      .exec_trk          (raw_trk),
      .exec_opcode       (raw_opcode),
      .exec_atomic_op    (raw_atomic_op),
      .exec_size         (raw_size),
      .exec_offset       (raw_offset),
      .exec_pass         (exec_pass),
      .exec_pass_trk     (exec_pass_trk),
      .exec_ready        (exec_ready),
      .pass_go           (pass_go),
      .pass_from         (raw_pass_from),
      .pass_to           (pass_to),
      .exec_done_valid   (exec_done_valid),
      .exec_done_trk     (exec_done_trk),
      .exec_done         (exec_done),
      .exec_started      (exec_started),
      .evt_atomic_exec   (evt_atomic_exec),
      .evt_line_pass     (evt_line_pass)
  );

  // The command fields other than the tracker have no reset, so they are masked as well.
  assign exec_trk = exec_valid ? raw_trk : {TRK_W{1'b0}};
  assign exec_opcode = exec_valid ? raw_opcode : {`GHA_REQ_OP_W{1'b0}};
  assign exec_atomic_op = exec_valid ? raw_atomic_op : {`GHA_ATOP_W{1'b0}};
  assign exec_size = exec_valid ? raw_size : {`GHA_ATSIZE_W{1'b0}};
  assign exec_offset = exec_valid ? raw_offset : {`GHA_OFFSET_W{1'b0}};
  assign pass_from = exec_valid ? raw_pass_from : {TRK_W{1'b0}};

endmodule
