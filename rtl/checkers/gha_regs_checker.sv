// Assertions of the APB slave, error log and interrupts
`include "gha_defs.vh"

module gha_regs_checker #(
    parameter INT_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic sweep_done,
    input logic sweep_last,

    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [`GHA_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [3:0] s_apb_pstrb,
    input logic [31:0] s_apb_prdata,
    input logic s_apb_pready,
    input logic s_apb_pslverr,
    input logic irq,

    input logic inj_arm,
    input logic inj_done,
    input logic write_inject,
    input logic evc_clear,
    input logic hwm_clear,
    input logic write,
    input logic stash_en,
    input logic write_stash_ctrl,

    input logic log_valid_reg,
    input logic clear_valid,
    input logic capture,
    input logic [31:0] err_count_reg,
    input logic clear_count,
    input logic [INT_W-1:0] int_raw_reg,
    input logic [INT_W-1:0] int_enable_reg
);

  wire access = s_apb_psel && s_apb_penable;

  // reply timing
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |-> access);
  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |=> !s_apb_pready);
  a_ready_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> !s_apb_pready);
  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !s_apb_pready && (sweep_done || sweep_last) |=> s_apb_pready);
  a_ready_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |-> sweep_done);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_apb_pready);
  a_slverr_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready);
  a_prdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(s_apb_prdata) |-> s_apb_pready);

  // master side, held through the access
  a_master_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !s_apb_pready |=> s_apb_psel && s_apb_penable && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ));

  // pulses only from a write
  a_evc_clear_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) evc_clear |-> write);
  a_hwm_clear_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) hwm_clear |-> write);
  a_write_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> s_apb_pready && s_apb_pwrite);

  // injection arm
  a_arm_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      inj_arm && !inj_done && !write_inject |=> inj_arm);
  a_done_clears_arm :
  assert property (@(posedge clk) disable iff (!rst_n) inj_done && !write_inject |=> !inj_arm);

  // stash enable: set by reset, then moved only by a write of STASH_CTRL
  a_stash_en_reset :
  assert property (@(posedge clk) $past(!rst_n) && rst_n |-> stash_en);
  a_stash_en_from_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$stable(stash_en) |-> $past(write_stash_ctrl && s_apb_pstrb[0]));
  a_stash_en_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_stash_ctrl && s_apb_pstrb[0] |=> stash_en == $past(s_apb_pwdata[0]));

  // error log
  a_log_held :
  assert property (@(posedge clk) disable iff (!rst_n) log_valid_reg && !clear_valid |=> log_valid_reg);
  a_capture_needs_open :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> !log_valid_reg || clear_valid);
  a_count_never_falls :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_count |=> err_count_reg >= $past(
      err_count_reg
  ));

  // interrupt line
  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(
      |(int_raw_reg & int_enable_reg)
  ));

endmodule

bind gha_regs gha_regs_checker #(
    .INT_W(INT_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sweep_done(sweep_done),
    .sweep_last(sweep_last),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pstrb(s_apb_pstrb),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq(irq),
    .inj_arm(inj_arm),
    .inj_done(inj_done),
    .write_inject(write_inject),
    .evc_clear(evc_clear),
    .hwm_clear(hwm_clear),
    .write(write),
    .stash_en(stash_en),
    .write_stash_ctrl(write_stash_ctrl),
    .log_valid_reg(log_valid_reg),
    .clear_valid(clear_valid),
    .capture(capture),
    .err_count_reg(err_count_reg),
    .clear_count(clear_count),
    .int_raw_reg(int_raw_reg),
    .int_enable_reg(int_enable_reg)
);
