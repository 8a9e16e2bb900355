// Shadow copies of the RAM wrappers for the inclusion check
bind gha_ram_sp gha_tb_ram_shadow #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_shadow (
    .clk(clk),
    .ce(ce),
    .we(we),
    .addr(addr),
    .wdata(wdata)
);

// Debug unit assertions
bind gha_dbg gha_dbg_checker u_dbg_checker (
    .clk(clk),
    .rst_n(rst_n),
    .dbg_reg_read(dbg_reg_read),
    .window_read(u_regs.in_rd_data),
    .dbg_reg_rdata(dbg_reg_rdata),
    .int_trigger(int_trigger),
    .int_fail(int_fail),
    .int_done(int_done),
    .armed(u_core.u_trigger.armed),
    .sample_trigger(u_core.sample_trigger),
    .state(trig_state),
    .cnt_value(cnt_value),
    .running(trace_running),
    .open(u_core.u_trace.open_reg),
    .done(trace_done),
    .wrapped(trace_wrapped),
    .mode_circular(mode_circular),
    .cmd_start(cmd_start),
    .store(u_core.u_trace.store),
    .load(u_core.u_trace.load_reg),
    .close(u_core.u_trace.close),
    .wr_ptr(trace_wr_ptr),
    .entry_time(u_core.u_trace.entry_low_reg[95:64]),
    .ram_ce(u_core.u_trace.u_ram.ce),
    .ram_we(u_core.u_trace.u_ram.we)
);
