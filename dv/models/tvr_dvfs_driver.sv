module tvr_dvfs_driver
  import tvr_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic valid,
    output vid_t code,
    input  logic ack
);

  int max_wait = 64;
  int unsigned last_accept;  // edge at which the last request was accepted
  int unsigned accepted;
  bit aborted;

  initial begin
    valid = 0;
    code  = '0;
  end

  // Holds the request until the acknowledge, as the interface asks.
  task automatic request(input logic [11:0] value);
    int waits;
    aborted = 0;
    valid <= 1;
    code  <= value;
    waits = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        waits = 0;
      end else if (ack) begin
        break;
      end else begin
        last_accept = tvr_tb_pkg::cycle;
      end
      if (++waits > max_wait) begin
        tvr_tb_pkg::tb_error("DVFS: no acknowledge");
        aborted = 1;
        break;
      end
    end
    if (!aborted) accepted++;
    valid <= 0;
    code  <= vid_t'($urandom);
  endtask

  // Drops a pending request, for a reset that cuts it.
  task automatic cancel();
    valid <= 0;
  endtask

endmodule
