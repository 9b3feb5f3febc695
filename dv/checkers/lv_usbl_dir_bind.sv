// Direction solve checker attachments

bind lv_usbl_dir lv_usbl_dir_checker #(
    .T_DIR  (T_DIR),
    .T_ABORT(T_ABORT),
    .T_UFIX (lv_usbl_pkg::T_UFIX)
) u_dir_checker (
    .clk(clk),
    .rst_n(rst_n),
    .jobs_valid(ujobs.valid),
    .jobs_ready(ujobs.ready),
    .jobs_aborted(ujobs.data.flags.aborted),
    .jobs_bank(ujobs.data.bank),
    .jobs_code(ujobs.data.code),
    .jobs_t_ref(ujobs.data.t_ref),
    .jobs_close_cycle(ujobs.data.close_cycle),
    .fixes_valid(fixes.valid),
    .fixes_ready(fixes.ready),
    .fixes_status(fixes.data.status),
    .fixes_bank(fixes.data.bank),
    .fixes_code(fixes.data.code),
    .fixes_t_ref(fixes.data.t_ref),
    .fixes_release_cycle(fixes.data.release_cycle),
    .fixes_ux(fixes.data.ux),
    .fixes_uy(fixes.data.uy),
    .fixes_uz(fixes.data.uz),
    .fixes_rho(fixes.data.rho),
    .main_op(fpe.main_op.op),
    .long_op(fpe.long_op.op),
    .solve_busy(geom.solve_busy)
);
