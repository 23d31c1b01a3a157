// verilog_syntax: parse-as-module-body
// REFERENCE MODEL AND CHECKERS
tvr_ref_mon u_ref_mon (
    .clk       (clk),
    .rst_n     (rst_n),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .paddr     (paddr),
    .pwdata    (pwdata),
    .pready    (pready),
    .pslverr   (pslverr),
    .dvfs_valid(dvfs_valid),
    .dvfs_code (dvfs_code),
    .dvfs_ack  (dvfs_ack),
    .eadc_valid(eadc_valid),
    .eadc_data (eadc_data),
    .rail_run  (dut.rail_state == RAIL_RUN),
    .fault     (fault)
);

tvr_edge_checker u_edge_checker (
    .clk  (clk),
    .rst_n(rst_n)
);
