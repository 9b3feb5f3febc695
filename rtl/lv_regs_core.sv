// Register file shared by the register blocks

module lv_regs_core
  import lv_pkg::*;
#(
    parameter int unsigned N_CH = 8,
    parameter int unsigned N_CODES = 8,
    parameter logic [31:0] ID_WORD = BLOCK_ID,
    parameter logic [RELEASE_W-1:0] MAJOR = RELEASE_MAJOR,
    parameter logic [RELEASE_W-1:0] MINOR = RELEASE_MINOR,
    localparam int unsigned COUNT_W = $clog2(FIX_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Registers of the block, decoded by the block from paddr
    input  logic        ext_hit,
    input  logic        ext_read_only,
    input  logic        ext_static,
    input  logic [31:0] ext_read_data,
    output logic        write,
    output logic [31:0] merged,

    // Shadowed geometry and its banks
    output logic [      N_CH-1:0][COORD_W-1:0] shadow_x,
    output logic [      N_CH-1:0][COORD_W-1:0] shadow_y,
    output logic [      N_CH-1:0][COORD_W-1:0] shadow_z,
    output logic [   SPEED_W-1:0]              shadow_speed,
    output logic [APERTURE_W-1:0]              shadow_aperture,
    output logic                               commit,
    input  logic                               geom_pending,
    input  logic                               current,

    // Record queue
    input logic [COUNT_W-1:0] records,
    input logic [COUNT_W-1:0] released,
    input logic               record_written,
    input logic               record_late,

    output logic irq,

    lv_cfg_if.regs cfg
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned INDEX_SEL_W = 7;
  localparam int unsigned CHIP_WORDS = CHIP_BITS / WORD_W;
  localparam int unsigned THRESHOLD_W = 5;
  localparam int unsigned FLOOR_EXP_LSB = 16;

  // STATUS fields
  localparam int unsigned STATUS_RUN = 0;
  localparam int unsigned STATUS_PENDING = 1;
  localparam int unsigned STATUS_BANK = 2;
  localparam int unsigned STATUS_RECORDS_LSB = 8;
  localparam int unsigned STATUS_EPOCH_LSB = 16;

  // VERSION fields
  localparam int unsigned VERSION_MINOR_LSB = 0;
  localparam int unsigned VERSION_MAJOR_LSB = 8;

  // CTRL fields
  localparam int unsigned CTRL_RUN = 0;
  localparam int unsigned CTRL_COMMIT = 1;

  typedef logic [WORD_W-1:0] word_t;

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_CODE_EN,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_IRQ_THRESHOLD,
    SEL_VERSION,
    SEL_NCO_FWORD,
    SEL_DDC_SHIFT,
    SEL_W_DET,
    SEL_HOLDOFF,
    SEL_CFAR_ALPHA,
    SEL_CFAR_FLOOR,
    SEL_GATE_SHIFT,
    SEL_CODE_LEN,
    SEL_CABLE_DELAY,
    SEL_GEOM_X,
    SEL_GEOM_Y,
    SEL_GEOM_Z,
    SEL_SOUND_SPEED,
    SEL_APERTURE,
    SEL_COUNTER,
    SEL_CODE_CHIPS
  } reg_sel_e;

  // Merge the strobed bytes of a write into the old value
  function automatic word_t merge_bytes(input word_t old, input word_t data,
                                        input logic [3:0] strobes);
    word_t result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobes[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  // Mode and live registers
  logic run;
  epoch_t epoch;
  logic [N_CODES-1:0] code_en;
  cycle_t cycle;
  logic [IRQ_W-1:0] irq_enable;
  logic [THRESHOLD_W-1:0] irq_threshold;
  logic [ALPHA_W-1:0] cfar_alpha;
  logic [FLOOR_MANT_W-1:0] cfar_floor_mant;
  logic [CELL_EXP_W-1:0] cfar_floor_exp;
  logic [GATE_SHIFT_W-1:0] gate_shift;

  // Static registers
  logic [NCO_W-1:0] nco_fword;
  logic [DDC_SHIFT_W-1:0] ddc_shift;
  logic [W_DET_W-1:0] w_det;
  logic [HOLDOFF_W-1:0] holdoff;
  logic [N_CODES-1:0][CODE_LEN_W-1:0] code_len;
  logic [N_CH-1:0][CABLE_W-1:0] cable_delay;
  logic [N_CODES-1:0][CHIP_BITS-1:0] code_chips;

  // Shadowed geometry

  // Counters and interrupt
  logic [COUNTERS-1:0] count_event;
  logic [COUNTERS-1:0][WORD_W-1:0] counter;
  logic [IRQ_W-1:0] irq_sticky;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status;
  logic irq_pending;
  logic queue_level;

  // APB decode
  logic setup;
  logic access;
  reg_sel_e sel;

  // Arrays of eight words, decoded alike
  localparam int unsigned WORD_ARRAYS = 5;
  localparam logic [APB_ADDR_W-1:0] ARRAY_BASE[WORD_ARRAYS] = '{
      REG_CODE_LEN,
      REG_CABLE_DELAY,
      REG_GEOM_X,
      REG_GEOM_Y,
      REG_GEOM_Z
  };
  localparam reg_sel_e ARRAY_SEL[WORD_ARRAYS] = '{
      SEL_CODE_LEN,
      SEL_CABLE_DELAY,
      SEL_GEOM_X,
      SEL_GEOM_Y,
      SEL_GEOM_Z
  };
  localparam int unsigned ARRAY_SIZE[WORD_ARRAYS] = '{N_CODES, N_CH, N_CH, N_CH, N_CH};
  logic [INDEX_SEL_W-1:0] index;
  logic read_only;
  logic is_static;
  logic error;
  logic error_q;
  word_t read_data;
  word_t read_data_q;

  assign setup  = psel && !penable;
  assign access = psel && penable;

  // Decode the address into a register and an array index
  always_comb begin
    sel   = SEL_NONE;
    index = '0;

    if (paddr[1:0] == 2'b00) begin
      case (paddr)
        REG_ID: sel = SEL_ID;
        REG_CTRL: sel = SEL_CTRL;
        REG_STATUS: sel = SEL_STATUS;
        REG_CODE_EN: sel = SEL_CODE_EN;
        REG_IRQ_STATUS: sel = SEL_IRQ_STATUS;
        REG_IRQ_ENABLE: sel = SEL_IRQ_ENABLE;
        REG_IRQ_THRESHOLD: sel = SEL_IRQ_THRESHOLD;
        REG_VERSION: sel = SEL_VERSION;
        REG_NCO_FWORD: sel = SEL_NCO_FWORD;
        REG_DDC_SHIFT: sel = SEL_DDC_SHIFT;
        REG_W_DET: sel = SEL_W_DET;
        REG_HOLDOFF: sel = SEL_HOLDOFF;
        REG_CFAR_ALPHA: sel = SEL_CFAR_ALPHA;
        REG_CFAR_FLOOR: sel = SEL_CFAR_FLOOR;
        REG_GATE_SHIFT: sel = SEL_GATE_SHIFT;
        REG_SOUND_SPEED: sel = SEL_SOUND_SPEED;
        REG_APERTURE: sel = SEL_APERTURE;
        default: sel = SEL_NONE;
      endcase

      // Arrays of eight words
      for (int array = 0; array < WORD_ARRAYS; array++) begin
        if (paddr[11:5] == ARRAY_BASE[array][11:5] && 32'(paddr[4:2]) < ARRAY_SIZE[array]) begin
          sel   = ARRAY_SEL[array];
          index = INDEX_SEL_W'(paddr[4:2]);
        end
      end

      // Counters and chip words
      if (paddr[11:6] == REG_COUNTERS[11:6] && 32'(paddr[5:2]) < COUNTERS) begin
        sel   = SEL_COUNTER;
        index = INDEX_SEL_W'(paddr[5:2]);
      end
      if (paddr[11:9] == REG_CODE_CHIPS[11:9] && 32'(paddr[8:6]) < N_CODES) begin
        sel   = SEL_CODE_CHIPS;
        index = paddr[8:2];
      end
    end
  end

  // Classify the register
  always_comb begin
    read_only = 1'b0;
    is_static = 1'b0;
    case (sel)
      SEL_ID, SEL_VERSION, SEL_STATUS, SEL_COUNTER: read_only = 1'b1;
      SEL_NCO_FWORD, SEL_DDC_SHIFT, SEL_W_DET, SEL_HOLDOFF: is_static = 1'b1;
      SEL_CODE_LEN, SEL_CABLE_DELAY, SEL_CODE_CHIPS: is_static = 1'b1;
      default: ;
    endcase
  end

  // Refuse unlisted addresses, writes to read-only registers and static writes while running
  assign error = (sel == SEL_NONE && !ext_hit) || (pwrite && (read_only || ext_read_only))
      || (pwrite && (is_static || ext_static) && run);

  // Select the read value
  always_comb begin
    read_data = '0;
    case (sel)
      SEL_ID: read_data = ID_WORD;
      SEL_CTRL: read_data[CTRL_RUN] = run;
      SEL_STATUS: begin
        read_data[STATUS_RUN] = run;
        read_data[STATUS_PENDING] = geom_pending;
        read_data[STATUS_BANK] = current;
        read_data[STATUS_RECORDS_LSB+:COUNT_W] = records;
        read_data[STATUS_EPOCH_LSB+:EPOCH_W] = epoch;
      end
      SEL_CODE_EN: read_data = WORD_W'(code_en);
      SEL_IRQ_STATUS: read_data = WORD_W'(irq_status);
      SEL_IRQ_ENABLE: read_data = WORD_W'(irq_enable);
      SEL_IRQ_THRESHOLD: read_data = WORD_W'(irq_threshold);
      SEL_VERSION: begin
        read_data[VERSION_MINOR_LSB+:RELEASE_W] = MINOR;
        read_data[VERSION_MAJOR_LSB+:RELEASE_W] = MAJOR;
      end
      SEL_NCO_FWORD: read_data = nco_fword;
      SEL_DDC_SHIFT: read_data = WORD_W'(ddc_shift);
      SEL_W_DET: read_data = WORD_W'(w_det);
      SEL_HOLDOFF: read_data = WORD_W'(holdoff);
      SEL_CFAR_ALPHA: read_data = WORD_W'(cfar_alpha);
      SEL_CFAR_FLOOR: begin
        read_data[FLOOR_MANT_W-1:0] = cfar_floor_mant;
        read_data[FLOOR_EXP_LSB+:CELL_EXP_W] = cfar_floor_exp;
      end
      SEL_GATE_SHIFT: read_data = WORD_W'(gate_shift);
      SEL_CODE_LEN: begin
        for (int code = 0; code < N_CODES; code++) begin
          if (index == INDEX_SEL_W'(code)) read_data = WORD_W'(code_len[code]);
        end
      end
      SEL_CABLE_DELAY: begin
        for (int ch = 0; ch < N_CH; ch++) begin
          if (index == INDEX_SEL_W'(ch)) read_data = WORD_W'(cable_delay[ch]);
        end
      end
      SEL_GEOM_X: begin
        for (int ch = 0; ch < N_CH; ch++) begin
          if (index == INDEX_SEL_W'(ch)) read_data = shadow_x[ch];
        end
      end
      SEL_GEOM_Y: begin
        for (int ch = 0; ch < N_CH; ch++) begin
          if (index == INDEX_SEL_W'(ch)) read_data = shadow_y[ch];
        end
      end
      SEL_GEOM_Z: begin
        for (int ch = 0; ch < N_CH; ch++) begin
          if (index == INDEX_SEL_W'(ch)) read_data = shadow_z[ch];
        end
      end
      SEL_SOUND_SPEED: read_data = WORD_W'(shadow_speed);
      SEL_APERTURE: read_data = WORD_W'(shadow_aperture);
      SEL_COUNTER: begin
        for (int slot = 0; slot < COUNTERS; slot++) begin
          if (index == INDEX_SEL_W'(slot)) read_data = counter[slot];
        end
      end
      SEL_CODE_CHIPS: begin
        for (int code = 0; code < N_CODES; code++) begin
          for (int word = 0; word < CHIP_WORDS; word++) begin
            if (index == INDEX_SEL_W'(code * CHIP_WORDS + word)) begin
              read_data = code_chips[code][WORD_W*word+:WORD_W];
            end
          end
        end
      end
      default: read_data = '0;
    endcase
  end

  // Capture the response in the setup phase
  // The old value is captured for writes too and merged with the strobed bytes in the access phase.
  // The access phase then drives the port from flops only.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q <= 1'b0;
      read_data_q <= '0;
    end else if (setup) begin
      error_q <= error;
      read_data_q <= ext_hit ? ext_read_data : read_data;
    end
  end

  assign pready  = rst_n && access;
  assign pslverr = rst_n && access && error_q;
  assign prdata  = read_data_q;

  // Writes land at the end of the access phase
  assign write   = access && pwrite && !error_q;
  assign merged  = merge_bytes(read_data_q, pwdata, pstrb);
  assign commit  = write && sel == SEL_CTRL && pstrb[0] && pwdata[CTRL_COMMIT];

  // Mode and live registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run <= 1'b0;
      epoch <= '0;
      code_en <= '0;
      irq_enable <= '0;
      irq_threshold <= THRESHOLD_W'(1);
      cfar_alpha <= ALPHA_DEFAULT;
      cfar_floor_mant <= '0;
      cfar_floor_exp <= '0;
      gate_shift <= GATE_SHIFT_DEFAULT;
    end else if (write) begin
      unique case (sel)
        SEL_CTRL: begin
          run <= merged[CTRL_RUN];
          if (merged[CTRL_RUN] && !run) begin
            epoch <= epoch + 1'b1;
          end
        end
        SEL_CODE_EN: code_en <= merged[N_CODES-1:0];
        SEL_IRQ_ENABLE: irq_enable <= merged[IRQ_W-1:0];
        SEL_IRQ_THRESHOLD: irq_threshold <= merged[THRESHOLD_W-1:0];
        SEL_CFAR_ALPHA: cfar_alpha <= merged[ALPHA_W-1:0];
        SEL_CFAR_FLOOR: begin
          cfar_floor_mant <= merged[FLOOR_MANT_W-1:0];
          cfar_floor_exp  <= merged[FLOOR_EXP_LSB+:CELL_EXP_W];
        end
        SEL_GATE_SHIFT: gate_shift <= merged[GATE_SHIFT_W-1:0];
        default: ;
      endcase
    end
  end

  // Static registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nco_fword <= '0;
      ddc_shift <= DDC_SHIFT_DEFAULT;
      w_det <= W_DET_DEFAULT;
      holdoff <= HOLDOFF_DEFAULT;
      code_len <= '0;
      cable_delay <= '0;
      code_chips <= '0;
    end else if (write) begin
      unique case (sel)
        SEL_NCO_FWORD: nco_fword <= merged;
        SEL_DDC_SHIFT: ddc_shift <= merged[DDC_SHIFT_W-1:0];
        SEL_W_DET: w_det <= merged[W_DET_W-1:0];
        SEL_HOLDOFF: holdoff <= merged[HOLDOFF_W-1:0];
        SEL_CODE_LEN: begin
          for (int code = 0; code < N_CODES; code++) begin
            if (index == INDEX_SEL_W'(code)) code_len[code] <= merged[CODE_LEN_W-1:0];
          end
        end
        SEL_CABLE_DELAY: begin
          for (int ch = 0; ch < N_CH; ch++) begin
            if (index == INDEX_SEL_W'(ch)) cable_delay[ch] <= merged[CABLE_W-1:0];
          end
        end
        SEL_CODE_CHIPS: begin
          for (int code = 0; code < N_CODES; code++) begin
            for (int word = 0; word < CHIP_WORDS; word++) begin
              if (index == INDEX_SEL_W'(code * CHIP_WORDS + word)) begin
                code_chips[code][WORD_W*word+:WORD_W] <= merged;
              end
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Shadowed geometry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_x <= '0;
      shadow_y <= '0;
      shadow_z <= '0;
      shadow_speed <= '0;
      shadow_aperture <= '0;
    end else if (write) begin
      unique case (sel)
        SEL_GEOM_X: begin
          for (int ch = 0; ch < N_CH; ch++) begin
            if (index == INDEX_SEL_W'(ch)) shadow_x[ch] <= merged;
          end
        end
        SEL_GEOM_Y: begin
          for (int ch = 0; ch < N_CH; ch++) begin
            if (index == INDEX_SEL_W'(ch)) shadow_y[ch] <= merged;
          end
        end
        SEL_GEOM_Z: begin
          for (int ch = 0; ch < N_CH; ch++) begin
            if (index == INDEX_SEL_W'(ch)) shadow_z[ch] <= merged;
          end
        end
        SEL_SOUND_SPEED: shadow_speed <= merged[SPEED_W-1:0];
        SEL_APERTURE: shadow_aperture <= merged[APERTURE_W-1:0];
        default: ;
      endcase
    end
  end

  // Free-running cycle count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
  end

  // Drive the configuration
  assign cfg.run = run;
  assign cfg.epoch = epoch;
  assign cfg.code_en = code_en;
  assign cfg.cycle = cycle;
  assign cfg.nco_fword = nco_fword;
  assign cfg.ddc_shift = ddc_shift;
  assign cfg.cable_delay = cable_delay;
  assign cfg.code_len = code_len;
  assign cfg.code_chips = code_chips;
  assign cfg.w_det = w_det;
  assign cfg.holdoff = holdoff;
  assign cfg.cfar_alpha = cfar_alpha;
  assign cfg.cfar_floor_mant = cfar_floor_mant;
  assign cfg.cfar_floor_exp = cfar_floor_exp;
  assign cfg.gate_shift = gate_shift;

  // Count events
  always_comb begin
    count_event = '0;
    count_event[CNT_FRAMES] = cfg.ev_frame;
    count_event[CNT_STOPPED] = cfg.ev_stopped;
    count_event[CNT_GAPS] = cfg.ev_gap;
    count_event[CNT_STALE] = cfg.ev_stale;
    count_event[CNT_WRAPS] = cfg.ev_wrap;
    count_event[CNT_ARR_DROPPED] = cfg.ev_arr_dropped;
    count_event[CNT_DUPLICATES] = cfg.ev_duplicate;
    count_event[CNT_RECORDS] = record_written;
    count_event[CNT_LATE] = record_late;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter <= '0;
    end else begin
      for (int slot = 0; slot < COUNTERS; slot++) begin
        if (count_event[slot]) begin
          counter[slot] <= counter[slot] + 1'b1;
        end
      end
    end
  end

  // Collect interrupt causes
  // A duplicate is an arrival dropped by association, so it raises DROP as well.
  assign queue_level = released >= COUNT_W'(irq_threshold);

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_STALE] = cfg.ev_stale;
    irq_set[IRQ_GAP] = cfg.ev_gap;
    irq_set[IRQ_LATE] = record_late;
    irq_set[IRQ_DROP] = cfg.ev_arr_dropped || cfg.ev_duplicate;
    irq_set[IRQ_SLVERR] = pslverr;
  end

  // Clear sticky causes by writing ones, a new event wins
  always_comb begin
    irq_clear = '0;
    if (write && sel == SEL_IRQ_STATUS && pstrb[0]) begin
      irq_clear = pwdata[IRQ_W-1:0];
    end
    irq_clear[IRQ_QUEUE] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_sticky <= '0;
    end else begin
      irq_sticky <= (irq_sticky & ~irq_clear) | irq_set;
    end
  end

  always_comb begin
    irq_status = irq_sticky;
    irq_status[IRQ_QUEUE] = queue_level;
  end

  // Register the interrupt line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_pending <= 1'b0;
    end else begin
      irq_pending <= |(irq_status & irq_enable);
    end
  end

  assign irq = rst_n && irq_pending;

endmodule
