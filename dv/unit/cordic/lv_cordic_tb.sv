// CORDIC unit testbench

module lv_cordic_tb;

  import lv_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned EXACT_W = 32;
  localparam int unsigned LIMIT_LSB = 2;
  localparam int unsigned DRAIN_CYCLES = 64;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned PROGRESS_STEP = 20000;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic [EXACT_W-1:0] exact_t;

  typedef struct {
    acc_t   i;
    acc_t   q;
    exact_t phase;
    turn_t  specified;
  } vector_t;

  logic  clk;
  logic  rst_n;
  logic  in_valid;
  acc_t  in_i;
  acc_t  in_q;
  logic  out_valid;
  turn_t out_phase;

  lv_cordic dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_i(in_i),
      .in_q(in_q),
      .out_valid(out_valid),
      .out_phase(out_phase)
  );

  vector_t vectors[$];
  vector_t pending[$];
  int unsigned checked;
  int unsigned errors;
  int unsigned mismatches;
  longint unsigned worst;
  vector_t worst_vector;
  turn_t worst_phase;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Read the vector file
  task automatic load(input string path);
    int fd;
    vector_t v;
    logic [ACC_W-1:0] i_bits;
    logic [ACC_W-1:0] q_bits;
    exact_t phase;
    turn_t specified;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cordic: cannot open %s", path);
    while ($fscanf(
        fd, "%h %h %h %h", i_bits, q_bits, phase, specified
    ) == 4) begin
      v.i = signed'(i_bits);
      v.q = signed'(q_bits);
      v.phase = phase;
      v.specified = specified;
      vectors.push_back(v);
    end
    $fclose(fd);
    if (vectors.size() == 0) $fatal(1, "cordic: no vectors in %s", path);
    $display("cordic: loaded %0d vectors", vectors.size());
  endtask

  // Compare each result with the exact phase, as a circular difference
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      vector_t v;
      exact_t measured;
      logic signed [EXACT_W-1:0] diff;
      longint unsigned error;
      if (pending.size() == 0) begin
        $error("cordic: result with no input pending");
        errors++;
      end else begin
        v = pending.pop_front();
        measured = exact_t'(out_phase) << (EXACT_W - TURN_W);
        diff = signed'(measured - v.phase);
        error = (diff < 0) ? longint'(-diff) : longint'(diff);
        if (error > worst) begin
          worst = error;
          worst_vector = v;
          worst_phase = out_phase;
        end
        if (error > (longint'(LIMIT_LSB) << (EXACT_W - TURN_W))
            || (v.i == '0 && v.q == '0 && out_phase != '0)) begin
          if (errors < REPORT_LIMIT) begin
            $display("cordic: FAIL I=%0d Q=%0d phase %0d, exact %.3f LSB", v.i, v.q, out_phase,
                     real'(v.phase) / 2.0 ** (EXACT_W - TURN_W));
          end
          errors++;
        end
        if (out_phase != v.specified) begin
          if (mismatches < REPORT_LIMIT) begin
            $display("cordic: FAIL I=%0d Q=%0d phase %0d, specified %0d", v.i, v.q, out_phase,
                     v.specified);
          end
          mismatches++;
        end
        checked++;
        if (checked % PROGRESS_STEP == 0) $display("cordic: %0d results checked", checked);
      end
    end
  end

  initial begin
    string path;
    int unsigned bubbles;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "cordic: no +vectors= given");
    load(path);

    rst_n = 1'b0;
    in_valid = 1'b0;
    in_i = '0;
    in_q = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // Feed one vector per cycle with an idle cycle now and then
    bubbles = 0;
    foreach (vectors[k]) begin
      if ($urandom_range(15) == 0) begin
        @(posedge clk);
        in_valid <= 1'b0;
        in_i <= acc_t'($urandom());
        in_q <= acc_t'($urandom());
        bubbles++;
      end
      @(posedge clk);
      in_valid <= 1'b1;
      in_i <= vectors[k].i;
      in_q <= vectors[k].q;
      pending.push_back(vectors[k]);
    end
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);

    if (pending.size() != 0) begin
      $display("cordic: FAIL %0d inputs gave no result", pending.size());
      errors++;
    end
    if (checked != vectors.size()) begin
      $display("cordic: FAIL %0d results for %0d inputs", checked, vectors.size());
      errors++;
    end
    $display("cordic: %0d vectors checked with %0d idle cycles between them", checked, bubbles);
    $display("cordic: worst error %.4f LSB at I=%0d Q=%0d (phase %0d), limit %0d LSB",
             real'(worst) / 2.0 ** (EXACT_W - TURN_W), worst_vector.i, worst_vector.q, worst_phase,
             LIMIT_LSB);
    $display("cordic: %0d results differ from the specified bits", mismatches);
    if (errors != 0 || mismatches != 0) begin
      $fatal(1, "cordic: FAIL, %0d beyond the limit, %0d off the specified bits", errors,
             mismatches);
    end
    $display("cordic: PASS");
    $finish;
  end

endmodule
