module tvr_apb_master (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);

  int gap;  // idle cycles after each transfer, 0 for back to back
  bit trace;
  int max_wait = 16;  // access cycles before a missing PREADY fails the test
  bit aborted;  // the last transfer was cut by a reset
  int unsigned last_end;  // edge that ended the last access phase
  int unsigned transfers;

  initial begin
    trace = $test$plusargs("APB_TRACE");
    if (!$value$plusargs("APB_GAP=%d", gap)) gap = 1;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    busy = 0;
  end

  // Outputs are driven at the falling edge, so a back-to-back transfer keeps PSEL high without
  // racing the idle drive of the previous one.
  bit busy;

  // Address and write data are don't-care outside a transfer, so they carry noise there.
  always @(negedge clk) begin
    if (!busy) begin
      psel = 0;
      penable = 0;
      pwrite = 0;
      paddr = 12'($urandom);
      pwdata = $urandom;
    end
  end

  task automatic transfer(input bit is_write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    busy = 1;
    aborted = 0;
    rdata = '0;
    err = 0;

    // SETUP
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = is_write;
    paddr = addr;
    pwdata = is_write ? data : $urandom;
    pstrb = is_write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(posedge clk);
    if (!rst_n) aborted = 1;

    // ACCESS
    if (!aborted) begin
      @(negedge clk);
      penable = 1;
    end
    waits = 0;
    while (!aborted) begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1;
      end else if (pready) begin
        break;
      end else if (++waits > max_wait) begin
        tvr_tb_pkg::tb_error($sformatf("APB: no PREADY for 0x%03h", addr));
        aborted = 1;
      end
    end
    if (!aborted) begin
      rdata = prdata;
      err   = pslverr;
      if ($isunknown(pslverr) || (!is_write && $isunknown(prdata)))
        tvr_tb_pkg::tb_error($sformatf("APB: unknown response from 0x%03h", addr));
      last_end = tvr_tb_pkg::cycle;
      transfers++;
    end else begin
      err = 1;
    end
    if (trace)
      $display(
          "[%0d] APB %s 0x%03h data 0x%08h strb %h err %0d%s",
          tvr_tb_pkg::cycle,
          is_write ? "wr" : "rd",
          addr,
          is_write ? data : rdata,
          strb,
          err,
          aborted ? " aborted" : ""
      );

    // IDLE
    busy = 0;
    repeat (gap) @(posedge clk);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    transfer(1, addr, data, 4'hF, unused, err);
  endtask

  task automatic write_strb(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output bit err);
    logic [31:0] unused;
    transfer(1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    transfer(0, addr, '0, 4'h0, data, err);
  endtask

endmodule
