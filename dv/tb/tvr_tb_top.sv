module tvr_tb_top;
  import tvr_pkg::*;
  import tvr_reg_pkg::*;
  import tvr_tb_pkg::*;

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;
  logic dvfs_valid;
  vid_t dvfs_code;
  logic dvfs_ack;
  vid_t ref_code;
  logic eadc_strobe;
  logic eadc_valid;
  err_t eadc_data;
  ph_mask_t iadc_strobe;
  ph_mask_t iadc_valid;
  logic [NUM_PHASES-1:0][IADC_W-1:0] iadc_data;
  ph_mask_t temp_valid;
  logic [NUM_PHASES-1:0][TEMP_W-1:0] temp_code;
  ph_mask_t ocp_flag;
  ph_mask_t hs_en;
  ph_mask_t ls_en;
  logic [NUM_PHASES-1:0][TAP_W-1:0] hs_tap;
  logic [NUM_PHASES-1:0][TAP_W-1:0] ls_tap;
  ph_mask_t dl_meas_req;
  ph_mask_t dl_meas_valid;
  logic [NUM_PHASES-1:0][SCALE_W-1:0] dl_meas_count;
  logic fault;
  logic pgood;

  longint unsigned max_cycles;
  string test_name;

  // CLOCK AND EDGE COUNT
  // The edge bookkeeping runs just before each rising edge, so every process woken by that edge
  // sees the index of the edge it is sampling.
  initial begin
    clk   = 0;
    rst_n = 0;
    forever begin
      #(CLK_PERIOD_PS / 2 * 1ps);
      tick++;
      if (rst_n !== 1'b1) begin
        started = 0;
        cycle++;
      end else if (!started) begin
        started = 1;
        cycle   = 0;
      end else begin
        cycle++;
      end
      clk = 1;
      #((CLK_PERIOD_PS - CLK_PERIOD_PS / 2) * 1ps);
      clk = 0;
    end
  end

  // DESIGN
  tvr_top dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_pprot(pprot),
      .o_pready(pready),
      .o_prdata(prdata),
      .o_pslverr(pslverr),
      .o_irq(irq),
      .i_dvfs_valid(dvfs_valid),
      .i_dvfs_code(dvfs_code),
      .o_dvfs_ack(dvfs_ack),
      .o_ref_code(ref_code),
      .o_eadc_strobe(eadc_strobe),
      .i_eadc_valid(eadc_valid),
      .i_eadc_data(eadc_data),
      .o_iadc_strobe(iadc_strobe),
      .i_iadc_valid(iadc_valid),
      .i_iadc_data(iadc_data),
      .i_temp_valid(temp_valid),
      .i_temp_code(temp_code),
      .i_ocp_flag(ocp_flag),
      .o_hs_en(hs_en),
      .o_ls_en(ls_en),
      .o_hs_tap(hs_tap),
      .o_ls_tap(ls_tap),
      .o_dl_meas_req(dl_meas_req),
      .i_dl_meas_valid(dl_meas_valid),
      .i_dl_meas_count(dl_meas_count),
      .o_fault(fault),
      .o_pgood(pgood)
  );

  // MODELS
  tvr_apb_master u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr)
  );

  tvr_dvfs_driver u_dvfs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dvfs_valid),
      .code (dvfs_code),
      .ack  (dvfs_ack)
  );

  for (genvar k = 0; k < NUM_PHASES; k++) begin : g_line
    tvr_dl_model #(
        .PHASE(k)
    ) u_dl (
        .clk(clk),
        .rst_n(rst_n),
        .hs_en(hs_en[k]),
        .ls_en(ls_en[k]),
        .hs_tap(hs_tap[k]),
        .ls_tap(ls_tap[k]),
        .meas_req(dl_meas_req[k]),
        .meas_valid(dl_meas_valid[k]),
        .meas_count(dl_meas_count[k])
    );
  end

  tvr_plant u_plant (.clk(clk));

  tvr_eadc_model u_eadc (
      .clk(clk),
      .strobe(eadc_strobe),
      .ref_code(ref_code),
      .valid(eadc_valid),
      .data(eadc_data)
  );

  tvr_iadc_model u_iadc (
      .clk(clk),
      .strobe(iadc_strobe),
      .valid(iadc_valid),
      .data(iadc_data)
  );

  tvr_sensor_model u_sensor (
      .clk(clk),
      .temp_valid(temp_valid),
      .temp_code(temp_code),
      .ocp_flag(ocp_flag)
  );

  // PORT CHECKS
  // Values sampled at an edge are the outputs of the previous edge, so the reset rules apply
  // when reset was sampled low at that previous edge.
  logic rst_n_q = 0;
  int unsigned port_errors;

  always @(posedge clk) begin
    if (tick > 1 && rst_n_q !== 1'b1) begin
      if (hs_en !== '0 || ls_en !== '0)
        tb_error($sformatf("gate enable high in reset (hs %h ls %h)", hs_en, ls_en));
      if (pready !== 1'b0) tb_error("PREADY not low in reset");
      if (dvfs_ack !== 1'b0) tb_error("DVFS acknowledge not low in reset");
      if (eadc_strobe !== 1'b0 || iadc_strobe !== '0 || dl_meas_req !== '0)
        tb_error("strobe or request high in reset");
      if (irq !== 1'b0 || fault !== 1'b0 || pgood !== 1'b0) tb_error("status output high in reset");
      if (ref_code !== '0) tb_error("reference code not 0 in reset");
    end else if (started) begin
      if ((hs_en & ls_en) != '0) tb_error($sformatf("both enables high (mask %h)", hs_en & ls_en));
      if ($isunknown({pready, irq, fault, pgood, dvfs_ack, eadc_strobe, iadc_strobe, dl_meas_req}))
        tb_error("unknown control output");
    end
    rst_n_q <= rst_n;
  end

  // MONITOR
  // +MONITOR=<cycles> prints the plant and the loop at that interval.
  int   monitor_interval;
  err_t last_error;
  initial if (!$value$plusargs("MONITOR=%d", monitor_interval)) monitor_interval = 0;

  always @(posedge clk) begin
    if (eadc_valid) last_error = eadc_data;
    if (monitor_interval > 0 && tick % longint'(monitor_interval) == 0)
      $display(
          "[%0d] MON rst %0d vout %.2f mV itot %.2f A load %.2f A ref %0d err %0d il0 %.2f vsw0 %.3f hs %0d pulses0 %0d fault %0d pgood %0d",
          cycle,
          rst_n,
          vout * 1000.0,
          itot,
          load_now,
          ref_code,
          last_error,
          il[0],
          vsw_avg[0],
          hs_en,
          hs_pulses[0],
          fault,
          pgood
      );
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (max_cycles != 0 && tick > max_cycles) begin
      tb_error($sformatf("watchdog: test %s still running after %0d cycles", test_name, max_cycles
               ));
      tb_finish();
    end
  end

  // VERDICT
  function automatic void tb_finish();
    if (verdict_done) return;
    verdict_done = 1;
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s", first_error);
      tvr_tb_exit(1);
    end
  endfunction

  // TEST HELPERS
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_us(input real us);
    repeat (int'(us * 425.0)) @(posedge clk);
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
  endtask

  function automatic addr_t addr_of(input string name);
    addr_t addr;
    if (!reg_addr(name, addr)) tb_error($sformatf("no register named %s", name));
    return addr;
  endfunction

  task automatic wr(input string name, input logic [31:0] data);
    bit err;
    u_apb.write(addr_of(name), data, err);
    if (err) tb_error($sformatf("write of 0x%0h to %s refused", data, name));
  endtask

  task automatic rd(input string name, output logic [31:0] data);
    bit err;
    u_apb.read(addr_of(name), data, err);
    if (err) tb_error($sformatf("read of %s refused", name));
  endtask

  task automatic expect_reg(input string name, input logic [31:0] value, input logic [31:0] mask);
    logic [31:0] data;
    rd(name, data);
    if ((data & mask) !== (value & mask))
      tb_error($sformatf("%s reads 0x%08h, expected 0x%08h (mask 0x%08h)", name, data, value, mask
               ));
  endtask

  task automatic rail_state(output int state);
    logic [31:0] data;
    rd("STATUS", data);
    state = int'(data[2:0]);
  endtask

  // Polls STATUS every 64 cycles.
  task automatic wait_rail(input rail_state_e state, input int max_wait, output bit reached);
    int now;
    reached = 0;
    for (int waited = 0; waited < max_wait; waited += 64) begin
      rail_state(now);
      if (now == int'(state)) begin
        reached = 1;
        return;
      end
      wait_cycles(60);
    end
  endtask

  // Reads register writes from a case file: "wr NAME VALUE" per line, '#' starts a comment.
  task automatic run_case(input string file);
    int fd;
    string line;
    string verb;
    string name;
    string value_text;
    logic [31:0] value;
    int fields;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open case file %s", file));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      for (int i = 0; i < line.len(); i++)
      if (line[i] == "#") begin
        line = (i == 0) ? "" : line.substr(0, i - 1);
        break;
      end
      verb   = "";
      fields = $sscanf(line, "%s %s %s", verb, name, value_text);
      if (fields <= 0 || verb == "") continue;
      if (verb != "wr" || fields != 3) begin
        tb_error($sformatf("%s: cannot parse '%s'", file, line));
        continue;
      end
      if (value_text.len() > 2 && value_text.substr(0, 1) == "0x")
        value = value_text.substr(2, value_text.len() - 1).atohex();
      else if (value_text.len() > 1 && value_text.substr(0, 0) == "-")
        value = -value_text.substr(1, value_text.len() - 1).atoi();
      else value = value_text.atoi();
      wr(name, value);
    end
    $fclose(fd);
  endtask

  // Path of a file in the repository, for runs from another directory.
  function automatic string repo_path(input string path);
    string root;
    if ($value$plusargs("REPO=%s", root)) return {root, "/", path};
    return path;
  endfunction

  // TESTS
  `include "tests_main.svh"
  `include "tests_ref.svh"
  `include "tests_prot.svh"
  `include "tests_sys.svh"
  `include "tests_rand.svh"
  `include "tests_dither.svh"
  `include "tests_dither_pair.svh"
  `include "tests_gate.svh"
  `include "tests_resp.svh"
  `include "tests_resp_end.svh"
  `include "tests_uvp.svh"
  `include "tests_sag.svh"
  `include "tests_mode.svh"
  `include "tests_adc.svh"
  `include "tests_tune_ctl.svh"
  `include "tests_tune.svh"
  `include "ref_hook.svh"

  // DISPATCH
  // Each test family runs from its own process, and the main, prot and sys families from two,
  // because Verilator inlines every task a process calls, and one process holding many tests
  // compiles for many minutes.
  localparam int unsigned NUM_FAMILIES = 19;

  event tests_start;
  bit [NUM_FAMILIES-1:0] family_missed;

  task automatic family_done(input int unsigned family, input bit found);
    if (found) tb_finish();
    family_missed[family] = 1'b1;
  endtask

  initial begin : dispatch_main_access
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_MAIN_ACCESS
    run_main_access_test(test_name, found);
`endif
    family_done(0, found);
  end

  initial begin : dispatch_main_start
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_MAIN_START
    run_main_start_test(test_name, found);
`endif
    family_done(1, found);
  end

  initial begin : dispatch_ref
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_REF
    run_ref_test(test_name, found);
`endif
    family_done(2, found);
  end

  initial begin : dispatch_prot_fault
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_PROT_FAULT
    run_prot_fault_test(test_name, found);
`endif
    family_done(3, found);
  end

  initial begin : dispatch_prot_transient
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_PROT_TRANSIENT
    run_prot_transient_test(test_name, found);
`endif
    family_done(4, found);
  end

  initial begin : dispatch_sys_phase
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_SYS_PHASE
    run_sys_phase_test(test_name, found);
`endif
    family_done(5, found);
  end

  initial begin : dispatch_sys_other
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_SYS_OTHER
    run_sys_other_test(test_name, found);
`endif
    family_done(6, found);
  end

  initial begin : dispatch_rand
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_RAND
    run_rand_test(test_name, found);
`endif
    family_done(7, found);
  end

  initial begin : dispatch_dither
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_DITHER
    run_dither_test(test_name, found);
`endif
    family_done(8, found);
  end

  initial begin : dispatch_dither_pair
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_DITHER_PAIR
    run_dither_pair_test(test_name, found);
`endif
    family_done(18, found);
  end

  initial begin : dispatch_gate
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_GATE
    run_gate_test(test_name, found);
`endif
    family_done(9, found);
  end

  initial begin : dispatch_resp
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_RESP
    run_resp_test(test_name, found);
`endif
    family_done(10, found);
  end

  initial begin : dispatch_resp_end
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_RESP_END
    run_resp_end_test(test_name, found);
`endif
    family_done(17, found);
  end

  initial begin : dispatch_uvp
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_UVP
    run_uvp_test(test_name, found);
`endif
    family_done(11, found);
  end

  initial begin : dispatch_sag
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_SAG
    run_sag_test(test_name, found);
`endif
    family_done(12, found);
  end

  initial begin : dispatch_mode
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_MODE
    run_mode_test(test_name, found);
`endif
    family_done(13, found);
  end

  initial begin : dispatch_adc
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_ADC
    run_adc_test(test_name, found);
`endif
    family_done(14, found);
  end

  initial begin : dispatch_tune_ctl
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_TUNE_CTL
    run_tune_ctl_test(test_name, found);
`endif
    family_done(15, found);
  end

  initial begin : dispatch_tune
    bit found;
    @(tests_start);
`ifndef TVR_TB_SKIP_TUNE
    run_tune_test(test_name, found);
`endif
    family_done(16, found);
  end

  initial begin : dispatch
    int seed;
    tvr_tb_quiet();
    family_missed = '0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 4_000_000;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      tb_error("no test named, use +TEST=<name>");
      tb_finish();
    end
    apply_reset(10);
    ->tests_start;
    wait (&family_missed);
    tb_error($sformatf("unknown test %s", test_name));
    tb_finish();
  end

endmodule
