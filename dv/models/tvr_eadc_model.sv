module tvr_eadc_model
  import tvr_pkg::*;
(
    input  logic clk,
    input  logic strobe,
    input  vid_t ref_code,
    output logic valid,
    output err_t data
);

  localparam int HISTORY = 32;

  typedef struct {
    longint unsigned due;
    err_t value;
  } sample_t;

  sample_t pending[$];
  vid_t ref_history[HISTORY];
  int unsigned head;

  initial begin
    valid = 0;
    data  = '0;
  end

  function automatic err_t convert(real ref_volts, real out_volts);
    real error_mv;
    int  code;
    error_mv = (ref_volts - out_volts) * 1000.0;
    if (tvr_tb_pkg::eadc_noise_mv > 0.0)
      error_mv += tvr_tb_pkg::eadc_noise_mv * (real'($urandom_range(2000)) / 1000.0 - 1.0);
    if (error_mv > 127.0) error_mv = 127.0;
    if (error_mv < -128.0) error_mv = -128.0;
    code = int'(error_mv);
    return err_t'(code);
  endfunction

  // The strobe seen at edge n rose at edge n-1, and the plant has integrated up to that edge.
  // The DAC output lags o_ref_code by dac_delay cycles. Capture is at the strobe edge plus
  // eadc_latency.
  always @(posedge clk) begin
    sample_t sample;
    vid_t settled;
    head = (head + 1) % HISTORY;
    ref_history[head] = ref_code;
    valid <= 0;
    if (pending.size() > 0 && pending[0].due <= tvr_tb_pkg::tick) begin
      sample = pending.pop_front();
      valid <= 1;
      data  <= sample.value;
      tvr_tb_pkg::eadc_samples++;
    end
    if (strobe === 1'b1) begin
      settled = ref_history[(head+HISTORY-tvr_tb_pkg::dac_delay)%HISTORY];
      sample.value = convert(real'(settled) * 0.5e-3, tvr_tb_pkg::vout);
      sample.due = tvr_tb_pkg::tick + longint'(tvr_tb_pkg::eadc_latency) - 2;
      if (tvr_tb_pkg::eadc_latency <= 2) begin
        valid <= 1;
        data  <= sample.value;
        tvr_tb_pkg::eadc_samples++;
      end else begin
        pending.push_back(sample);
      end
      tvr_tb_pkg::eadc_strobes++;
    end
  end

endmodule
