module tvr_sensor_model
  import tvr_pkg::*;
(
    input  logic                                  clk,
    output ph_mask_t                              temp_valid,
    output logic     [NUM_PHASES-1:0][TEMP_W-1:0] temp_code,
    output ph_mask_t                              ocp_flag
);

  int countdown[NUM_PHASES];
  bit ocp_level[NUM_PHASES];

  initial begin
    temp_valid = '0;
    temp_code  = '0;
    ocp_flag   = '0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      countdown[k] = 100 + 37 * k;
      ocp_level[k] = 0;
    end
  end

  // TEMPERATURE
  always @(posedge clk) begin
    for (int k = 0; k < NUM_PHASES; k++) begin
      temp_valid[k] <= 0;
      if (--countdown[k] <= 0) begin
        countdown[k] = tvr_tb_pkg::temp_interval;
        temp_valid[k] <= 1;
        temp_code[k]  <= TEMP_W'(tvr_tb_pkg::temp_code[k]);
      end
    end
  end

  // OCP COMPARATORS
  // The flag follows the inductor current and changes at a random point inside the cycle (one of eight),
  // as an asynchronous comparator would.
  always @(posedge clk) begin
    for (int k = 0; k < NUM_PHASES; k++) begin
      bit level;
      level = tvr_tb_pkg::il[k] > tvr_tb_pkg::ocp_thr[k];
      if (level != ocp_level[k]) begin
        ocp_level[k] = level;
        fork
          automatic int phase = k;
          automatic bit value = level;
          automatic int slot = int'($urandom_range(7));
          begin
            // eight positions spread over the cycle, none on a clock edge
            case (slot)
              0: #(137ps);
              1: #(431ps);
              2: #(709ps);
              3: #(1013ps);
              4: #(1301ps);
              5: #(1597ps);
              6: #(1889ps);
              default: #(2203ps);
            endcase
            ocp_flag[phase] = value;
          end
        join_none
      end
    end
  end

endmodule
