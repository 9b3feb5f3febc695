// Unwrap job order property

module lv_prop_unwrap
  import lv_pkg::*;
  import lv_usbl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       jobs_valid,
    input logic       jobs_ready,
    input job_phase_t jobs_data,
    input logic       ujobs_valid,
    input logic       ujobs_ready,
    input usbl_job_t  ujobs_data
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned HELD_MAX = 3;
  localparam int unsigned SLOT_W = $clog2(DEPTH);

  typedef struct packed {
    logic [CODE_W-1:0] code;
    logic bank;
    tag_t t_ref;
    logic [CH_W-1:0] ref_ch;
    job_flags_t flags;
    cycle_t close_cycle;
  } carried_t;

  // Keep every job taken until it leaves
  carried_t expected[DEPTH];
  logic [SLOT_W-1:0] head;
  logic [SLOT_W-1:0] tail;
  logic [SLOT_W:0] held;
  logic take;
  logic give;
  carried_t leaving;

  assign take = jobs_valid && jobs_ready;
  assign give = ujobs_valid && ujobs_ready;
  assign leaving = '{ujobs_data.code, ujobs_data.bank, ujobs_data.t_ref, ujobs_data.ref_ch,
                     ujobs_data.flags, ujobs_data.close_cycle};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      held <= '0;
    end else begin
      if (take) tail <= tail + 1'b1;
      if (give) head <= head + 1'b1;
      held <= held + (SLOT_W + 1)'(take) - (SLOT_W + 1)'(give);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      expected[tail] <= '{jobs_data.code, jobs_data.bank, jobs_data.t_ref, jobs_data.ref_ch,
                          jobs_data.flags, jobs_data.close_cycle};
    end
  end

  // Jobs leave once each, in the order taken, with their fields unchanged
  a_unwrap_held :
  assert property (@(posedge clk) disable iff (!rst_n) held <= (SLOT_W + 1)'(HELD_MAX))
  else $error("unwrap holds more than %0d jobs", HELD_MAX);

  a_unwrap_owned :
  assert property (@(posedge clk) disable iff (!rst_n) give |-> held != '0)
  else $error("unwrap gave a job it was never given");

  a_unwrap_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      give && held != '0 |-> leaving == expected[head])
  else $error("unwrap job out of order or altered");

  c_unwrap_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      held == (SLOT_W + 1)'(HELD_MAX) && ujobs_valid && !ujobs_ready);

endmodule
