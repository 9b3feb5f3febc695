// Register block checker attachments

bind lv_regs lv_regs_checker #(
    .N_CH(N_CH),
    .N_CODES(N_CODES)
) u_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .cycle(cycle),
    .nco_fword(nco_fword),
    .ddc_shift(ddc_shift),
    .w_det(w_det),
    .holdoff(holdoff),
    .code_len(code_len),
    .cable_delay(cable_delay),
    .code_chips(code_chips),
    .current(geom.current),
    .assoc_busy(geom.assoc_busy),
    .solve_busy(geom.solve_busy),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .irq(irq),
    .fix_valid(fixes.valid),
    .fix_ready(fixes.ready),
    .fix_data(fixes.data),
    .records(records),
    .released(released),
    .buffer_push(u_queue.read_valid[1]),
    .buffer_room(u_queue.buffer_room),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast)
);

bind lv_regs lv_prop_queue u_prop_queue (
    .clk(clk),
    .rst_n(rst_n),
    .fixes_valid(fixes.valid),
    .fixes_ready(fixes.ready),
    .fixes_data(fixes.data),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast)
);
