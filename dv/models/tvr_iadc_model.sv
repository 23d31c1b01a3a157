module tvr_iadc_model
  import tvr_pkg::*;
(
    input  logic                                  clk,
    input  ph_mask_t                              strobe,
    output ph_mask_t                              valid,
    output logic     [NUM_PHASES-1:0][IADC_W-1:0] data
);

  typedef struct {
    longint unsigned due;
    iadc_t value;
  } sample_t;

  sample_t pending[NUM_PHASES][$];
  int code_force[NUM_PHASES];  // raw code per phase, -1 converts the inductor current

  initial begin
    valid = '0;
    data  = '0;
    foreach (code_force[k]) code_force[k] = -1;
  end

  function automatic iadc_t convert(int k, real amps);
    real code;
    code = real'(tvr_tb_pkg::IADC_ZERO) + tvr_tb_pkg::iadc_offset[k] +
        amps * (1.0 + tvr_tb_pkg::iadc_gain_err[k]) / tvr_tb_pkg::IADC_LSB;
    if (code < 0.0) code = 0.0;
    if (code > 1023.0) code = 1023.0;
    return iadc_t'(int'(code));
  endfunction

  always @(posedge clk) begin
    sample_t sample;
    for (int k = 0; k < NUM_PHASES; k++) begin
      valid[k] <= 0;
      if (pending[k].size() > 0 && pending[k][0].due <= tvr_tb_pkg::tick) begin
        sample = pending[k].pop_front();
        valid[k] <= 1;
        data[k]  <= sample.value;
      end
      if (strobe[k] === 1'b1) begin
        if (code_force[k] >= 0) sample.value = iadc_t'(code_force[k]);
        else sample.value = convert(k, tvr_tb_pkg::il[k]);
        sample.due = tvr_tb_pkg::tick + longint'(tvr_tb_pkg::iadc_latency) - 2;
        if (tvr_tb_pkg::iadc_latency <= 2) begin
          valid[k] <= 1;
          data[k]  <= sample.value;
        end else begin
          pending[k].push_back(sample);
        end
        tvr_tb_pkg::iadc_strobes[k]++;
      end
    end
  end

endmodule
