// Association job queue

module lv_assoc_queue #(
    parameter  int unsigned N_CH     = 8,
    parameter  bit          PHASE    = 1'b0,
    parameter  type         job_type = lv_pkg::job_t,
    localparam int unsigned CH_IDX_W = (N_CH > 1) ? $clog2(N_CH) : 1,
    localparam int unsigned LEVEL_W  = $clog2(lv_pkg::JOB_DEPTH + 1),
    localparam int unsigned WORD_W   = lv_pkg::RANGE_W + lv_pkg::DT_W
) (
    input logic clk,
    input logic rst_n,

    input logic word_write,
    input logic [CH_IDX_W-1:0] word_ch,
    input logic [WORD_W-1:0] word_data,
    input logic push,
    // verilator lint_off UNUSEDSIGNAL
    // The per-channel fields arrive through the word port.
    input job_type header,
    // verilator lint_on UNUSEDSIGNAL

    output logic [LEVEL_W-1:0] level,
    output logic room,

    lv_stream_if.source jobs
);

  import lv_pkg::*;

  localparam int unsigned SLOT_W = $clog2(JOB_DEPTH);
  localparam int unsigned ADDR_W = SLOT_W + CH_IDX_W;
  localparam int unsigned WORDS = JOB_DEPTH << CH_IDX_W;
  localparam int unsigned COUNT_W = 4;

  typedef struct packed {
    logic [CODE_W-1:0] code;
    logic bank;
    tag_t t_ref;
    logic [CH_W-1:0] ref_ch;
    logic [MAX_CH-1:0] mask;
    logic [COUNT_W-1:0] count;
    job_flags_t flags;
    cycle_t close_cycle;
  } header_t;

  logic [SLOT_W-1:0] write_slot;
  logic [SLOT_W-1:0] read_slot;
  header_t headers[JOB_DEPTH];
  logic pop;

  assign room = level < LEVEL_W'(JOB_DEPTH);

  // Occupancy, counting the job on the output until it is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_slot <= '0;
      read_slot <= '0;
      level <= '0;
    end else begin
      if (push) write_slot <= write_slot + 1'b1;
      if (pop) read_slot <= read_slot + 1'b1;
      level <= level + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // Store headers in flops
  always_ff @(posedge clk) begin
    if (push) begin
      headers[write_slot].code <= header.code;
      headers[write_slot].bank <= header.bank;
      headers[write_slot].t_ref <= header.t_ref;
      headers[write_slot].ref_ch <= header.ref_ch;
      headers[write_slot].mask <= header.mask;
      headers[write_slot].count <= header.count;
      headers[write_slot].flags <= header.flags;
      headers[write_slot].close_cycle <= header.close_cycle;
    end
  end

  // Per-channel words in the register file, one slot of N_CH words per job
  logic read_enable;
  logic [ADDR_W-1:0] read_addr;
  // verilator lint_off UNUSEDSIGNAL
  // The phase build leaves the top of each word unused.
  logic [WORD_W-1:0] read_data;
  // verilator lint_on UNUSEDSIGNAL

  lv_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_words (
      .clk(clk),
      .re(read_enable),
      .raddr(read_addr),
      .rdata(read_data),
      .we(word_write),
      .waddr({write_slot, word_ch}),
      .wdata(word_data)
  );

  // Load the head job into the output register
  logic out_valid;
  logic loading;
  logic [CH_IDX_W-1:0] load_ch;
  logic load_last;
  logic [1:0] return_valid;
  logic [1:0] return_last;
  logic [CH_IDX_W-1:0] return_ch[2];
  job_type out_job;

  assign load_last   = load_ch == CH_IDX_W'(N_CH - 1);
  assign read_enable = loading;
  assign read_addr   = {read_slot, load_ch};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading <= 1'b0;
      load_ch <= '0;
      return_valid <= '0;
      out_valid <= 1'b0;
    end else begin
      if (!out_valid && !loading && return_valid == '0 && level != '0) begin
        loading <= 1'b1;
        load_ch <= '0;
      end else if (loading) begin
        if (load_last) begin
          loading <= 1'b0;
        end else begin
          load_ch <= load_ch + 1'b1;
        end
      end

      return_valid <= {return_valid[0], loading};

      if (pop) begin
        out_valid <= 1'b0;
      end else if (return_valid[1] && return_last[1]) begin
        out_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    return_last  <= {return_last[0], load_last};
    return_ch[0] <= load_ch;
    return_ch[1] <= return_ch[0];
  end

  // Fill the output job, channels past N_CH stay zero
  if (PHASE) begin : g_phase
    always_ff @(posedge clk) begin
      if (loading && load_ch == '0) begin
        out_job <= '0;
        out_job.code <= headers[read_slot].code;
        out_job.bank <= headers[read_slot].bank;
        out_job.t_ref <= headers[read_slot].t_ref;
        out_job.ref_ch <= headers[read_slot].ref_ch;
        out_job.mask <= headers[read_slot].mask;
        out_job.count <= headers[read_slot].count;
        out_job.flags <= headers[read_slot].flags;
        out_job.close_cycle <= headers[read_slot].close_cycle;
      end else if (return_valid[1]) begin
        out_job.phase[return_ch[1]] <= read_data[DT_W+:TURN_W];
        out_job.dt[return_ch[1]] <= read_data[DT_W-1:0];
      end
    end
  end else begin : g_range
    always_ff @(posedge clk) begin
      if (loading && load_ch == '0) begin
        out_job <= '0;
        out_job.code <= headers[read_slot].code;
        out_job.bank <= headers[read_slot].bank;
        out_job.t_ref <= headers[read_slot].t_ref;
        out_job.ref_ch <= headers[read_slot].ref_ch;
        out_job.mask <= headers[read_slot].mask;
        out_job.count <= headers[read_slot].count;
        out_job.flags <= headers[read_slot].flags;
        out_job.close_cycle <= headers[read_slot].close_cycle;
      end else if (return_valid[1]) begin
        out_job.range_diff[return_ch[1]] <= read_data[WORD_W-1:DT_W];
        out_job.dt[return_ch[1]] <= read_data[DT_W-1:0];
      end
    end
  end

  assign jobs.valid = out_valid && rst_n;
  assign jobs.data = out_job;
  assign pop = jobs.valid && jobs.ready;

endmodule
