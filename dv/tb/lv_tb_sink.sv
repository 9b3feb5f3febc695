// Fix record sink and scoreboard

module lv_tb_sink (
    input logic clk,
    input logic tb_rst_n,
    input logic rst_n,

    input logic [63:0] tdata,
    input logic tvalid,
    output logic tready,
    input logic tlast,

    input longint unsigned cycle,
    input longint unsigned tb_cycle,
    input int unsigned beat_limit,
    output int unsigned records,
    output int unsigned taken,
    output int unsigned cuts,
    output int unsigned mismatches
);

  localparam int unsigned BEATS = 8;

  typedef struct {
    longint unsigned start;
    longint unsigned length;
  } stall_t;

  logic [63:0] expected[$];
  longint unsigned first_beat_cycle[$];
  longint unsigned first_offer_cycle[$];
  longint unsigned last_beat_cycle[$];
  stall_t stalls[$];
  int unsigned cut_points[$];
  longint unsigned taken_cycle;
  logic ready_drawn;
  int unsigned ready_percent;
  int unsigned beat;
  bit offered;
  int fd_out;

  // Load expected records
  task automatic load(input string path, input string out_path, input int unsigned percent,
                      input int unsigned seed);
    int fd;
    logic [63:0] value;
    ready_percent = percent;
    void'($urandom(seed));
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "sink: cannot open %s", path);
    while ($fscanf(fd, "%h\n", value) == 1) expected.push_back(value);
    $fclose(fd);
    if ((expected.size() - cut_beats()) % BEATS != 0)
      $fatal(1, "sink: %s is not whole records", path);
    fd_out = $fopen(out_path, "w");
    if (fd_out == 0) $fatal(1, "sink: cannot write %s", out_path);
    $display("sink: expecting %0d records, ready %0d%% of cycles", expected.size() / BEATS,
             ready_percent);
  endtask

  task automatic add_stall(input longint unsigned start, input longint unsigned length);
    stall_t stall;
    stall.start  = start;
    stall.length = length;
    stalls.push_back(stall);
    $display("sink: not ready for %0d cycles from cycle %0d", length, start);
  endtask

  // A reset may cut the record in progress only once this many beats have been taken in all
  task automatic add_cut(input int unsigned beats);
    cut_points.push_back(beats);
    $display("sink: a reset cuts a record after %0d beats in all", beats);
  endtask

  function automatic int unsigned cut_beats();
    int unsigned beats_before = 0;
    int unsigned total = 0;
    foreach (cut_points[index]) begin
      total += (cut_points[index] - beats_before) % BEATS;
      beats_before = cut_points[index];
    end
    return total;
  endfunction

  function automatic bit cut_expected(input int unsigned beats);
    foreach (cut_points[index]) if (cut_points[index] == beats) return 1;
    return 0;
  endfunction

  function automatic bit stalled(input longint unsigned now);
    foreach (stalls[index]) begin
      if (now >= stalls[index].start && now < stalls[index].start + stalls[index].length) return 1;
    end
    return 0;
  endfunction

  // Draw backpressure, and take no beat past the limit of a reset that waits for it
  always_ff @(posedge clk) begin
    if (!tb_rst_n) ready_drawn <= 1'b0;
    else ready_drawn <= ($urandom % 100) < ready_percent && !stalled(tb_cycle + 1);
  end

  assign tready = ready_drawn && taken < beat_limit;

  // Note when each record is first offered
  always_ff @(posedge clk) begin
    if (!tb_rst_n || !rst_n) begin
      offered <= 1'b0;
    end else if (tvalid && beat == 0 && !offered) begin
      first_offer_cycle.push_back(cycle);
      offered <= !tready;
    end else if (tvalid && tready && beat == 0) begin
      offered <= 1'b0;
    end
  end

  // Check every beat
  always_ff @(posedge clk) begin
    if (!tb_rst_n) begin
      beat <= 0;
      records <= 0;
      taken <= 0;
      cuts <= 0;
      mismatches <= 0;
    end else if (!rst_n) begin
      // Keep one last-beat cycle for every record offered, so that the cycle lists stay in job order
      if (beat != 0 && cut_expected(taken)) begin
        $display("sink: reset cut record %0d after %0d beats, as the case expects", records + cuts,
                 beat);
        last_beat_cycle.push_back(taken_cycle);
        cuts <= cuts + 1;
      end else if (beat != 0) begin
        $display("sink: ERROR reset cut record %0d after %0d beats", records + cuts, beat);
        mismatches <= mismatches + 1;
      end
      beat <= 0;
    end else if (tvalid && tready) begin
      automatic int unsigned position = taken;
      taken <= taken + 1;
      taken_cycle <= cycle;
      if (beat == 0) first_beat_cycle.push_back(cycle);
      $fdisplay(fd_out, "%016h", tdata);
      if (tlast != (beat == BEATS - 1)) begin
        $display("sink: ERROR record %0d beat %0d tlast %0d", records, beat, tlast);
        mismatches <= mismatches + 1;
      end
      if (position >= expected.size()) begin
        $display("sink: ERROR beat %0d of record %0d unexpected %016h", beat, records + cuts,
                 tdata);
        mismatches <= mismatches + 1;
      end else if (tdata !== expected[position]) begin
        $display("sink: ERROR record %0d beat %0d got %016h expected %016h", records + cuts, beat,
                 tdata, expected[position]);
        mismatches <= mismatches + 1;
      end
      if (beat == BEATS - 1) begin
        beat <= 0;
        records <= records + 1;
        last_beat_cycle.push_back(cycle);
        $display("sink: record %0d at cycle %0d", records + cuts, first_beat_cycle[records+cuts]);
      end else begin
        beat <= beat + 1;
      end
    end
  end

  // Close output
  task automatic finish(input int fd_sim);
    for (int index = 0; index < first_beat_cycle.size(); index++) begin
      $fdisplay(fd_sim, "first_beat_cycle %0d", first_beat_cycle[index]);
    end
    for (int index = 0; index < first_offer_cycle.size(); index++) begin
      $fdisplay(fd_sim, "first_offer_cycle %0d", first_offer_cycle[index]);
    end
    for (int index = 0; index < last_beat_cycle.size(); index++) begin
      $fdisplay(fd_sim, "last_beat_cycle %0d", last_beat_cycle[index]);
    end
    $fclose(fd_out);
  endtask

endmodule
