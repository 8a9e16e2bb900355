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

// Handoff budget
bind gha_top gha_handoff_checker #(
    .N_TRK  (N_TRK),
    .SF_SETS(SF_SETS)
) u_handoff_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_rsp_valid(s_rsp_valid),
    .s_rsp_opcode(s_rsp_opcode),
    .s_rsp_htid(s_rsp_htid),
    .ack_armed(u_trk.u_chain.ack_armed),
    .snp_armed(u_trk.u_chain.snp_armed),
    .ack_exp(u_trk.u_chain.ack_exp),
    .has_next(u_trk.u_chain.has_next),
    .next_flat(u_trk.u_chain.next_flat),
    .set_flat(u_trk.u_chain.set_flat),
    .hf_queue_valid(u_trk.u_chain.hf_queue_valid),
    .pipe_set_valid(u_sf.pipe_set_valid),
    .pipe_set(u_sf.pipe_set),
    .issue_bank_ok(u_sf.u_issue.issue_bank_ok),
    .walk_turn(u_sf.u_issue.walk_turn),
    .snp_cur_valid(u_snp.cur_valid_reg),
    .snp_rd_pending(u_snp.rd_pending_reg),
    .snp_queue_empty(u_snp.queue_empty),
    .snp_credit_any(u_snp.credit_reg != 0),
    .ar_queue_empty(u_axi.ar_queue_empty),
    .ar_fetch_valid(u_axi.fetch_valid_reg),
    .ar_free(u_axi.ar_free),
    .rd_slot_free(u_axi.rd_slot_free),
    .m_snp_valid(m_snp_valid),
    .m_snp_htid(m_snp_htid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arid(m_axi_arid),
    .free_valid(u_trk.u_chain.free_valid),
    .free_trk(u_trk.u_chain.free_trk)
);
