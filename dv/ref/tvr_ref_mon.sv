module tvr_ref_mon
  import tvr_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        pslverr,
    input logic        dvfs_valid,
    input vid_t        dvfs_code,
    input logic        dvfs_ack,
    input logic        eadc_valid,
    input err_t        eadc_data,
    input logic        rail_run,
    input logic        fault
);

  initial begin
    tvr_ref_pkg::model = new();
    tvr_ref_pkg::ref_cycle = -1;
  end

  // SAMPLE AND STEP
  always @(posedge clk) begin
    tvr_ref_pkg::ref_sample_t sample;
    if (!rst_n) begin
      if (tvr_ref_pkg::ref_cycle != -1) tvr_ref_pkg::model.reset();
      tvr_ref_pkg::ref_cycle = -1;
    end else begin
      sample.apb_write = psel && penable && pready && !pslverr && pwrite;
      sample.addr = paddr;
      sample.wdata = pwdata;
      sample.dvfs_accept = dvfs_valid && !dvfs_ack;
      sample.dvfs_code = dvfs_code;
      sample.eadc_valid = eadc_valid;
      sample.eadc_data = eadc_data;
      sample.rail_run = rail_run;
      sample.fault = fault;
      tvr_ref_pkg::model.step(sample);
      tvr_ref_pkg::ref_cycle = tvr_ref_pkg::model.n;
    end
  end

endmodule
