// Direction solve latency proof

module lv_direction_proof
  import lv_pkg::*;
  import lv_usbl_pkg::*;
#(
    parameter int unsigned N_CH = 2
) (
    input logic clk,
    input logic rst_n,

    input logic      ujobs_valid,
    input usbl_job_t ujobs_data,
    input logic      fixes_ready,

    input logic [NCO_W-1:0] nco_fword,
    input logic [N_CH-1:0][CABLE_W-1:0] cable_delay,
    input logic [BANKS-1:0] planar,
    input logic [BANKS-1:0] below,
    input logic [BANKS-1:0][SPEED_W-1:0] speed,
    input logic [31:0] residual_limit,
    input logic [31:0] norm_limit,

    input logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] geom_x,
    input logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] geom_y,
    input logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] geom_z
);

  `include "lv_usbl_dir_rom.svh"

  localparam int unsigned ELAPSED_W = $clog2(T_DIR + 2);
  localparam logic [ELAPSED_W-1:0] ELAPSED_MAX = ELAPSED_W'(T_DIR + 1);

  // Start from reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // Direction solve and engine
  lv_cfg_if #(
      .N_CH(N_CH),
      .N_CODES(2)
  ) cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_usbl_cfg_if #(
      .N_CH(N_CH)
  ) ucfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_geom_if #(
      .N_CH(N_CH)
  ) geom (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_fpe_if fpe (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(usbl_job_t)
  ) ujobs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(usbl_fix_t)
  ) fixes (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign cfg.nco_fword = nco_fword;
  assign cfg.cable_delay = cable_delay;
  assign ucfg.planar = planar;
  assign ucfg.below = below;
  assign ucfg.speed = speed;
  assign ucfg.residual_limit = residual_limit;
  assign ucfg.norm_limit = norm_limit;
  assign geom.x = geom_x;
  assign geom.y = geom_y;
  assign geom.z = geom_z;
  assign ujobs.valid = ujobs_valid;
  assign ujobs.data = ujobs_data;
  assign fixes.ready = fixes_ready;

  lv_fpe u_fpe (
      .clk  (clk),
      .rst_n(rst_n),
      .port (fpe)
  );

  lv_usbl_dir #(
      .N_CH(N_CH)
  ) u_dir (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ucfg (ucfg),
      .geom (geom),
      .ujobs(ujobs),
      .fixes(fixes),
      .fpe  (fpe)
  );

  // Track the job in progress
  logic job_accept;
  logic fix_accept;
  logic busy;
  logic aborted;
  logic held;
  logic refused;
  cycle_t close_cycle;
  logic [ELAPSED_W-1:0] elapsed;
  logic [ELAPSED_W-1:0] latency;

  assign job_accept = ujobs.valid && ujobs.ready;
  assign fix_accept = fixes.valid && fixes.ready;
  assign latency = aborted ? ELAPSED_W'(T_ABORT) : ELAPSED_W'(T_DIR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      aborted <= 1'b0;
      held <= 1'b0;
      refused <= 1'b0;
      elapsed <= '0;
    end else begin
      held <= fixes.valid && !fixes.ready;
      if (fixes.valid && !held) refused <= !fixes.ready;
      if (job_accept) begin
        busy <= 1'b1;
        aborted <= ujobs.data.flags.aborted;
        elapsed <= ELAPSED_W'(1);
      end else begin
        if (fix_accept) busy <= 1'b0;
        if (busy && elapsed != ELAPSED_MAX) elapsed <= elapsed + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) close_cycle <= ujobs.data.close_cycle;
  end

  // Check the offer time, the release cycle and LATE
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!job_accept || !busy);
      assert (!fixes.valid || busy);
      assert (!fixes.valid || held || elapsed == latency);
      assert (!busy || held || elapsed != latency || fixes.valid);
      assert (!held || fixes.valid);
      assert (busy || ujobs.ready);
      assert (!fixes.valid || fixes.data.release_cycle == close_cycle + CYCLE_W'(T_UFIX));
      assert (!fixes.valid || fixes.data.status[UST_ABORTED] == aborted);
      assert (!fixes.valid || fixes.data.status[UST_LATE] == (held ? refused : !fixes.ready));
    end
  end

  // Tie the tracker to the sequencer
  always @(posedge clk) begin
    if (rst_n) begin
      assert (busy == !ujobs.ready);
      assert (busy == u_dir.u_seq.busy);
      assert (elapsed <= ELAPSED_MAX);
      assert (!u_dir.u_seq.solving || (!aborted && u_dir.u_seq.step == elapsed));
      assert (!u_dir.u_seq.solving || elapsed < ELAPSED_W'(T_DIR));
      assert (!busy || ujobs.ready || u_dir.u_seq.solving || fixes.valid
          || (aborted && u_dir.u_seq.step == elapsed && elapsed < ELAPSED_W'(T_ABORT)));
      assert (!fixes.valid || elapsed >= latency);
      assert (!held || elapsed > latency);
      assert (!busy || u_dir.job_q.close_cycle == close_cycle);
      assert (!busy || u_dir.job_q.flags.aborted == aborted);
    end
  end

  // Reach an aborted record that waits and a solve that starts behind it
  always @(posedge clk) begin
    if (rst_n) begin
      cover (fix_accept && aborted && held && ujobs.valid);
      cover (u_dir.u_seq.solving && elapsed == ELAPSED_W'(20));
    end
  end

endmodule
