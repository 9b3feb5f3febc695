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
    output int unsigned records,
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
    if (expected.size() % BEATS != 0) $fatal(1, "sink: %s is not whole records", path);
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

  function automatic bit stalled(input longint unsigned now);
    foreach (stalls[index]) begin
      if (now >= stalls[index].start && now < stalls[index].start + stalls[index].length) return 1;
    end
    return 0;
  endfunction

  // Draw backpressure
  always_ff @(posedge clk) begin
    if (!tb_rst_n) tready <= 1'b0;
    else tready <= ($urandom % 100) < ready_percent && !stalled(tb_cycle + 1);
  end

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
      mismatches <= 0;
    end else if (!rst_n) begin
      if (beat != 0) begin
        $display("sink: ERROR reset cut record %0d after %0d beats", records, beat);
        mismatches <= mismatches + 1;
      end
      beat <= 0;
    end else if (tvalid && tready) begin
      automatic int unsigned position = records * BEATS + beat;
      if (beat == 0) first_beat_cycle.push_back(cycle);
      $fdisplay(fd_out, "%016h", tdata);
      if (tlast != (beat == BEATS - 1)) begin
        $display("sink: ERROR record %0d beat %0d tlast %0d", records, beat, tlast);
        mismatches <= mismatches + 1;
      end
      if (position >= expected.size()) begin
        $display("sink: ERROR record %0d beat %0d unexpected %016h", records, beat, tdata);
        mismatches <= mismatches + 1;
      end else if (tdata !== expected[position]) begin
        $display("sink: ERROR record %0d beat %0d got %016h expected %016h", records, beat, tdata,
                 expected[position]);
        mismatches <= mismatches + 1;
      end
      if (beat == BEATS - 1) begin
        beat <= 0;
        records <= records + 1;
        last_beat_cycle.push_back(cycle);
        $display("sink: record %0d at cycle %0d", records, first_beat_cycle[records]);
      end else begin
        beat <= beat + 1;
      end
    end
  end

  function automatic int unsigned expected_records();
    return expected.size() / BEATS;
  endfunction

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
