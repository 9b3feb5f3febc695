// APB host model

module lv_tb_apb (
    input logic clk,
    input logic tb_rst_n,
    input logic rst_n,

    output logic [11:0] paddr,
    output logic psel,
    output logic penable,
    output logic pwrite,
    output logic [31:0] pwdata,
    output logic [3:0] pstrb,
    output logic [2:0] pprot,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,

    input int unsigned frames_accepted,
    input int unsigned frames_total,
    input int unsigned records,
    input int unsigned beats,
    input logic drained,
    output int unsigned errors,
    output int unsigned frame_limit,
    output int unsigned beat_limit,
    output logic hold_reset,
    output int unsigned resets,
    output logic done
);

  typedef enum int {
    ACCESS_WRITE,
    ACCESS_READ,
    ACCESS_POLL,
    ACCESS_RESET,
    ACCESS_IDLE,
    ACCESS_RECORDS,
    ACCESS_STROBE,
    ACCESS_WRITE_ERROR,
    ACCESS_READ_ERROR,
    ACCESS_IRQ,
    ACCESS_RESET_BEATS
  } access_kind_e;

  typedef struct {
    int unsigned  after_frames;
    access_kind_e kind;
    logic [11:0]  addr;
    logic [31:0]  data;
    logic [31:0]  mask;
    logic [3:0]   strobe;
    int unsigned  count;
    int unsigned  extra_frames;
    int unsigned  beats;
    bit           chain;
  } access_t;

  localparam logic [11:0] CTRL_ADDR = 12'h004;
  localparam int unsigned COMMIT_BIT = 1;

  access_t script[$];
  int unsigned beat_limits[$];
  int unsigned position;
  longint unsigned waiting_cycles;
  longint unsigned block_cycle;
  int fd_log;

  // The interrupt is not a port of this model, so it is taken from the testbench top
  logic irq;
  assign irq = lv_tb.irq;

  // Load script
  task automatic load(input string path);
    int fd;
    string line;
    int unsigned after;
    string kind;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [3:0] strobe;
    int unsigned count;
    int unsigned extra;
    int unsigned beat_count;
    access_t access;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "apb: cannot open %s", path);

    // Log commits and polls beside the script, as apb.log for apb.txt
    fd_log = $fopen({path.substr(0, path.len() - 5), ".log"}, "w");
    if (fd_log == 0) $fatal(1, "apb: cannot write the log beside %s", path);
    waiting_cycles = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2) continue;
      if ($sscanf(line, "%d %s", after, kind) != 2) $fatal(1, "apb: malformed line '%s'", line);
      access.after_frames = after;
      access.data = '0;
      access.mask = '0;
      access.addr = '0;
      access.strobe = 4'hF;
      access.count = 0;
      access.extra_frames = 0;
      access.beats = 0;
      access.chain = 1'b0;
      if (kind == "W" || kind == "C") begin
        if ($sscanf(line, "%d %s %h %h", after, kind, addr, data) != 4)
          $fatal(1, "apb: malformed write '%s'", line);
        access.kind  = ACCESS_WRITE;
        access.addr  = addr;
        access.data  = data;
        access.chain = kind == "C";
      end else if (kind == "S") begin
        if ($sscanf(line, "%d %s %h %h %h", after, kind, addr, data, strobe) != 5)
          $fatal(1, "apb: malformed strobe write '%s'", line);
        access.kind   = ACCESS_STROBE;
        access.addr   = addr;
        access.data   = data;
        access.strobe = strobe;
      end else if (kind == "E") begin
        strobe = 4'hF;
        if ($sscanf(line, "%d %s %h %h %h", after, kind, addr, data, strobe) < 4)
          $fatal(1, "apb: malformed refused write '%s'", line);
        access.kind   = ACCESS_WRITE_ERROR;
        access.addr   = addr;
        access.data   = data;
        access.strobe = strobe;
      end else if (kind == "F") begin
        if ($sscanf(line, "%d %s %h", after, kind, addr) != 3)
          $fatal(1, "apb: malformed refused read '%s'", line);
        access.kind = ACCESS_READ_ERROR;
        access.addr = addr;
      end else if (kind == "Q") begin
        if ($sscanf(line, "%d %s %d", after, kind, count) != 3 || count > 1)
          $fatal(1, "apb: malformed interrupt check '%s'", line);
        access.kind  = ACCESS_IRQ;
        access.count = count;
      end else if (kind == "R") begin
        if ($sscanf(line, "%d %s %h %h %h", after, kind, addr, data, mask) != 5)
          $fatal(1, "apb: malformed read '%s'", line);
        access.kind = ACCESS_READ;
        access.addr = addr;
        access.data = data;
        access.mask = mask;
      end else if (kind == "P") begin
        access.kind = ACCESS_POLL;
        access.addr = 12'h008;
      end else if (kind == "X") begin
        // The optional last field lets frames through in the first cycle after the reset. The
        // simulator's $sscanf answers -1 when the line ends before the last field, so it is read
        // on its own.
        extra = 0;
        if ($sscanf(line, "%d %s %d", after, kind, count) != 3 || count == 0)
          $fatal(1, "apb: malformed reset '%s'", line);
        void'($sscanf(line, "%d %s %d %d", after, kind, count, extra));
        access.kind = ACCESS_RESET;
        access.count = count;
        access.extra_frames = extra;
        waiting_cycles += count;
      end else if (kind == "B") begin
        extra = 0;
        if ($sscanf(
                line, "%d %s %d %d", after, kind, beat_count, count
            ) != 4 || count == 0 || beat_count == 0)
          $fatal(1, "apb: malformed reset on beats '%s'", line);
        void'($sscanf(line, "%d %s %d %d %d", after, kind, beat_count, count, extra));
        access.kind = ACCESS_RESET_BEATS;
        access.beats = beat_count;
        access.count = count;
        access.extra_frames = extra;
        waiting_cycles += count;
      end else if (kind == "I") begin
        if ($sscanf(line, "%d %s %d", after, kind, count) != 3)
          $fatal(1, "apb: malformed idle '%s'", line);
        access.kind  = ACCESS_IDLE;
        access.count = count;
        waiting_cycles += count;
      end else if (kind == "D") begin
        if ($sscanf(line, "%d %s %d", after, kind, count) != 3)
          $fatal(1, "apb: malformed record wait '%s'", line);
        access.kind  = ACCESS_RECORDS;
        access.count = count;
      end else begin
        $fatal(1, "apb: unknown access '%s'", line);
      end
      script.push_back(access);
    end
    $fclose(fd);

    // Let the sink take beats up to the next reset that waits for them, and none after
    beat_limits = {};
    beat_count  = '1;
    for (int index = script.size() - 1; index >= 0; index--) begin
      if (script[index].kind == ACCESS_RESET_BEATS) beat_count = script[index].beats;
      beat_limits.push_front(beat_count);
    end
    $display("apb: %0d accesses from %s", script.size(), path);
  endtask

  typedef enum int {
    PHASE_IDLE,
    PHASE_SETUP,
    PHASE_ACCESS,
    PHASE_RESET,
    PHASE_WAIT
  } phase_e;

  phase_e phase;
  int unsigned shown;
  int unsigned countdown;
  int unsigned release_limit;

  assign pprot = 3'b000;
  assign done  = position == script.size();

  // Hold frames back until every access due before them has run
  always_comb begin
    frame_limit = '1;
    if (position < script.size()) begin
      frame_limit = script[position].after_frames;
      if (release_limit > frame_limit) frame_limit = release_limit;
    end
  end

  assign beat_limit = (position < script.size()) ? beat_limits[position] : '1;

  // Accesses due after the last frame wait until the block has drained
  function automatic bit due(input int unsigned line);
    return line < script.size() && frames_accepted >= script[line].after_frames
        && (script[line].after_frames < frames_total || drained);
  endfunction

  function automatic bit is_transfer(input access_kind_e kind);
    return kind == ACCESS_WRITE || kind == ACCESS_READ || kind == ACCESS_POLL
        || kind == ACCESS_STROBE || kind == ACCESS_WRITE_ERROR || kind == ACCESS_READ_ERROR;
  endfunction

  function automatic bit is_write(input access_kind_e kind);
    return kind == ACCESS_WRITE || kind == ACCESS_STROBE || kind == ACCESS_WRITE_ERROR;
  endfunction

  function automatic logic [3:0] strobe_of(input access_t access);
    return is_write(access.kind) ? access.strobe : 4'h0;
  endfunction

  // Drive the setup phase of a transfer
  task automatic start_setup(input access_t access);
    paddr  <= access.addr;
    pwrite <= is_write(access.kind);
    pwdata <= access.data;
    pstrb  <= strobe_of(access);
    psel   <= 1'b1;
    phase  <= PHASE_SETUP;
  endtask

  // Count cycles since the end of the last block reset, like the block's own counter
  always_ff @(posedge clk) block_cycle <= (rst_n === 1'b1) ? block_cycle + 1 : 0;

  // Step through the script one transfer at a time
  always_ff @(posedge clk) begin
    if (!tb_rst_n) begin
      phase <= PHASE_IDLE;
      psel <= 1'b0;
      penable <= 1'b0;
      pwrite <= 1'b0;
      paddr <= '0;
      pwdata <= '0;
      pstrb <= '0;
      position <= 0;
      errors <= 0;
      shown <= '1;
      hold_reset <= 1'b0;
      resets <= 0;
      countdown <= 0;
      release_limit <= 0;
    end else begin
      unique case (phase)
        PHASE_IDLE: begin
          if (rst_n && due(position)) begin
            if ((position % 16 == 0 || !is_transfer(
                    script[position].kind
                )) && shown != position) begin
              shown <= position;
              $display("apb: access %0d of %0d after %0d frames", position, script.size(),
                       frames_accepted);
              $fflush();
            end
            unique case (script[position].kind)
              ACCESS_RESET, ACCESS_RESET_BEATS: begin
                if (script[position].kind == ACCESS_RESET || beats >= script[position].beats) begin
                  $display("apb: reset for %0d cycles after %0d frames and %0d record beats",
                           script[position].count, frames_accepted, beats);
                  hold_reset <= 1'b1;
                  countdown <= script[position].count;
                  resets <= resets + 1;
                  phase <= PHASE_RESET;
                end
              end
              ACCESS_IDLE, ACCESS_RECORDS: begin
                countdown <= script[position].count;
                phase <= PHASE_WAIT;
              end
              ACCESS_IRQ: begin
                if (irq !== script[position].count[0]) begin
                  $display("apb: ERROR irq is %b after %0d frames, expected %0d", irq,
                           frames_accepted, script[position].count);
                  errors <= errors + 1;
                end
                position <= position + 1;
              end
              default: begin
                start_setup(script[position]);
              end
            endcase
          end
        end
        PHASE_RESET: begin
          if (countdown > 1) begin
            countdown <= countdown - 1;
          end else begin
            // Start the next transfer in the same edge that releases reset, so its setup phase
            // falls in the first cycle after reset
            hold_reset <= 1'b0;
            position <= position + 1;
            release_limit <= frames_accepted + script[position].extra_frames;
            if (due(position + 1) && is_transfer(script[position+1].kind)) begin
              start_setup(script[position+1]);
            end else begin
              phase <= PHASE_IDLE;
            end
          end
        end
        PHASE_WAIT: begin
          if (script[position].kind == ACCESS_IDLE) begin
            if (countdown > 1) begin
              countdown <= countdown - 1;
            end else begin
              position <= position + 1;
              phase <= PHASE_IDLE;
            end
          end else if (records >= script[position].count) begin
            position <= position + 1;
            phase <= PHASE_IDLE;
          end
        end
        PHASE_SETUP: begin
          penable <= 1'b1;
          phase   <= PHASE_ACCESS;
        end
        default: begin
          if (pready) begin
            psel <= 1'b0;
            penable <= 1'b0;
            pwrite <= 1'b0;
            phase <= PHASE_IDLE;
            unique case (script[position].kind)
              ACCESS_WRITE, ACCESS_STROBE: begin
                if (pslverr) begin
                  $display("apb: ERROR write %03h <= %08h strobe %h answered PSLVERR", paddr,
                           pwdata, pstrb);
                  errors <= errors + 1;
                end else if (paddr == CTRL_ADDR && pwdata[COMMIT_BIT] && pstrb[0]) begin
                  $fdisplay(fd_log, "commit_cycle %0d", block_cycle);
                  $fflush(fd_log);
                end
                position <= position + 1;
              end
              ACCESS_WRITE_ERROR: begin
                if (!pslverr) begin
                  $display("apb: ERROR write %03h <= %08h strobe %h answered without PSLVERR",
                           paddr, pwdata, pstrb);
                  errors <= errors + 1;
                end
                position <= position + 1;
              end
              ACCESS_READ_ERROR: begin
                if (!pslverr) begin
                  $display("apb: ERROR read %03h = %08h answered without PSLVERR", paddr, prdata);
                  errors <= errors + 1;
                end
                position <= position + 1;
              end
              ACCESS_READ: begin
                if (pslverr || ((prdata & script[position].mask)
                    != (script[position].data & script[position].mask))) begin
                  $display("apb: ERROR read %03h = %08h (error %0d), expected %08h mask %08h",
                           paddr, prdata, pslverr, script[position].data, script[position].mask);
                  errors <= errors + 1;
                end
                position <= position + 1;
              end
              default: begin
                if (pslverr) errors <= errors + 1;
                if (pslverr || !prdata[1]) position <= position + 1;
                if (!pslverr && !prdata[1]) begin
                  $fdisplay(fd_log, "poll_cycle %0d", block_cycle);
                  $fflush(fd_log);
                end
              end
            endcase

            // Start a chained transfer's setup phase in the edge that ends this access phase
            if (script[position].chain) begin
              if (due(position + 1) && is_transfer(script[position+1].kind)) begin
                start_setup(script[position+1]);
              end else begin
                $display("apb: ERROR access %0d cannot follow the chained write at once", position + 1);
                errors <= errors + 1;
              end
            end
          end
        end
      endcase
    end
  end

endmodule
