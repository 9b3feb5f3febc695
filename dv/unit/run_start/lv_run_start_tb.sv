// Run start testbench

`timescale 1ns / 1ps

module lv_run_start_tb #(
    parameter int unsigned N_CH = 8,
    parameter int unsigned N_CODES = 8,
    parameter int unsigned MAX_TAPS = 2044
);

  localparam int unsigned INDEX_W = 48;
  localparam int unsigned FRAME_W = INDEX_W + 24 * N_CH;
  localparam int unsigned PHASES = 8;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned TIMEOUT_CYCLES = 8_000_000;

  // Registers
  localparam logic [11:0] CTRL = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] CODE_EN = 12'h00C;
  localparam logic [11:0] W_DET = 12'h028;
  localparam logic [11:0] HOLDOFF = 12'h02C;
  localparam logic [11:0] CODE_LEN = 12'h040;
  localparam logic [11:0] GEOM_X = 12'h080;
  localparam logic [11:0] GEOM_Y = 12'h0A0;
  localparam logic [11:0] SOUND_SPEED = 12'h0E0;
  localparam logic [11:0] APERTURE = 12'h0E4;
  localparam int unsigned RUN = 0;
  localparam int unsigned COMMIT = 1;
  localparam int unsigned GEOM_PENDING = 1;

  // Record status
  localparam int unsigned GAP = 5;
  localparam int unsigned ABORTED = 6;

  // Ping and association window
  // A 1-chip ping at 1,500 m/s under a 30 m aperture gives a window of 3,840
  // samples, and with W_DET 16 the window closes 4,352 samples after the
  // arrival. The detector window of 20 baseband samples ends long before the
  // gap, so only the discontinuity marker can set GAP.
  localparam int unsigned DETECT_WINDOW = 16;
  localparam int unsigned HOLDOFF_SAMPLES = 16;
  localparam logic [31:0] SPEED_1500 = 32'd1500 << 16;
  localparam logic [31:0] APERTURE_30 = 32'd30 << 16;
  localparam int unsigned CHIP_SAMPLES = 32;
  localparam int AMPLITUDE = 1 << 20;
  localparam int unsigned ARM_FRAMES = 600;
  localparam int unsigned PING_SPACING = 4600;
  localparam int unsigned TAG_TOLERANCE = 64;

  // Run start sweep
  localparam int unsigned SETTLE_FRAMES = 24;

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct {
    string name;
    index_t ping;
    bit has_gap;
    bit seen;
  } ping_t;

  typedef struct {
    logic [11:0] status;
    logic [63:0] tag;
  } record_t;

  logic clk;
  logic rst_n;

  logic [FRAME_W-1:0] s_axis_tdata;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [63:0] m_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic m_axis_tlast;
  logic irq;

  longint unsigned cycle;
  int unsigned accepted;
  int unsigned beat_pos;
  int unsigned errors;
  index_t next_index;
  index_t run_start;
  index_t ping_start;
  bit ping_armed;
  record_t current;
  record_t records[$];
  logic [FRAME_W-1:0] frames[$];
  ping_t pings[$];

  lv_top #(
      .N_CH(N_CH),
      .N_CODES(N_CODES),
      .MAX_TAPS(MAX_TAPS)
  ) u_top (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .irq(irq)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always_ff @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  // Offer queued frames in order
  always_comb begin
    s_axis_tvalid = rst_n && accepted < frames.size();
    s_axis_tdata  = (accepted < frames.size()) ? frames[accepted] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) accepted <= 0;
    else if (s_axis_tvalid && s_axis_tready) accepted <= accepted + 1;
  end

  // Collect records
  assign m_axis_tready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_pos <= 0;
    end else if (m_axis_tvalid) begin
      if (beat_pos == 0) current.status <= m_axis_tdata[11:0];
      if (beat_pos == 1) current.tag <= m_axis_tdata;
      if (m_axis_tlast) begin
        if (beat_pos != 7) begin
          $display("[%0d] ERROR tlast on beat %0d of a record", cycle, beat_pos);
          errors++;
        end
        records.push_back('{status: current.status, tag: current.tag});
        $display("[%0d] record %0d: status 0x%03h, reference tag %0d", cycle, records.size() - 1,
                 current.status, current.tag);
        beat_pos <= 0;
      end else begin
        beat_pos <= beat_pos + 1;
      end
    end
  end

  // Register access
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] read_data);
    @(posedge clk);
    paddr <= addr;
    pwrite <= write;
    pwdata <= data;
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    read_data = prdata;
    if (pslverr) begin
      $display("[%0d] ERROR PSLVERR at 0x%03h", cycle, addr);
      errors++;
    end
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    apb(1'b1, addr, data, unused);
  endtask

  // Queue frames, all channels alike
  function automatic int sample_at(input index_t index);
    return (ping_armed && index >= ping_start && index < ping_start + CHIP_SAMPLES) ? AMPLITUDE : 0;
  endfunction

  task automatic send_frame();
    logic [FRAME_W-1:0] frame;
    frame[INDEX_W-1:0] = next_index;
    for (int ch = 0; ch < int'(N_CH); ch++) frame[INDEX_W+24*ch+:24] = 24'(sample_at(next_index));
    frames.push_back(frame);
    next_index++;
  endtask

  task automatic send_frames(input int unsigned count);
    repeat (count) send_frame();
  endtask

  task automatic drain_frames();
    wait (accepted == frames.size());
  endtask

  // Skip 5 to 40 samples to start a run on a phase
  task automatic skip_to_phase(input int unsigned phase, input int unsigned least);
    int unsigned missing;
    drain_frames();
    missing = least;
    while ((next_index + index_t'(missing)) % PHASES != phase) missing++;
    if (missing < 5 || missing > 40) $fatal(1, "gap of %0d samples outside 5 to 40", missing);
    next_index += index_t'(missing);
    run_start = next_index;
  endtask

  // Lower and raise RUN with no frame between
  task automatic toggle_run();
    drain_frames();
    write_reg(CTRL, 32'd0);
    write_reg(CTRL, 32'd1 << RUN);
    run_start = next_index;
  endtask

  // Set up code 0 and the geometry, then start
  task automatic configure();
    logic [31:0] status;
    $display("[%0d] configure: 1-chip code 0, W_DET %0d, HOLDOFF %0d, aperture 30 m at 1500 m/s",
             cycle, DETECT_WINDOW, HOLDOFF_SAMPLES);
    write_reg(W_DET, DETECT_WINDOW);
    write_reg(HOLDOFF, HOLDOFF_SAMPLES);
    write_reg(CODE_LEN, 32'd1);
    for (int ch = 0; ch < int'(N_CH); ch++) begin
      write_reg(GEOM_X + 12'(4 * ch), 32'(ch) << 12);
      write_reg(GEOM_Y + 12'(4 * ch), 32'(ch * ch) << 12);
    end
    write_reg(SOUND_SPEED, SPEED_1500);
    write_reg(APERTURE, APERTURE_30);
    write_reg(CTRL, 32'd1 << COMMIT);
    do apb(1'b0, STATUS, 32'd0, status); while (status[GEOM_PENDING]);
    write_reg(CODE_EN, 32'd1);
    write_reg(CTRL, 32'd1 << RUN);
  endtask

  // Start a run on every phase, after a gap and after RUN
  task automatic sweep_run_starts();
    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      send_frames(SETTLE_FRAMES);
      skip_to_phase(phase, 5);
      $display("[%0d] sweep: gap, run starts at index %0d (phase %0d)", cycle, next_index, phase);
      send_frames(SETTLE_FRAMES);
      while (next_index % PHASES != phase) send_frame();
      toggle_run();
      $display("[%0d] sweep: RUN toggled, run starts at index %0d (phase %0d)", cycle, next_index,
               phase);
    end
    send_frames(SETTLE_FRAMES);
  endtask

  // Send one ping, with a gap after it when a phase is given
  task automatic ping(input string name, input int phase);
    int unsigned gap_after;
    while (next_index - run_start < ARM_FRAMES) send_frame();
    drain_frames();
    ping_start = next_index;
    ping_armed = 1'b1;
    pings.push_back('{name: name, ping: ping_start, has_gap: phase >= 0, seen: 1'b0});
    if (phase < 0) begin
      $display("[%0d] %s: ping at index %0d, no gap", cycle, name, ping_start);
      send_frames(PING_SPACING);
    end else begin
      gap_after = 1000 + 125 * phase;
      send_frames(gap_after);
      skip_to_phase(phase, 5 + 4 * phase);
      $display(
          "[%0d] %s: ping at index %0d, gap of %0d samples %0d after it, run starts on phase %0d",
          cycle, name, ping_start, next_index - ping_start - gap_after, gap_after, phase);
      send_frames(PING_SPACING - gap_after);
    end
    ping_armed = 1'b0;
  endtask

  // Match every record to its ping by the reference tag
  task automatic check_records();
    for (int r = 0; r < records.size(); r++) begin
      longint distance;
      int match;
      match = -1;
      for (int p = 0; p < pings.size(); p++) begin
        distance = longint'(records[r].tag) - longint'(pings[p].ping) * 4096;
        if (distance < 0) distance = -distance;
        if (distance <= longint'(TAG_TOLERANCE) * 4096) match = p;
      end
      if (match < 0) begin
        $display("ERROR record %0d with tag %0d belongs to no ping", r, records[r].tag);
        errors++;
        continue;
      end
      pings[match].seen = 1'b1;
      if (records[r].status[ABORTED]) begin
        $display("ERROR %s: record is ABORTED", pings[match].name);
        errors++;
      end
      if (records[r].status[GAP] != pings[match].has_gap) begin
        $display("ERROR %s: GAP is %0b, expected %0b", pings[match].name, records[r].status[GAP],
                 pings[match].has_gap);
        errors++;
      end else begin
        $display("%s: GAP is %0b as expected", pings[match].name, records[r].status[GAP]);
      end
    end
    foreach (pings[p]) begin
      if (!pings[p].seen) begin
        $display("ERROR %s: no record", pings[p].name);
        errors++;
      end
    end
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = 4'hF;
    pprot = '0;
    next_index = '0;
    run_start = '0;
    ping_armed = 1'b0;
    $display("run start testbench, N_CH=%0d N_CODES=%0d MAX_TAPS=%0d", N_CH, N_CODES, MAX_TAPS);
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    configure();
    sweep_run_starts();
    $display("[%0d] sweep: done", cycle);

    ping("no_gap", -1);
    for (int phase = 0; phase < int'(PHASES); phase++) begin
      ping($sformatf("gap_phase_%0d", phase), phase);
    end
    drain_frames();
    $display("[%0d] %0d frames sent, waiting for %0d records", cycle, accepted, pings.size());
    fork
      wait (records.size() >= pings.size());
      repeat (3 * 20000) @(posedge clk);
    join_any
    disable fork;
    repeat (1000) @(posedge clk);

    check_records();
    if (records.size() != pings.size()) begin
      $display("ERROR %0d records for %0d pings", records.size(), pings.size());
      errors++;
    end
    if (errors != 0) begin
      $display("run start testbench: FAIL (%0d errors)", errors);
      $fatal(1, "run start testbench failed");
    end
    $display("run start testbench: passed, %0d records", records.size());
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #(2 * TIMEOUT_CYCLES);
    $display("timeout after %0d cycles", TIMEOUT_CYCLES);
    $fatal(1, "run start testbench timed out");
  end

endmodule
