// APB host model

module lv_tb_apb (
    input logic clk,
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
    output int unsigned errors,
    output logic done
);

  typedef enum int {
    ACCESS_WRITE,
    ACCESS_READ,
    ACCESS_POLL
  } access_kind_e;

  typedef struct {
    int unsigned after_frames;
    access_kind_e kind;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
  } access_t;

  access_t script[$];
  int unsigned position;

  // Load script
  task automatic load(input string path);
    int fd;
    string line;
    int unsigned after;
    string kind;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    access_t access;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "apb: cannot open %s", path);
    while ($fgets(line, fd) > 0) begin
      if (line.len() < 2) continue;
      if ($sscanf(line, "%d %s", after, kind) != 2) $fatal(1, "apb: malformed line '%s'", line);
      access.after_frames = after;
      access.data = '0;
      access.mask = '0;
      access.addr = '0;
      if (kind == "W") begin
        if ($sscanf(line, "%d %s %h %h", after, kind, addr, data) != 4)
          $fatal(1, "apb: malformed write '%s'", line);
        access.kind = ACCESS_WRITE;
        access.addr = addr;
        access.data = data;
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
      end else begin
        $fatal(1, "apb: unknown access '%s'", line);
      end
      script.push_back(access);
    end
    $fclose(fd);
    $display("apb: %0d accesses from %s", script.size(), path);
  endtask

  // Run one transfer
  task automatic transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                          output logic [31:0] read_data, output logic error);
    paddr <= addr;
    pwrite <= write;
    pwdata <= data;
    pstrb <= write ? 4'hF : 4'h0;
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    read_data = prdata;
    error = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
  endtask

  assign pprot = 3'b000;
  assign done = position == script.size();

  initial begin
    logic [31:0] read_data;
    logic error;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    errors = 0;
    position = 0;
    wait (rst_n === 1'b1);
    @(posedge clk);
    while (1) begin
      while (position < script.size()) begin
        access_t access;
        access = script[position];
        while (frames_accepted < access.after_frames) @(posedge clk);
        case (access.kind)
          ACCESS_WRITE: begin
            transfer(1'b1, access.addr, access.data, read_data, error);
            if (error) begin
              $display("apb: ERROR write %03h <= %08h answered PSLVERR", access.addr, access.data);
              errors++;
            end
          end
          ACCESS_READ: begin
            transfer(1'b0, access.addr, '0, read_data, error);
            if (error || ((read_data & access.mask) != (access.data & access.mask))) begin
              $display("apb: ERROR read %03h = %08h (error %0d), expected %08h mask %08h",
                       access.addr, read_data, error, access.data, access.mask);
              errors++;
            end
          end
          default: begin
            do transfer(1'b0, access.addr, '0, read_data, error); while (read_data[1] && !error);
            if (error) errors++;
          end
        endcase
        position++;
      end
      @(posedge clk);
    end
  end

endmodule
