// Directed testbench of the back-invalidation engine
`include "gha_defs.vh"

module tb_bie;

  localparam N_REQ = 4;
  localparam N_TRK = 32;
  localparam SF_SETS = 1024;
  localparam TRK_W = $clog2(N_TRK);
  localparam SET_W = $clog2(SF_SETS);
  localparam LINE_W = `GHA_LINE_W;

  logic clk;
  logic rst_n;
  logic rc_done_valid;
  logic [TRK_W-1:0] rc_done_recall_trk;
  logic [TRK_W-1:0] rc_done_miss_trk;
  logic retry_valid;
  logic [TRK_W-1:0] retry_trk;
  wire [TRK_W-1:0] fill_look_trk;
  wire [LINE_W-1:0] fill_look_line;
  wire [SET_W-1:0] fill_look_set;
  wire [TRK_W-1:0] retry_look_trk;
  wire [LINE_W-1:0] retry_look_line;
  wire [SET_W-1:0] retry_look_set;
  logic rc_avail;
  wire bi_valid;
  wire [`GHA_OP_TYPE_W-1:0] bi_type;
  wire [TRK_W-1:0] bi_trk;
  wire [TRK_W-1:0] bi_trk2;
  wire [LINE_W-1:0] bi_line;
  wire [SET_W-1:0] bi_set;
  logic bi_grant;
  logic sweep_done;
  logic [N_REQ-1:0] dom_req;
  wire [N_REQ-1:0] dom_ack;
  wire [N_REQ-1:0] online;
  wire [N_REQ-1:0] credit_grant;

  gha_bie #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK),
      .SF_SETS(SF_SETS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rc_done_valid(rc_done_valid),
      .rc_done_recall_trk(rc_done_recall_trk),
      .rc_done_miss_trk(rc_done_miss_trk),
      .retry_valid(retry_valid),
      .retry_trk(retry_trk),
      .fill_look_trk(fill_look_trk),
      .fill_look_line(fill_look_line),
      .fill_look_set(fill_look_set),
      .retry_look_trk(retry_look_trk),
      .retry_look_line(retry_look_line),
      .retry_look_set(retry_look_set),
      .rc_avail(rc_avail),
      .bi_valid(bi_valid),
      .bi_type(bi_type),
      .bi_trk(bi_trk),
      .bi_trk2(bi_trk2),
      .bi_line(bi_line),
      .bi_set(bi_set),
      .bi_grant(bi_grant),
      .sweep_done(sweep_done),
      .dom_req(dom_req),
      .exit_done('0),
      .dom_ack(dom_ack),
      .online(online),
      .credit_grant(credit_grant)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int grants[N_REQ];

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  task automatic idle_inputs();
    rc_done_valid = 1'b0;
    retry_valid = 1'b0;
    bi_grant = 1'b0;
  endtask

  always @(posedge clk) begin
    for (int r = 0; r < N_REQ; r++) if (credit_grant[r]) grants[r]++;
  end

  // expected op at S1; grant it and check the fields
  task automatic expect_op(int typ, int trk, int trk2, logic [LINE_W-1:0] line);
    int waited = 0;
    @(negedge clk);
    while (!bi_valid && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    if (!bi_valid) begin
      fail($sformatf("no op, expected type %0d for %0d", typ, trk));
      return;
    end
    if (bi_type != typ || bi_trk != trk || bi_line != line || bi_set != line[SET_W-1:0])
      fail($sformatf("op type %0d trk %0d, expected type %0d trk %0d", bi_type, bi_trk, typ, trk));
    if (typ == `GHA_OP_FILL && bi_trk2 != trk2) fail("fill names the wrong recall tracker");
    bi_grant = 1'b1;
    @(negedge clk);
    bi_grant = 1'b0;
  endtask

  function automatic logic [LINE_W-1:0] line_for(int k);
    return LINE_W'(64'h1234_0000 + k * 7);
  endfunction

  // the tracker's line and set of each index
  assign fill_look_line = line_for(int'(fill_look_trk));
  assign fill_look_set = fill_look_line[SET_W-1:0];
  assign retry_look_line = line_for(int'(retry_look_trk));
  assign retry_look_set = retry_look_line[SET_W-1:0];

  initial begin
    errors = 0;
    for (int r = 0; r < N_REQ; r++) grants[r] = 0;
    rst_n = 1'b0;
    sweep_done = 1'b0;
    dom_req = '0;
    rc_avail = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // domain entry waits for the sweep
    dom_req = 4'b0011;
    repeat (5) @(negedge clk);
    if (dom_ack != 0 || grants[0] != 0) fail("domain entry before the sweep");
    sweep_done = 1'b1;
    repeat (3) @(negedge clk);
    if (dom_ack != 4'b0011 || online != 4'b0011) fail("dom_ack not raised");
    if (grants[0] != 1 || grants[1] != 1 || grants[2] != 0) fail("credit grant not a single pulse");
    dom_req = 4'b0110;
    repeat (3) @(negedge clk);
    if (dom_ack != 4'b0111) fail("dom_ack must stay up without an exit and rise for requester 2");
    if (grants[2] != 1 || grants[0] != 1) fail("credit grants wrong after the second request");

    // three retries, then two fills that go ahead of them
    @(negedge clk);
    for (int k = 0; k < 3; k++) begin
      retry_valid = 1'b1;
      retry_trk = TRK_W'(10 + k);
      @(negedge clk);
    end
    retry_valid = 1'b0;
    rc_done_valid = 1'b1;
    rc_done_recall_trk = 5'd17;
    rc_done_miss_trk = 5'd3;
    @(negedge clk);
    rc_done_recall_trk = 5'd18;
    rc_done_miss_trk = 5'd4;
    @(negedge clk);
    idle_inputs();
    rc_avail = 1'b1;
    expect_op(`GHA_OP_FILL, 3, 17, line_for(3));
    expect_op(`GHA_OP_FILL, 4, 18, line_for(4));

    // retry 10 fails again: it keeps its place
    expect_op(`GHA_OP_RETRY, 10, 0, line_for(10));
    repeat (4) @(negedge clk);
    if (bi_valid) fail("second retry issued while one is in flight");
    retry_valid = 1'b1;
    retry_trk = 5'd10;
    @(negedge clk);
    retry_valid = 1'b0;
    expect_op(`GHA_OP_RETRY, 10, 0, line_for(10));

    // no recall tracker free: the retry waits
    rc_avail = 1'b0;
    repeat (10) @(negedge clk);
    if (bi_valid) fail("retry issued without a recall tracker");
    rc_avail = 1'b1;
    expect_op(`GHA_OP_RETRY, 11, 0, line_for(11));
    expect_op(`GHA_OP_RETRY, 12, 0, line_for(12));
    repeat (10) @(negedge clk);
    if (bi_valid) fail("op left after the queues drained");

    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
