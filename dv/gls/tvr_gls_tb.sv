// Gate-level testbench of the synthesized controller for Icarus.
`timescale 1ns / 1ps

module tvr_gls_tb;

  parameter int NUM_PHASES = 4;

  localparam int IADC_W = 10;
  localparam int TEMP_W = 8;
  localparam int TAP_W = 6;
  localparam int SCALE_W = 12;
  localparam int VID_W = 12;
  localparam int ERR_W = 8;
  localparam int OUT_W = 128;

  localparam int RESET_CYCLES = 8;
  localparam int ADC_LATENCY = 4;  // cycles from strobe to sample
  localparam int LINE_LATENCY = 80;  // cycles from measurement request to answer
  localparam int LINE_COUNT = 2560;  // 40 taps per clock over 64 clocks
  localparam int RUN_TIMEOUT = 20000;
  localparam int RUN_PERIODS = 4;
  localparam int PERIOD_CYCLES = 425;  // reset PERIOD of 13600 fine steps

  // REGISTER MAP
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_BUILD = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] ADDR_ACTIVE_PH = 12'h018;
  localparam logic [11:0] ADDR_ACTIVE_PERIOD = 12'h01C;
  localparam logic [11:0] ADDR_VID_TARGET = 12'h020;
  localparam logic [11:0] ADDR_VID_SLEW = 12'h024;
  localparam logic [11:0] ADDR_BOOT_VID = 12'h028;
  localparam logic [11:0] ADDR_SS_SLEW = 12'h02C;
  localparam logic [11:0] ADDR_VID_MAX = 12'h030;
  localparam logic [11:0] ADDR_VID_STATUS = 12'h034;
  localparam logic [11:0] ADDR_LOADLINE = 12'h038;
  localparam logic [11:0] ADDR_PERIOD = 12'h040;
  localparam logic [11:0] ADDR_PHASE_CNT = 12'h044;
  localparam logic [11:0] ADDR_PWM_MODE = 12'h048;
  localparam logic [11:0] ADDR_DT_RISE = 12'h04C;
  localparam logic [11:0] ADDR_DT_FALL = 12'h050;
  localparam logic [11:0] ADDR_TON_MIN = 12'h054;
  localparam logic [11:0] ADDR_TOFF_MIN = 12'h058;
  localparam logic [11:0] ADDR_DE_THR = 12'h05C;
  localparam logic [11:0] ADDR_DUTY_OL = 12'h060;
  localparam logic [11:0] ADDR_DUTY_MIN = 12'h064;
  localparam logic [11:0] ADDR_DUTY_MAX = 12'h068;
  localparam logic [11:0] ADDR_BAL_KP = 12'h06C;
  localparam logic [11:0] ADDR_BAL_KI = 12'h070;
  localparam logic [11:0] ADDR_BAL_TRIM_MAX = 12'h074;
  localparam logic [11:0] ADDR_COEF_SEL = 12'h07C;
  localparam logic [11:0] ADDR_COEF_BASE = 12'h080;
  localparam logic [11:0] ADDR_COMP_STATUS = 12'h0C0;
  localparam logic [11:0] ADDR_SAMPLE_DROP_CNT = 12'h0C4;
  localparam logic [11:0] ADDR_PH_DWELL = 12'h0D0;
  localparam logic [11:0] ADDR_PH_ADD_THR = 12'h0D4;
  localparam logic [11:0] ADDR_PH_DROP_THR = 12'h0D8;
  localparam logic [11:0] ADDR_IADC_BLANK = 12'h100;
  localparam logic [11:0] ADDR_IFILT_SHIFT = 12'h104;
  localparam logic [11:0] ADDR_ITOTAL = 12'h10C;
  localparam logic [11:0] ADDR_IOFFSET_BASE = 12'h140;
  localparam logic [11:0] ADDR_IGAIN_BASE = 12'h180;
  localparam logic [11:0] ADDR_PROT_EN = 12'h200;
  localparam logic [11:0] ADDR_OVP_CFG = 12'h204;
  localparam logic [11:0] ADDR_UVP_CFG = 12'h208;
  localparam logic [11:0] ADDR_AOCP_THR = 12'h20C;
  localparam logic [11:0] ADDR_OTP_CFG = 12'h214;
  localparam logic [11:0] ADDR_HICCUP_CFG = 12'h21C;
  localparam logic [11:0] ADDR_FAULT_LOG = 12'h220;
  localparam logic [11:0] ADDR_FAULT_CLR = 12'h228;
  localparam logic [11:0] ADDR_TR_OVL_WIDTH = 12'h250;
  localparam logic [11:0] ADDR_TELEM_CFG = 12'h280;
  localparam logic [11:0] ADDR_ENERGY_LO = 12'h2A0;
  localparam logic [11:0] ADDR_CAL_INTERVAL = 12'h380;
  localparam logic [11:0] ADDR_DL_SCALE_BASE = 12'h3C0;

  localparam logic [31:0] CTRL_EN = 32'h01;
  localparam logic [31:0] CTRL_OPEN_LOOP = 32'h04;
  localparam logic [31:0] CTRL_CAL_EN = 32'h08;
  localparam int RAIL_SOFT_START = 3;

  // DUT PORTS
  logic                          clk = 1'b0;
  logic                          rst_n;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic [                  11:0] paddr;
  logic [                  31:0] pwdata;
  logic [                   3:0] pstrb;
  logic [                   2:0] pprot;
  wire                           pready;
  wire  [                  31:0] prdata;
  wire                           pslverr;
  wire                           irq;
  logic                          dvfs_valid;
  logic [             VID_W-1:0] dvfs_code;
  wire                           dvfs_ack;
  wire  [             VID_W-1:0] ref_code;
  wire                           eadc_strobe;
  logic                          eadc_valid;
  logic [             ERR_W-1:0] eadc_data;
  wire  [        NUM_PHASES-1:0] iadc_strobe;
  logic [        NUM_PHASES-1:0] iadc_valid;
  logic [ NUM_PHASES*IADC_W-1:0] iadc_data;
  logic [        NUM_PHASES-1:0] temp_valid;
  logic [ NUM_PHASES*TEMP_W-1:0] temp_code;
  logic [        NUM_PHASES-1:0] ocp_flag;
  wire  [        NUM_PHASES-1:0] hs_en;
  wire  [        NUM_PHASES-1:0] ls_en;
  wire  [  NUM_PHASES*TAP_W-1:0] hs_tap;
  wire  [  NUM_PHASES*TAP_W-1:0] ls_tap;
  wire  [        NUM_PHASES-1:0] dl_meas_req;
  logic [        NUM_PHASES-1:0] dl_meas_valid;
  logic [NUM_PHASES*SCALE_W-1:0] dl_meas_count;
  wire                           fault;
  wire                           pgood;

  tvr_top u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_pready       (pready),
      .o_prdata       (prdata),
      .o_pslverr      (pslverr),
      .o_irq          (irq),
      .i_dvfs_valid   (dvfs_valid),
      .i_dvfs_code    (dvfs_code),
      .o_dvfs_ack     (dvfs_ack),
      .o_ref_code     (ref_code),
      .o_eadc_strobe  (eadc_strobe),
      .i_eadc_valid   (eadc_valid),
      .i_eadc_data    (eadc_data),
      .o_iadc_strobe  (iadc_strobe),
      .i_iadc_valid   (iadc_valid),
      .i_iadc_data    (iadc_data),
      .i_temp_valid   (temp_valid),
      .i_temp_code    (temp_code),
      .i_ocp_flag     (ocp_flag),
      .o_hs_en        (hs_en),
      .o_ls_en        (ls_en),
      .o_hs_tap       (hs_tap),
      .o_ls_tap       (ls_tap),
      .o_dl_meas_req  (dl_meas_req),
      .i_dl_meas_valid(dl_meas_valid),
      .i_dl_meas_count(dl_meas_count),
      .o_fault        (fault),
      .o_pgood        (pgood)
  );

  // 425 MHz, a zero-delay netlist needs no exact period
  always #1.176 clk = !clk;

  int errors = 0;
  int cycle = 0;
  bit checking = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // OUTPUTS KNOWN
  task automatic check_known(input string name, input logic [OUT_W-1:0] value);
    if ((^value) === 1'bx) fail($sformatf("%s unknown (%h)", name, value));
  endtask

  task automatic check_outputs();
    check_known("o_pready", pready);
    check_known("o_prdata", prdata);
    check_known("o_pslverr", pslverr);
    check_known("o_irq", irq);
    check_known("o_dvfs_ack", dvfs_ack);
    check_known("o_ref_code", ref_code);
    check_known("o_eadc_strobe", eadc_strobe);
    check_known("o_iadc_strobe", iadc_strobe);
    check_known("o_hs_en", hs_en);
    check_known("o_ls_en", ls_en);
    check_known("o_hs_tap", hs_tap);
    check_known("o_ls_tap", ls_tap);
    check_known("o_dl_meas_req", dl_meas_req);
    check_known("o_fault", fault);
    check_known("o_pgood", pgood);
  endtask

  // Outputs change just after the rising edge, so they are sampled at the falling edge.
  always @(negedge clk) begin
    if (checking) begin
      check_outputs();
      if ((hs_en & ls_en) != '0) fail($sformatf("both gates on, hs %b ls %b", hs_en, ls_en));
    end
  end

  // CONVERTER AND DELAY-LINE MODELS
  // Data inputs are X whenever their valid is low.
  int eadc_wait = 0;
  int iadc_wait[NUM_PHASES];
  int line_wait[NUM_PHASES];

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      eadc_valid <= 1'b0;
      eadc_data  <= 'x;
      if (eadc_wait == 1) begin
        eadc_valid <= 1'b1;
        eadc_data  <= '0;
      end
      if (eadc_wait > 0) eadc_wait <= eadc_wait - 1;
      else if (eadc_strobe) eadc_wait <= ADC_LATENCY;

      for (int k = 0; k < NUM_PHASES; k++) begin
        iadc_valid[k] <= 1'b0;
        iadc_data[k*IADC_W+:IADC_W] <= 'x;
        if (iadc_wait[k] == 1) begin
          iadc_valid[k] <= 1'b1;
          iadc_data[k*IADC_W+:IADC_W] <= '0;
        end
        if (iadc_wait[k] > 0) iadc_wait[k] <= iadc_wait[k] - 1;
        else if (iadc_strobe[k]) iadc_wait[k] <= ADC_LATENCY;

        dl_meas_valid[k] <= 1'b0;
        dl_meas_count[k*SCALE_W+:SCALE_W] <= 'x;
        if (line_wait[k] == 1) begin
          dl_meas_valid[k] <= 1'b1;
          dl_meas_count[k*SCALE_W+:SCALE_W] <= SCALE_W'(LINE_COUNT);
        end
        if (line_wait[k] > 0) line_wait[k] <= line_wait[k] - 1;
        else if (dl_meas_req[k]) line_wait[k] <= LINE_LATENCY;
      end
    end
  end

  // APB
  // The setup phase starts at a falling edge, and the slave answers in the access phase
  // with zero wait states. Address and data are X outside a transfer.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? wdata : 'x;
    pstrb   <= write ? strb : 'x;
    pprot   <= 3'b000;
    @(negedge clk);
    penable <= 1'b1;
    #0.1;
    if (pready !== 1'b1) fail($sformatf("o_pready %b in the access phase", pready));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'bx;
    paddr   <= 'x;
    pwdata  <= 'x;
    pstrb   <= 'x;
    pprot   <= 'x;
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask);
    logic [31:0] data;
    logic err;
    apb(1'b0, addr, '0, '0, data, err);
    if (err !== 1'b0) fail($sformatf("read of %h: o_pslverr %b", addr, err));
    if ((data & mask) !== (expected & mask))
      fail($sformatf("read of %h: %h, expected %h under mask %h", addr, data, expected, mask));
  endtask

  task automatic write_expect(input logic [11:0] addr, input logic [31:0] value,
                              input logic error_expected);
    logic [31:0] data;
    logic err;
    apb(1'b1, addr, value, 4'hF, data, err);
    if (err !== error_expected)
      fail($sformatf(
           "write of %h to %h: o_pslverr %b, expected %b", value, addr, err, error_expected));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // REGISTER CHECKS
  // Reset values, read-back and refused writes, a subset of the top-level register test.
  task automatic register_checks();
    logic [31:0] data;
    logic err;

    read_expect(ADDR_STATUS, 0, 32'h1F);
    read_expect(ADDR_IRQ_STATUS, 0, 32'h1FF);
    // Calibration is enabled out of reset, so the scale is read before its first visit
    read_expect(ADDR_DL_SCALE_BASE, 2048, '1);
    read_expect(ADDR_ID, 32'h5456_5243, '1);
    read_expect(ADDR_BUILD, 32'h0100 | NUM_PHASES, '1);
    read_expect(ADDR_CTRL, CTRL_CAL_EN, '1);
    read_expect(ADDR_IRQ_ENABLE, 0, '1);
    read_expect(ADDR_ACTIVE_PH, NUM_PHASES, '1);
    read_expect(ADDR_ACTIVE_PERIOD, 13600, '1);
    read_expect(ADDR_VID_TARGET, 0, '1);
    read_expect(ADDR_VID_SLEW, 20, '1);
    read_expect(ADDR_BOOT_VID, 1600, '1);
    read_expect(ADDR_SS_SLEW, 4, '1);
    read_expect(ADDR_VID_MAX, 2800, '1);
    read_expect(ADDR_VID_STATUS, 0, '1);
    read_expect(ADDR_LOADLINE, 0, '1);
    read_expect(ADDR_PERIOD, 13600, '1);
    read_expect(ADDR_PHASE_CNT, NUM_PHASES, '1);
    read_expect(ADDR_PWM_MODE, 0, '1);
    read_expect(ADDR_DT_RISE, 136, '1);
    read_expect(ADDR_DT_FALL, 136, '1);
    read_expect(ADDR_TON_MIN, 272, '1);
    read_expect(ADDR_TOFF_MIN, 544, '1);
    read_expect(ADDR_DE_THR, 0, '1);
    read_expect(ADDR_DUTY_OL, 0, '1);
    read_expect(ADDR_DUTY_MIN, 0, '1);
    read_expect(ADDR_DUTY_MAX, 32'hE000, '1);
    read_expect(ADDR_BAL_KP, 16, '1);
    read_expect(ADDR_BAL_KI, 4, '1);
    read_expect(ADDR_BAL_TRIM_MAX, 1024, '1);
    read_expect(ADDR_COEF_SEL, 0, '1);
    for (int i = 0; i < 16; i++) begin
      if (i % 8 < 7) read_expect(ADDR_COEF_BASE + 12'(4 * i), 0, '1);
    end
    read_expect(ADDR_COMP_STATUS, 0, '1);
    read_expect(ADDR_SAMPLE_DROP_CNT, 0, '1);
    read_expect(ADDR_PH_DWELL, 4, '1);
    read_expect(ADDR_PH_ADD_THR, 2560, '1);
    read_expect(ADDR_PH_DROP_THR, 1920, '1);
    read_expect(ADDR_IADC_BLANK, 16, '1);
    read_expect(ADDR_IFILT_SHIFT, 3, '1);
    read_expect(ADDR_ITOTAL, 0, '1);
    for (int k = 0; k < 12; k++) begin
      read_expect(ADDR_IOFFSET_BASE + 12'(4 * k), 0, '1);
      read_expect(ADDR_IGAIN_BASE + 12'(4 * k), k < NUM_PHASES ? 4096 : 0, '1);
      if (k >= NUM_PHASES) read_expect(ADDR_DL_SCALE_BASE + 12'(4 * k), 0, '1);
    end
    read_expect(ADDR_PROT_EN, 32'h1F, '1);
    read_expect(ADDR_OVP_CFG, 32'h0264, '1);
    read_expect(ADDR_UVP_CFG, 32'h0264, '1);
    read_expect(ADDR_AOCP_THR, 32'h7FFFF, '1);
    read_expect(ADDR_OTP_CFG, 32'h02_14C8, '1);
    read_expect(ADDR_HICCUP_CFG, 32'h03_019F, '1);
    read_expect(ADDR_FAULT_LOG, 0, '1);
    read_expect(ADDR_TR_OVL_WIDTH, 96, '1);
    read_expect(ADDR_TELEM_CFG, 4, '1);
    read_expect(ADDR_ENERGY_LO, 0, '1);
    read_expect(ADDR_CAL_INTERVAL, 256, '1);

    // read-back, with the bits outside each field ignored
    write_expect(ADDR_IRQ_ENABLE, 32'hFFFF_FFFF, 1'b0);
    read_expect(ADDR_IRQ_ENABLE, 32'h1FF, '1);
    write_expect(ADDR_IRQ_ENABLE, 0, 1'b0);
    write_expect(ADDR_VID_SLEW, 32'hFFFF_FE00 | 300, 1'b0);
    read_expect(ADDR_VID_SLEW, 300, '1);
    write_expect(ADDR_PERIOD, 20000, 1'b0);
    read_expect(ADDR_PERIOD, 20000, '1);
    write_expect(ADDR_PERIOD, 13600, 1'b0);
    write_expect(ADDR_DUTY_OL, 32'hA5A5, 1'b0);
    read_expect(ADDR_DUTY_OL, 32'hA5A5, '1);
    write_expect(ADDR_COEF_BASE + 12'h20, 32'hFF12_3456, 1'b0);
    read_expect(ADDR_COEF_BASE + 12'h20, 32'h0012_3456, '1);
    write_expect(ADDR_IGAIN_BASE + 12'(4 * (NUM_PHASES - 1)), 32'h1234, 1'b0);
    read_expect(ADDR_IGAIN_BASE + 12'(4 * (NUM_PHASES - 1)), 32'h1234, '1);
    write_expect(ADDR_IGAIN_BASE + 12'(4 * (NUM_PHASES - 1)), 4096, 1'b0);

    // refused writes change nothing
    write_expect(ADDR_ID, 32'hFFFF_FFFF, 1'b1);
    read_expect(ADDR_ID, 32'h5456_5243, '1);
    write_expect(ADDR_VID_SLEW, 0, 1'b1);
    write_expect(ADDR_VID_SLEW, 425, 1'b1);
    read_expect(ADDR_VID_SLEW, 300, '1);
    write_expect(ADDR_COEF_BASE, 32'h12_3456, 1'b1);
    read_expect(ADDR_COEF_BASE, 0, '1);
    write_expect(ADDR_VID_SLEW | 12'h2, 50, 1'b1);
    apb(1'b1, ADDR_VID_SLEW, 77, 4'h7, data, err);
    if (err !== 1'b1) fail("write with PSTRB 7 accepted");
    read_expect(ADDR_VID_SLEW, 300, '1);
    apb(1'b0, 12'h3FC, '0, '0, data, err);
    if (err !== 1'b1) fail("read of unmapped 3FC accepted");
    apb(1'b0, ADDR_IGAIN_BASE + 12'(4 * 12), '0, '0, data, err);
    if (err !== 1'b1) fail("read of IGAIN index 12 accepted");

    // per-phase registers of phases the build lacks
    if (NUM_PHASES < 12) begin
      write_expect(ADDR_IGAIN_BASE + 12'(4 * NUM_PHASES), 32'h1234, 1'b0);
      read_expect(ADDR_IGAIN_BASE + 12'(4 * NUM_PHASES), 0, '1);
    end

    write_expect(ADDR_FAULT_CLR, 3, 1'b0);
    read_expect(ADDR_FAULT_CLR, 0, '1);
  endtask

  // OPEN-LOOP RUN
  // The rail is enabled in open loop at a quarter duty. Once calibration and the search
  // are over, every phase must switch in soft start.
  task automatic open_loop_run();
    logic [31:0] data;
    logic err;
    int hs_rises[NUM_PHASES];
    int ls_rises[NUM_PHASES];
    logic [NUM_PHASES-1:0] hs_last;
    logic [NUM_PHASES-1:0] ls_last;
    int waited;

    write_expect(ADDR_CAL_INTERVAL, 16, 1'b0);
    write_expect(ADDR_DUTY_OL, 32'h4000, 1'b0);
    write_expect(ADDR_CTRL, CTRL_EN | CTRL_OPEN_LOOP | CTRL_CAL_EN, 1'b0);

    waited = 0;
    data   = '0;
    while (data[2:0] < RAIL_SOFT_START && waited < RUN_TIMEOUT) begin
      wait_cycles(64);
      waited += 64;
      apb(1'b0, ADDR_STATUS, '0, '0, data, err);
    end
    $display("rail state %0d after %0d cycles", data[2:0], waited);
    if (data[2:0] < RAIL_SOFT_START) fail("rail did not reach soft start");

    for (int k = 0; k < NUM_PHASES; k++) begin
      hs_rises[k] = 0;
      ls_rises[k] = 0;
    end
    hs_last = hs_en;
    ls_last = ls_en;
    repeat (RUN_PERIODS * PERIOD_CYCLES) begin
      @(negedge clk);
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (hs_en[k] && !hs_last[k]) hs_rises[k]++;
        if (ls_en[k] && !ls_last[k]) ls_rises[k]++;
      end
      hs_last = hs_en;
      ls_last = ls_en;
    end
    for (int k = 0; k < NUM_PHASES; k++) begin
      $display("phase %0d: %0d high-side and %0d low-side turn-ons in %0d periods", k, hs_rises[k],
               ls_rises[k], RUN_PERIODS);
      if (hs_rises[k] < RUN_PERIODS - 1) fail($sformatf("phase %0d high side not switching", k));
    end
    if (fault !== 1'b0) fail("fault during the open-loop run");
  endtask

  // SEQUENCE
  initial begin
    rst_n         = 1'bx;
    psel          = 1'bx;
    penable       = 1'bx;
    pwrite        = 1'bx;
    paddr         = 'x;
    pwdata        = 'x;
    pstrb         = 'x;
    pprot         = 'x;
    dvfs_valid    = 1'bx;
    dvfs_code     = 'x;
    eadc_valid    = 1'bx;
    eadc_data     = 'x;
    iadc_valid    = 'x;
    iadc_data     = 'x;
    temp_valid    = 'x;
    temp_code     = 'x;
    ocp_flag      = 'x;
    dl_meas_valid = 'x;
    dl_meas_count = 'x;
    for (int k = 0; k < NUM_PHASES; k++) begin
      iadc_wait[k] = 0;
      line_wait[k] = 0;
    end

    // Reset with every flop and every other input unknown
    wait_cycles(2);
    rst_n <= 1'b0;
    wait_cycles(RESET_CYCLES);
    check_outputs();
    if ({pready, prdata, pslverr, irq, dvfs_ack, ref_code, eadc_strobe, iadc_strobe, hs_en, ls_en,
         hs_tap, ls_tap, dl_meas_req, fault, pgood} !== '0)
      fail("an output is not low in reset");
    if (errors == 0) $display("every output low in reset");

    // Reset ends at the next rising edge, and the outputs are checked from the cycle after
    psel          <= 1'b0;
    penable       <= 1'b0;
    dvfs_valid    <= 1'b0;
    eadc_valid    <= 1'b0;
    iadc_valid    <= '0;
    temp_valid    <= '0;
    ocp_flag      <= '0;
    dl_meas_valid <= '0;
    rst_n         <= 1'b1;
    @(negedge clk);
    checking = 1'b1;

    register_checks();
    $display("register checks done at cycle %0d", cycle);
    open_loop_run();

    if (errors == 0) $display("GLS PASS");
    else $display("GLS FAIL: %0d errors", errors);
    $finish;
  end

endmodule
