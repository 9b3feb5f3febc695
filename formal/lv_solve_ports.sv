// Solver with plain ports

module lv_solve_ports
  import lv_pkg::*;
#(
    parameter int unsigned N_CH = 8
) (
    input logic clk,
    input logic rst_n,

    // Geometry
    input  logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] geom_x,
    input  logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] geom_y,
    input  logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] geom_z,
    output logic [BANKS-1:0]                        solve_busy,

    // Jobs and records
    input  logic jobs_valid,
    input  job_t jobs_data,
    output logic jobs_ready,
    output logic fixes_valid,
    output fix_t fixes_data,
    input  logic fixes_ready,

    // Engine
    output fpe_main_t                  main_op,
    output fpe_long_t                  long_op,
    output logic      [          31:0] ext_data,
    output logic      [FPE_ADDR_W-1:0] rd_addr,
    input  logic      [          31:0] rd_data,
    input  logic      [ FPE_PREDS-1:0] preds
);

  lv_geom_if #(
      .N_CH(N_CH)
  ) geom (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(job_t)
  ) jobs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(fix_t)
  ) fixes (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_fpe_if fpe (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Interface wiring
  assign geom.x = geom_x;
  assign geom.y = geom_y;
  assign geom.z = geom_z;
  assign solve_busy = geom.solve_busy;
  assign jobs.valid = jobs_valid;
  assign jobs.data = jobs_data;
  assign jobs_ready = jobs.ready;
  assign fixes_valid = fixes.valid;
  assign fixes_data = fixes.data;
  assign fixes.ready = fixes_ready;
  assign main_op = fpe.main_op;
  assign long_op = fpe.long_op;
  assign ext_data = fpe.ext_data;
  assign rd_addr = fpe.rd_addr;
  assign fpe.rd_data = rd_data;
  assign fpe.preds = preds;

  lv_solve #(
      .N_CH(N_CH)
  ) u_solve (
      .clk  (clk),
      .rst_n(rst_n),
      .geom (geom),
      .jobs (jobs),
      .fixes(fixes),
      .fpe  (fpe)
  );

endmodule
