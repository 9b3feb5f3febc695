// Digitizer model

module lv_tb_digitizer #(
    parameter int unsigned N_CH = 8,
    localparam int unsigned FRAME_W = 48 + 24 * N_CH
) (
    input logic clk,
    input logic tb_rst_n,
    input logic rst_n,

    output logic [FRAME_W-1:0] tdata,
    output logic tvalid,
    input logic tready,

    input int unsigned frame_limit,
    output int unsigned accepted,
    output int unsigned late_frames,
    output int unsigned longest_stall,
    output logic done
);

  // Real-rate period is 2,343.75 cycles, kept in quarter cycles
  localparam longint unsigned PERIOD_QUARTERS = 9375;

  logic [FRAME_W-1:0] frames[$];
  bit real_rate;
  longint unsigned cycle;
  longint unsigned start_cycle;
  int unsigned stall;

  // Load frames
  task automatic load(input string path, input bit real_pacing);
    int fd;
    int fields;
    logic [47:0] index;
    logic [23:0] sample[8];
    logic [FRAME_W-1:0] frame;
    real_rate = real_pacing;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "digitizer: cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h\n",
          index,
          sample[0],
          sample[1],
          sample[2],
          sample[3],
          sample[4],
          sample[5],
          sample[6],
          sample[7]
      );
      if (fields == 9) begin
        frame = '0;
        frame[47:0] = index;
        for (int ch = 0; ch < int'(N_CH); ch++) frame[48+24*ch+:24] = sample[ch];
        frames.push_back(frame);
      end else if (fields > 0) begin
        $fatal(1, "digitizer: malformed line in %s", path);
      end
    end
    $fclose(fd);
    $display("digitizer: %0d frames from %s, %s pacing", frames.size(), path,
             real_rate ? "real" : "fast");
  endtask

  function automatic longint unsigned due_cycle(input int unsigned frame);
    return start_cycle + (longint'(frame) * PERIOD_QUARTERS) / 4;
  endfunction

  assign done  = accepted == frames.size();
  assign tdata = (accepted < frames.size()) ? frames[accepted] : '0;

  // Offer frames, from the first cycle after any reset
  always_comb begin
    tvalid = 1'b0;
    if (rst_n && accepted < frames.size() && accepted < frame_limit) begin
      tvalid = !real_rate || cycle >= due_cycle(accepted);
    end
  end

  // Count handshakes, late frames and input stalls across block resets
  always_ff @(posedge clk) begin
    if (!tb_rst_n) begin
      accepted <= 0;
      late_frames <= 0;
      longest_stall <= 0;
      stall <= 0;
      cycle <= 0;
      start_cycle <= 64;
    end else begin
      cycle <= cycle + 1;
      if (tvalid && tready) accepted <= accepted + 1;
      if (real_rate && accepted + 1 < frames.size() && !(tvalid && tready) && cycle == due_cycle(
              accepted + 1
          )) begin
        late_frames <= late_frames + 1;
      end
      if (tvalid && !tready) begin
        stall <= stall + 1;
        if (stall + 1 > longest_stall) longest_stall <= stall + 1;
      end else begin
        stall <= 0;
      end
    end
  end

endmodule
