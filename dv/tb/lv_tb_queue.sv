// Job queue push monitor

module lv_tb_queue #(
    parameter type header_t = lv_pkg::job_t
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    // verilator lint_off UNUSEDSIGNAL
    input header_t header
    // verilator lint_on UNUSEDSIGNAL
);

  // Log the code and ABORTED flag of every job as association queues it
  always_ff @(posedge clk) begin
    if (rst_n && push) lv_tb.u_monitor.note_push(header.code, header.flags.aborted);
  end

endmodule

// Take the header type from the queue, because the phase build of association queues a wider job
bind lv_assoc_queue lv_tb_queue #(
    .header_t(type(header))
) u_tb_queue (
    .clk   (clk),
    .rst_n (rst_n),
    .push  (push),
    .header(header)
);
