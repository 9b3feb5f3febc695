// Levee-USBL register block checker

module lv_usbl_regs_checker
  import lv_pkg::*;
  import lv_usbl_pkg::*;
#(
    parameter int unsigned N_CH  = 8,
    parameter int unsigned DEPTH = 32
) (
    input logic   clk,
    input logic   rst_n,
    input cycle_t cycle,
    input logic   wrap,

    // Banks
    input logic                                       current,
    input logic [BANKS-1:0]                           assoc_busy,
    input logic [BANKS-1:0]                           solve_busy,
    input logic [BANKS-1:0]                           unwrap_busy,
    input logic                                       bank_load,
    input logic [BANKS-1:0][   N_CH-1:0][COORD_W-1:0] x,
    input logic [BANKS-1:0][   N_CH-1:0][COORD_W-1:0] y,
    input logic [BANKS-1:0][   N_CH-1:0][COORD_W-1:0] z,
    input logic [BANKS-1:0][  WIN_W-1:0]              window,
    input logic [BANKS-1:0][   N_CH-1:0]              elem_mask,
    input logic [BANKS-1:0]                           planar,
    input logic [BANKS-1:0]                           below,
    input logic [BANKS-1:0][   N_CH-1:0][ TURN_W-1:0] trim,
    input logic [BANKS-1:0][SPEED_W-1:0]              speed,

    // Live limits
    input logic [MARGIN_W-1:0] margin_limit,
    input logic [        31:0] residual_limit,
    input logic [        31:0] norm_limit,

    // Records in and out
    input logic             fix_valid,
    input logic             fix_ready,
    input usbl_fix_t        fix_data,
    input logic      [63:0] m_axis_tdata,
    input logic             m_axis_tvalid,
    input logic             m_axis_tready,
    input logic             m_axis_tlast
);

  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned BEAT_W = $clog2(FIX_BEATS);
  localparam int unsigned AGE_W = 5;
  localparam logic [AGE_W-1:0] AGE_READY = AGE_W'(16);

  typedef logic [FIX_BEATS-1:0][63:0] beats_t;

  // Lay out a record by the record table of the interface specification
  function automatic beats_t record_beats(input usbl_fix_t fix, input logic [SEQ_W-1:0] seq);
    beats_t beats;
    beats = '0;
    beats[0][11:0] = fix.status;
    beats[0][15:12] = fix.count;
    beats[0][18:16] = fix.code;
    beats[0][19] = fix.bank;
    beats[0][22:20] = fix.ref_ch;
    beats[0][23] = fix.planar;
    beats[0][31:24] = fix.mask;
    beats[0][63:32] = seq;
    beats[1][59:0] = fix.t_ref;
    beats[2][31:0] = fix.ux;
    beats[2][63:32] = fix.uy;
    beats[3][31:0] = fix.uz;
    beats[3][63:32] = fix.rho;
    for (int element = 0; element < MAX_CH; element++) begin
      beats[4+element/2][32*(element%2)+:32] = fix.fine[element];
    end
    return beats;
  endfunction

  // Keep every accepted record until its last beat leaves
  beats_t expected[DEPTH];
  cycle_t release_at[DEPTH];
  logic [AGE_W-1:0] age[DEPTH];
  logic [SLOT_W-1:0] head;
  logic [SLOT_W-1:0] tail;
  logic [SLOT_W:0] held;
  logic [SEQ_W-1:0] sequence_number;
  logic [BEAT_W-1:0] beat;
  logic fix_accept;
  logic beat_leaves;
  logic record_done;
  logic left_before;
  cycle_t head_lag;

  assign fix_accept = fix_valid && fix_ready;
  assign beat_leaves = m_axis_tvalid && m_axis_tready;
  assign record_done = beat_leaves && beat == BEAT_W'(FIX_BEATS - 1);
  assign head_lag = cycle - release_at[head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      held <= '0;
      sequence_number <= '0;
      beat <= '0;
      left_before <= 1'b0;
    end else begin
      if (fix_accept) begin
        tail <= tail + 1'b1;
        sequence_number <= sequence_number + 1'b1;
      end
      if (record_done) head <= head + 1'b1;
      held <= held + (SLOT_W + 1)'(fix_accept) - (SLOT_W + 1)'(record_done);
      if (beat_leaves) beat <= beat + 1'b1;
      left_before <= beat_leaves;
    end
  end

  always_ff @(posedge clk) begin
    if (fix_accept) begin
      expected[tail]   <= record_beats(fix_data, sequence_number);
      release_at[tail] <= fix_data.release_cycle;
    end
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (fix_accept && tail == SLOT_W'(slot)) begin
        age[slot] <= '0;
      end else if (age[slot] != AGE_READY) begin
        age[slot] <= age[slot] + 1'b1;
      end
    end
  end

  // Records leave whole, in order, once each and laid out as specified
  a_record_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) held < (SLOT_W + 1)'(DEPTH))
  else $error("record model holds %0d records", held);

  a_record_owned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> held != '0)
  else $error("record beat offered with no record behind it");

  a_record_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && held != '0 |-> m_axis_tdata == expected[head][beat])
  else $error("record %0d beat %0d differs from the record table", expected[head][0][63:32], beat);

  a_record_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tlast == (beat == BEAT_W'(FIX_BEATS - 1)))
  else $error("tlast on beat %0d", beat);

  // Offer a written record in its release cycle unless the sink holds the one before
  a_release_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      held != '0 && beat == '0 && head_lag == '0 && age[head] == AGE_READY && !left_before
      |-> m_axis_tvalid)
  else $error("record %0d not offered in its release cycle", expected[head][0][63:32]);

  a_release_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && beat == '0 |-> !head_lag[CYCLE_W-1])
  else $error("record %0d offered before its release cycle", expected[head][0][63:32]);

  // Change a bank only when nothing holds it, and only by a commit
  logic [BANKS-1:0] held_banks;
  logic load_seen;

  always_ff @(posedge clk) begin
    held_banks <= assoc_busy | solve_busy | unwrap_busy;
    load_seen  <= bank_load;
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_bank_held :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && held_banks[bank] |-> $stable(
        x[bank]
    ) && $stable(
        y[bank]
    ) && $stable(
        z[bank]
    ) && $stable(
        window[bank]
    ) && $stable(
        elem_mask[bank]
    ) && $stable(
        planar[bank]
    ) && $stable(
        below[bank]
    ) && $stable(
        trim[bank]
    ) && $stable(
        speed[bank]
    ))
    else $error("bank %0d changed while held", bank);

    a_bank_commit :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && !load_seen |-> $stable(
        elem_mask[bank]
    ) && $stable(
        planar[bank]
    ) && $stable(
        below[bank]
    ) && $stable(
        trim[bank]
    ) && $stable(
        speed[bank]
    ))
    else $error("array fields of bank %0d changed outside a commit", bank);

    c_bank_unwrap_held :
    cover property (@(posedge clk) disable iff (!rst_n) unwrap_busy[bank] && !assoc_busy[bank]
        && !solve_busy[bank]);
  end

  a_current_free :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && current != $past(
      current
  ) |-> !held_banks[current])
  else $error("bank %0d made current while held", current);

  // Leave reset with the live limits at their defaults
  a_limits_reset :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> margin_limit == MARGIN_LIMIT_DEFAULT && residual_limit == RESIDUAL_LIMIT_DEFAULT &&
      norm_limit == NORM_LIMIT_DEFAULT)
  else $error("live limits not at their reset values");

  // Cover commits, the full queue, LATE and the sink holding a record
  c_commit_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      bank_load && (assoc_busy | solve_busy | unwrap_busy) != '0);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) held == (SLOT_W + 1)'(FIX_DEPTH));

  c_record_late :
  cover property (@(posedge clk) disable iff (!rst_n) fix_accept && fix_data.status[UST_LATE]);

  c_record_held_by_sink :
  cover property (@(posedge clk) disable iff (!rst_n)
      held != '0 && beat == '0 && head_lag == '0 && !m_axis_tvalid);

  c_index_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) wrap);

  // Cover reset with a window open and with a record leaving
  c_reset_window_open :
  cover property (@(posedge clk) rst_n && assoc_busy != '0 ##1 !rst_n);

  c_reset_record_leaving :
  cover property (@(posedge clk) rst_n && m_axis_tvalid && beat != '0 ##1 !rst_n);

endmodule
