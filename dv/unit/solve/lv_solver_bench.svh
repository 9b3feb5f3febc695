// Engine writes and model files of the solver benches

// Included inside a bench module, which gives N_CH, REPORT_LIMIT and the packages

typedef struct {
  int unsigned unit;
  int unsigned cycle;
  int unsigned addr;
  logic [31:0] data;
} write_t;

// Set the job header fields that both stimulus files give in the same order
`define LV_SOLVER_BENCH_HEADER(JOB, FIELD) \
  JOB.code = CODE_W'(FIELD[0]); \
  JOB.bank = FIELD[1][0]; \
  JOB.ref_ch = CH_W'(FIELD[2]); \
  JOB.mask = MAX_CH'(FIELD[3]); \
  JOB.count = 4'(FIELD[4]); \
  JOB.flags = job_flags_t'(FIELD[5][4:0]); \
  JOB.close_cycle = CYCLE_W'(FIELD[6]); \
  JOB.t_ref = TAG_W'(FIELD[7]);

// Open the stimulus and expected files named on the command line
task automatic open_case_files(input string bench, output int fd, output int fe);
  string stim_path;
  string expect_path;
  if (!$value$plusargs("stim=%s", stim_path)) stim_path = "stim.txt";
  if (!$value$plusargs("expect=%s", expect_path)) expect_path = "expect.txt";
  fd = $fopen(stim_path, "r");
  fe = $fopen(expect_path, "r");
  if (fd == 0 || fe == 0) begin
    $display("%s: cannot open %s or %s", bench, stim_path, expect_path);
    $fatal(1);
  end
endtask

// Read the element coordinates of one bank
task automatic read_coords(input int fd, output logic [N_CH-1:0][COORD_W-1:0] x,
                           output logic [N_CH-1:0][COORD_W-1:0] y,
                           output logic [N_CH-1:0][COORD_W-1:0] z);
  int got;
  logic [63:0] value;
  logic [63:0] other;
  logic [63:0] third;
  for (int ch = 0; ch < N_CH; ch++) begin
    got = $fscanf(fd, "%h %h %h\n", value, other, third);
    x[ch] = COORD_W'(value);
    y[ch] = COORD_W'(other);
    z[ch] = COORD_W'(third);
  end
endtask

// Read the record words and engine writes that the model expects of one job
task automatic read_expected(input int fe, input string bench, input string name,
                             output logic [63:0] words[5], output write_t list[$]);
  int got;
  int unsigned writes;
  write_t write;
  logic [63:0] value;
  got = $fscanf(fe, "%h %h %h %h %h %d\n", words[0], words[1], words[2], words[3], words[4],
                writes);
  if (got != 6) begin
    $display("%s: expected file ends before case %s", bench, name);
    $fatal(1);
  end
  list.delete();
  for (int unsigned k = 0; k < writes; k++) begin
    got = $fscanf(fe, "%d %d %d %h\n", write.unit, write.cycle, write.addr, value);
    write.data = value[31:0];
    list.push_back(write);
  end
endtask

// Compare the engine writes of one job with the model's. A mismatch is shown
// while the errors before it stay within REPORT_LIMIT, counting the job's own
// mismatches where the bench asks for that.
function automatic int unsigned compare_writes(input string name, input write_t got[$],
                                               input write_t want[$], input int unsigned earlier,
                                               input logic count_own);
  int unsigned shown;
  int unsigned wrong;
  shown = 0;
  wrong = 0;
  if (got.size() != want.size()) begin
    wrong++;
    $display("  %s: %0d engine writes, model has %0d", name, got.size(), want.size());
  end
  for (int k = 0; k < got.size() && k < want.size(); k++) begin
    if (got[k] != want[k]) begin
      wrong++;
      if (shown < 3 && earlier + (count_own ? wrong : 0) <= REPORT_LIMIT) begin
        $display(
            "  %s: write %0d is unit %0d cycle %0d reg %0d data %h, model unit %0d cycle %0d reg %0d data %h",
            name, k, got[k].unit, got[k].cycle, got[k].addr, got[k].data, want[k].unit,
            want[k].cycle, want[k].addr, want[k].data);
        shown++;
      end
    end
  end
  return wrong;
endfunction
