// Levee-USBL register block checker attachments

bind lv_usbl_regs lv_regs_checker #(
    .N_CH(N_CH),
    .N_CODES(N_CODES),
    .payload_t(lv_usbl_pkg::usbl_fix_t)
) u_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .run(u_core.run),
    .cycle(u_core.cycle),
    .nco_fword(u_core.nco_fword),
    .ddc_shift(u_core.ddc_shift),
    .w_det(u_core.w_det),
    .holdoff(u_core.holdoff),
    .code_len(u_core.code_len),
    .cable_delay(u_core.cable_delay),
    .code_chips(u_core.code_chips),
    .current(geom.current),
    .assoc_busy(geom.assoc_busy),
    .solve_busy(geom.solve_busy | ucfg.unwrap_busy),
    .irq_status(u_core.irq_status),
    .irq_enable(u_core.irq_enable),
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

bind lv_usbl_regs lv_usbl_regs_checker #(
    .N_CH(N_CH)
) u_usbl_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cycle(u_core.cycle),
    .wrap(cfg.ev_wrap),
    .current(geom.current),
    .assoc_busy(geom.assoc_busy),
    .solve_busy(geom.solve_busy),
    .unwrap_busy(ucfg.unwrap_busy),
    .bank_load(bank_load),
    .x(geom.x),
    .y(geom.y),
    .z(geom.z),
    .window(geom.window),
    .elem_mask(ucfg.elem_mask),
    .planar(ucfg.planar),
    .below(ucfg.below),
    .trim(ucfg.trim),
    .speed(ucfg.speed),
    .margin_limit(ucfg.margin_limit),
    .residual_limit(ucfg.residual_limit),
    .norm_limit(ucfg.norm_limit),
    .fix_valid(fixes.valid),
    .fix_ready(fixes.ready),
    .fix_data(fixes.data),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast)
);
