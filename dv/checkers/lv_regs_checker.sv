// Register block checker

module lv_regs_checker
  import lv_pkg::*;
#(
    parameter int unsigned N_CH = 8,
    parameter int unsigned N_CODES = 8,
    parameter type payload_t = fix_t,
    localparam int unsigned COUNT_W = $clog2(FIX_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic run,
    input cycle_t cycle,
    input logic [NCO_W-1:0] nco_fword,
    input logic [DDC_SHIFT_W-1:0] ddc_shift,
    input logic [W_DET_W-1:0] w_det,
    input logic [HOLDOFF_W-1:0] holdoff,
    input logic [N_CODES-1:0][CODE_LEN_W-1:0] code_len,
    input logic [N_CH-1:0][CABLE_W-1:0] cable_delay,
    input logic [N_CODES-1:0][CHIP_BITS-1:0] code_chips,

    // Geometry banks
    input logic             current,
    input logic [BANKS-1:0] assoc_busy,
    input logic [BANKS-1:0] solve_busy,

    // Interrupt
    input logic [IRQ_W-1:0] irq_status,
    input logic [IRQ_W-1:0] irq_enable,
    input logic             irq,

    // Fix queue
    input logic                   fix_valid,
    input logic                   fix_ready,
    input payload_t               fix_data,
    input logic     [COUNT_W-1:0] records,
    input logic     [COUNT_W-1:0] released,
    input logic                   buffer_push,
    input logic                   buffer_room,
    input logic     [       63:0] m_axis_tdata,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic                   m_axis_tlast
);

  localparam int unsigned BEAT_W = $clog2(FIX_BEATS);
  localparam int unsigned SLOT_W = $clog2(FIX_DEPTH);
  localparam int unsigned SEQ_LSB = 32;

  logic accept;
  logic beat_leaves;
  logic [BEAT_W-1:0] beat;
  logic [SEQ_W-1:0] expected_seq;
  cycle_t release_at[FIX_DEPTH];
  logic [SLOT_W:0] model_tail;
  logic [SLOT_W:0] model_head;
  cycle_t head_release;
  cycle_t release_lag;
  logic [BANKS-1:0] held;

  assign accept = fix_valid && fix_ready;
  assign beat_leaves = m_axis_tvalid && m_axis_tready;
  assign head_release = release_at[model_head[SLOT_W-1:0]];
  assign release_lag = cycle - head_release;

  // Track release times and sequence numbers of the queued records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
      expected_seq <= '0;
      model_tail <= '0;
      model_head <= '0;
    end else begin
      if (accept) begin
        release_at[model_tail[SLOT_W-1:0]] <= fix_data.release_cycle;
        model_tail <= model_tail + 1'b1;
      end
      if (beat_leaves) begin
        beat <= beat + 1'b1;
        if (m_axis_tlast) begin
          expected_seq <= expected_seq + 1'b1;
          model_head   <= model_head + 1'b1;
        end
      end
    end
  end

  // Keep the queue within its slots
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) records <= COUNT_W'(FIX_DEPTH))
  else $error("fix queue holds %0d records", records);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> records < COUNT_W'(FIX_DEPTH))
  else $error("fix queue accepted a record while full");

  a_released_bound :
  assert property (@(posedge clk) disable iff (!rst_n) released <= records)
  else $error("more records released than queued");

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) records == COUNT_W'(model_tail - model_head))
  else $error("fix queue count disagrees with records in and out");

  // Never push a prefetched beat into a full buffer
  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_push |-> buffer_room)
  else $error("prefetch buffer overrun");

  // Send records whole and in sequence order
  a_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_leaves && beat == '0 |-> m_axis_tdata[SEQ_LSB+:SEQ_W] == expected_seq)
  else $error("record %0d left out of order", m_axis_tdata[SEQ_LSB+:SEQ_W]);

  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tlast == (beat == BEAT_W'(FIX_BEATS - 1)))
  else $error("tlast not on the eighth beat");

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(m_axis_tdata))
  else $error("record beat unknown");

  a_no_phantom :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> model_tail != model_head)
  else $error("record stream offered a beat with the queue empty");

  // Hold every record until its release cycle
  a_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && beat == '0 |-> !release_lag[CYCLE_W-1])
  else $error("record offered before its release cycle");

  // Drive the interrupt from the enabled causes one cycle late
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status & irq_enable)
  ))
  else $error("irq disagrees with the enabled causes");

  // Keep static registers while running
  a_static :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      run
  ) |-> $stable(
      nco_fword
  ) && $stable(
      ddc_shift
  ) && $stable(
      w_det
  ) && $stable(
      holdoff
  ) && $stable(
      code_len
  ) && $stable(
      cable_delay
  ) && $stable(
      code_chips
  ))
  else $error("static register changed while running");

  // Count cycles from reset
  a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> cycle == $past(
      cycle
  ) + 1'b1)
  else $error("cycle count skipped");

  // Switch banks only to one that nothing holds
  always_ff @(posedge clk) begin
    held <= assoc_busy | solve_busy;
  end

  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && current != $past(
      current
  ) |-> !held[current])
  else $error("bank %0d made current while held", current);

  // Hold an offered record until it is taken
  a_fix_held :
  assert property (@(posedge clk) disable iff (!rst_n) fix_valid && !fix_ready |=> fix_valid && $stable(
      fix_data
  ))
  else $error("fixes link changed before ready");

  // Fix queue and banks
  logic [BANKS-1:0] assoc_held;

  always_ff @(posedge clk) begin
    assoc_held <= assoc_busy;
  end

  c_fix_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) records == COUNT_W'(FIX_DEPTH));

  c_fix_refused :
  cover property (@(posedge clk) disable iff (!rst_n) fix_valid && !fix_ready);

  c_commit_while_window_open :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && current != $past(
      current
  ) && assoc_held[!current]);

  c_both_banks_held :
  cover property (@(posedge clk) disable iff (!rst_n) held == '1);

  // Interrupt causes
  c_irq_queue :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq_status[0]));

  c_irq_stale :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq_status[1]));

  c_irq_gap :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq_status[2]));

  c_irq_late :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq_status[3]));

  c_irq_drop :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq_status[4]));

  c_irq_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq_status[5]));

endmodule
