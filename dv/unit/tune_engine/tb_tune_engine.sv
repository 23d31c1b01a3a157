// Unit testbench for the tuned numerator engine.
module tb_tune_engine;
  import tvr_pkg::*;

  localparam int unsigned NUM_B = 4;
  localparam int unsigned SET_CYCLES_MAX = 64;

  // DUT SIGNALS
  logic             clk;
  logic             rst_n;
  logic             start;
  logic             stop;
  tune_k_t          k;
  tune_mix_t        mix;
  coef_bank_t       bank0;
  coef_bank_t       bank1;
  logic             busy;
  logic             wr;
  logic       [1:0] wr_idx;
  coef_b_t          wr_b;
  logic             done;

  tvr_tune_engine u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_start (start),
      .i_stop  (stop),
      .i_k     (k),
      .i_mix   (mix),
      .i_bank0 (bank0),
      .i_bank1 (bank1),
      .o_busy  (busy),
      .o_wr    (wr),
      .o_wr_idx(wr_idx),
      .o_wr_b  (wr_b),
      .o_done  (done)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // WRITE CAPTURE
  coef_b_t got    [NUM_B];
  int      got_cnt[NUM_B];

  always @(posedge clk) begin
    if (wr) begin
      got[wr_idx] <= wr_b;
      got_cnt[wr_idx] <= got_cnt[wr_idx] + 1;
    end
  end

  task automatic set_banks(input longint b0v[NUM_B], input longint b1v[NUM_B]);
    bank0 = '0;
    bank1 = '0;
    bank0.b0 = coef_b_t'(b0v[0]);
    bank0.b1 = coef_b_t'(b0v[1]);
    bank0.b2 = coef_b_t'(b0v[2]);
    bank0.b3 = coef_b_t'(b0v[3]);
    bank1.b0 = coef_b_t'(b1v[0]);
    bank1.b1 = coef_b_t'(b1v[1]);
    bank1.b2 = coef_b_t'(b1v[2]);
    bank1.b3 = coef_b_t'(b1v[3]);
    // denominators differ so that a mixed-up field shows
    bank0.a1 = 24'h123456;
    bank1.a3 = 24'h654321;
  endtask

  // Runs one set and returns the cycles from the start edge to o_done.
  task automatic run_set(output int cycles);
    for (int i = 0; i < NUM_B; i++) begin
      got_cnt[i] = 0;
    end
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start  = 1'b0;
    cycles = 1;
    while (!done && cycles < SET_CYCLES_MAX) begin
      @(negedge clk);
      cycles++;
    end
  endtask

  initial begin
    string  dir;
    int     fd;
    int     n;
    int     num_sets;
    int     errors;
    int     cycles;
    int     cycles_first;
    int     stops;
    longint kv;
    longint mv;
    longint stop_at;
    longint b0v          [NUM_B];
    longint b1v          [NUM_B];
    longint ev           [NUM_B];

    errors = 0;
    stops = 0;
    cycles_first = -1;
    start = 1'b0;
    stop = 1'b0;
    k = '0;
    mix = '0;
    bank0 = '0;
    bank1 = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (!$value$plusargs("vecdir=%s", dir)) begin
      $display("TEST FAILED: no +vecdir");
      $finish;
    end
    fd = $fopen({dir, "/sets.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s/sets.txt", dir);
      $finish;
    end
    n = $fscanf(fd, "%d\n", num_sets);

    for (int s = 0; s < num_sets; s++) begin
      n = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          kv,
          mv,
          stop_at,
          b0v[0],
          b0v[1],
          b0v[2],
          b0v[3],
          b1v[0],
          b1v[1],
          b1v[2],
          b1v[3],
          ev[0],
          ev[1],
          ev[2],
          ev[3]
      );
      if (n != 15) begin
        $display("TEST FAILED: short vector file at set %0d", s);
        $finish;
      end
      k   = tune_k_t'(kv);
      mix = tune_mix_t'(mv);
      set_banks(b0v, b1v);

      // A stopped set must leave no write behind, and the next start must give a full set.
      if (stop_at != 0) begin
        @(negedge clk);
        start = 1'b1;
        @(negedge clk);
        start = 1'b0;
        repeat (stop_at - 1) @(negedge clk);
        stop = 1'b1;
        @(negedge clk);
        stop = 1'b0;
        if (busy || wr || done) begin
          $display("set %0d: engine still active after a stop", s);
          errors++;
        end
        stops++;
      end

      run_set(cycles);
      if (!done) begin
        $display("set %0d: no done within %0d cycles", s, SET_CYCLES_MAX);
        errors++;
      end
      if (cycles_first < 0) begin
        cycles_first = cycles;
      end else if (cycles != cycles_first) begin
        $display("set %0d: %0d cycles, first set took %0d", s, cycles, cycles_first);
        errors++;
      end
      @(negedge clk);
      if (busy) begin
        $display("set %0d: busy after done", s);
        errors++;
      end
      for (int i = 0; i < NUM_B; i++) begin
        if (got_cnt[i] != 1) begin
          $display("set %0d: b%0d written %0d times", s, i, got_cnt[i]);
          errors++;
        end else if (got[i] !== coef_b_t'(ev[i])) begin
          $display("set %0d: K %0d mix %0d b%0d got %0d expected %0d", s, kv, mv, i,
                   $signed(got[i]), ev[i]);
          errors++;
        end
      end
      if (errors > 20) begin
        break;
      end
    end
    $fclose(fd);

    $display("sets %0d, stopped runs %0d, cycles from start edge to done %0d", num_sets, stops,
             cycles_first);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
