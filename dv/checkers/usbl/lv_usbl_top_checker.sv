// Levee-USBL job and record checker

module lv_usbl_top_checker
  import lv_pkg::*;
  import lv_usbl_pkg::*;
#(
    parameter int unsigned N_CH  = 8,
    parameter int unsigned DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    // Association to unwrap
    input logic       jobs_valid,
    input logic       jobs_ready,
    input job_phase_t jobs_data,

    // Unwrap to direction solve
    input logic      ujobs_valid,
    input logic      ujobs_ready,
    input usbl_job_t ujobs_data,

    // Direction solve to the record queue
    input logic      fixes_valid,
    input logic      fixes_ready,
    input usbl_fix_t fixes_data,

    // Banks
    input logic [BANKS-1:0] unwrap_busy,
    input logic [BANKS-1:0] solve_busy,
    input logic [BANKS-1:0] planar
);

  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = SLOT_W + 1;
  localparam logic [MAX_CH-1:0] ELEMENTS = MAX_CH'((1 << N_CH) - 1);

  typedef struct packed {
    logic [CODE_W-1:0] code;
    logic bank;
    tag_t t_ref;
    logic [CH_W-1:0] ref_ch;
    job_flags_t flags;
    cycle_t close_cycle;
  } job_key_t;

  function automatic job_key_t phase_key(input job_phase_t job);
    job_key_t key;
    key.code = job.code;
    key.bank = job.bank;
    key.t_ref = job.t_ref;
    key.ref_ch = job.ref_ch;
    key.flags = job.flags;
    key.close_cycle = job.close_cycle;
    return key;
  endfunction

  function automatic job_key_t usbl_key(input usbl_job_t job);
    job_key_t key;
    key.code = job.code;
    key.bank = job.bank;
    key.t_ref = job.t_ref;
    key.ref_ch = job.ref_ch;
    key.flags = job.flags;
    key.close_cycle = job.close_cycle;
    return key;
  endfunction

  // Follow every job from association to its record, in order
  job_key_t unwrap_key[DEPTH];
  job_key_t dir_key[DEPTH];
  logic dir_margin[DEPTH];
  logic [SLOT_W-1:0] unwrap_head;
  logic [SLOT_W-1:0] unwrap_tail;
  logic [SLOT_W-1:0] dir_head;
  logic [SLOT_W-1:0] dir_tail;
  logic [COUNT_W-1:0] in_unwrap;
  logic [COUNT_W-1:0] in_dir;
  logic [BANKS-1:0][COUNT_W-1:0] unwrap_bank;
  logic [BANKS-1:0][COUNT_W-1:0] dir_bank;
  logic job_accept;
  logic ujob_accept;
  logic fix_accept;
  job_key_t unwrap_front;
  job_key_t dir_front;
  logic margin_front;
  logic [STATUS_W-1:0] status;
  logic valid_expected;

  assign job_accept = jobs_valid && jobs_ready;
  assign ujob_accept = ujobs_valid && ujobs_ready;
  assign fix_accept = fixes_valid && fixes_ready;
  assign unwrap_front = unwrap_key[unwrap_head];
  assign dir_front = dir_key[dir_head];
  assign margin_front = dir_margin[dir_head];
  assign status = fixes_data.status;
  assign valid_expected = !(status[UST_SINGULAR] || status[UST_FEW] || status[UST_GAP]
      || status[UST_ABORTED] || status[UST_NONFINITE]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unwrap_head <= '0;
      unwrap_tail <= '0;
      dir_head <= '0;
      dir_tail <= '0;
      in_unwrap <= '0;
      in_dir <= '0;
      unwrap_bank <= '0;
      dir_bank <= '0;
    end else begin
      if (job_accept) unwrap_tail <= unwrap_tail + 1'b1;
      if (ujob_accept) begin
        unwrap_head <= unwrap_head + 1'b1;
        dir_tail <= dir_tail + 1'b1;
      end
      if (fix_accept) dir_head <= dir_head + 1'b1;
      in_unwrap <= in_unwrap + COUNT_W'(job_accept) - COUNT_W'(ujob_accept);
      in_dir <= in_dir + COUNT_W'(ujob_accept) - COUNT_W'(fix_accept);
      for (int bank = 0; bank < BANKS; bank++) begin
        unwrap_bank[bank] <= unwrap_bank[bank]
            + COUNT_W'(job_accept && jobs_data.bank == bank[0])
            - COUNT_W'(ujob_accept && ujobs_data.bank == bank[0]);
        dir_bank[bank] <= dir_bank[bank]
            + COUNT_W'(ujob_accept && ujobs_data.bank == bank[0])
            - COUNT_W'(fix_accept && fixes_data.bank == bank[0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) unwrap_key[unwrap_tail] <= phase_key(jobs_data);
    if (ujob_accept) begin
      dir_key[dir_tail] <= usbl_key(ujobs_data);
      dir_margin[dir_tail] <= ujobs_data.margin;
    end
  end

  a_jobs_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_unwrap < COUNT_W'(DEPTH) && in_dir < COUNT_W'(DEPTH))
  else $error("job model holds %0d and %0d jobs", in_unwrap, in_dir);

  // Lose, add and reorder no job on the way
  a_ujob_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ujob_accept |-> in_unwrap != '0)
  else $error("unwrap gave a job that association did not");

  a_ujob_same :
  assert property (@(posedge clk) disable iff (!rst_n) ujob_accept && in_unwrap != '0 |-> usbl_key(
      ujobs_data
  ) == unwrap_front)
  else
    $error("unwrap job differs from the association job in code, bank, reference, flags or close");

  a_fix_owned :
  assert property (@(posedge clk) disable iff (!rst_n) fix_accept |-> in_dir != '0)
  else $error("direction solve gave a record with no job behind it");

  a_fix_same :
  assert property (@(posedge clk) disable iff (!rst_n) fix_accept && in_dir != '0 |->
      fixes_data.code == dir_front.code && fixes_data.bank == dir_front.bank
      && fixes_data.t_ref == dir_front.t_ref && fixes_data.ref_ch == dir_front.ref_ch)
  else $error("record differs from its job in code, bank or reference");

  a_fix_release :
  assert property (@(posedge clk) disable iff (!rst_n) fix_accept && in_dir != '0 |->
      fixes_data.release_cycle == dir_front.close_cycle + CYCLE_W'(T_UFIX))
  else $error("record released at %0d, not T_UFIX after its close", fixes_data.release_cycle);

  // Build the status from the job flags and the rules of the status table
  a_fix_flags :
  assert property (@(posedge clk) disable iff (!rst_n) fix_accept && in_dir != '0 |->
      status[UST_GAP] == dir_front.flags.gap && status[UST_ABORTED] == dir_front.flags.aborted
      && status[UST_DUPLICATE] == dir_front.flags.duplicate
      && status[UST_CAND_OVERFLOW] == dir_front.flags.overflow && status[UST_MARGIN] == margin_front)
  else $error("record status %03x disagrees with the job flags", status);

  a_fix_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fix_accept |-> status[UST_VALID] == valid_expected)
  else $error("record VALID disagrees with its failure bits, status %03x", status);

  a_fix_nan :
  assert property (@(posedge clk) disable iff (!rst_n) fix_accept && !status[UST_VALID] |->
      fixes_data.ux == QNAN && fixes_data.uy == QNAN && fixes_data.uz == QNAN && fixes_data.rho == QNAN)
  else $error("record without VALID carries a direction");

  a_fix_beside_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_accept && (status[UST_CLAMPED] || status[UST_RESIDUAL]) |-> status[UST_VALID])
  else $error("CLAMPED or RESIDUAL without VALID, status %03x", status);

  a_fix_clamped_planar :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_accept && status[UST_CLAMPED] |-> fixes_data.planar)
  else $error("CLAMPED in 3D mode");

  a_fix_planar :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_accept |-> fixes_data.planar == planar[fixes_data.bank])
  else $error("record PLANAR differs from its bank");

  // Count the elements that take part and zero the others
  a_fix_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_accept |-> fixes_data.count == 4'($countones(
      fixes_data.mask
  )))
  else $error("record count %0d differs from its mask %02x", fixes_data.count, fixes_data.mask);

  a_fix_mask_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_accept |-> (fixes_data.mask & ~ELEMENTS) == '0)
  else $error("record mask names an element above N_CH");

  for (genvar element = 0; element < MAX_CH; element++) begin : g_fine
    a_fine_absent :
    assert property (@(posedge clk) disable iff (!rst_n) fix_accept
        && (!fixes_data.mask[element] || fixes_data.ref_ch == CH_W'(element))
        |-> fixes_data.fine[element] == '0)
    else $error("F of element %0d not 0 beside its mask or as the reference", element);
  end

  // Hold the bank of every job inside the unwrap and the direction solve
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_unwrap_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        unwrap_bank[bank] != '0 |-> unwrap_busy[bank] || solve_busy[bank])
    else $error("bank %0d not held with a job inside the unwrap", bank);

    a_dir_holds :
    assert property (@(posedge clk) disable iff (!rst_n) dir_bank[bank] != '0 |-> solve_busy[bank])
    else $error("bank %0d not held with a job inside the direction solve", bank);
  end

  // Cover the record kinds
  c_fix_valid :
  cover property (@(posedge clk) disable iff (!rst_n) fix_accept && status[UST_VALID]);

  c_fix_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) fix_accept && status[UST_ABORTED]);

  c_fix_few :
  cover property (@(posedge clk) disable iff (!rst_n) fix_accept && status[UST_FEW]);

  c_fix_singular :
  cover property (@(posedge clk) disable iff (!rst_n) fix_accept && status[UST_SINGULAR]);

  c_fix_clamped :
  cover property (@(posedge clk) disable iff (!rst_n) fix_accept && status[UST_CLAMPED]);

  c_fix_residual :
  cover property (@(posedge clk) disable iff (!rst_n) fix_accept && status[UST_RESIDUAL]);

  c_fix_margin :
  cover property (@(posedge clk) disable iff (!rst_n) fix_accept && status[UST_MARGIN]);

  c_fix_gap :
  cover property (@(posedge clk) disable iff (!rst_n) fix_accept && status[UST_GAP]);

  c_fix_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) fix_accept && status[UST_DUPLICATE]);

  c_fix_cand_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) fix_accept && status[UST_CAND_OVERFLOW]);

  // Cover both array modes and both sides of the plane
  c_fix_3d :
  cover property (@(posedge clk) disable iff (!rst_n)
      fix_accept && status[UST_VALID] && !fixes_data.planar);

  c_fix_planar :
  cover property (@(posedge clk) disable iff (!rst_n) fix_accept && fixes_data.planar);

  c_fix_planar_above :
  cover property (@(posedge clk) disable iff (!rst_n)
      fix_accept && status[UST_VALID] && fixes_data.planar && !fixes_data.uz[31]
      && fixes_data.uz[30:0] != '0);

  c_fix_planar_below :
  cover property (@(posedge clk) disable iff (!rst_n)
      fix_accept && status[UST_VALID] && fixes_data.planar && fixes_data.uz[31]
      && fixes_data.uz[30:0] != '0);

  // Cover a reference element that does not take part
  c_fix_reference_outside :
  cover property (@(posedge clk) disable iff (!rst_n)
      fix_accept && !fixes_data.mask[fixes_data.ref_ch]);

  c_jobs_stacked :
  cover property (@(posedge clk) disable iff (!rst_n) in_unwrap > COUNT_W'(1));

endmodule
