// Solver checker attachments

bind lv_solve lv_solve_checker #(
    .T_SOLVE(T_SOLVE),
    .T_ABORT(T_ABORT)
) u_solve_checker (
    .clk(clk),
    .rst_n(rst_n),
    .jobs_valid(jobs.valid),
    .jobs_ready(jobs.ready),
    .jobs_data(jobs.data),
    .fixes_valid(fixes.valid),
    .fixes_ready(fixes.ready),
    .fixes_data(fixes.data),
    .main_op(fpe.main_op.op),
    .long_op(fpe.long_op.op),
    .solve_busy(geom.solve_busy)
);

bind lv_solve lv_prop_latency #(
    .T_SOLVE(T_SOLVE),
    .T_ABORT(T_ABORT)
) u_prop_latency (
    .clk(clk),
    .rst_n(rst_n),
    .jobs_valid(jobs.valid),
    .jobs_ready(jobs.ready),
    .jobs_aborted(jobs.data.flags.aborted),
    .fixes_valid(fixes.valid),
    .fixes_ready(fixes.ready)
);
