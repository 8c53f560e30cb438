module als_eq_intake (
    input wire clk,
    input wire rst_n,

    input wire        adc_valid_i,
    input wire [13:0] adc_r1_i,
    input wire [13:0] adc_r2_i,
    input wire        read_gate_i,
    input wire        csr_bank_i,

    output reg [13:0] eq_x1_o,
    output reg [13:0] eq_x2_o,
    output reg        eq_xrd_o,
    output reg        eq_xsor_o,
    output reg        eq_xbank_o,
    output reg [ 1:0] eq_sat1_o,
    output reg [ 1:0] eq_sat2_o,
    output reg        eq_gap_o
);

  `include "als_defs.vh"

  localparam [ALS_ADC_W-1:0] ADC_MIN = {1'b1, {(ALS_ADC_W - 1) {1'b0}}};
  localparam [ALS_ADC_W-1:0] ADC_MAX = {1'b0, {(ALS_ADC_W - 1) {1'b1}}};

  // port register
  reg        valid_s1;
  reg        gate_s1;
  reg        bank_s1;
  reg [13:0] r1_s1;
  reg [13:0] r2_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      gate_s1  <= 1'b0;
      bank_s1  <= 1'b0;
    end else begin
      valid_s1 <= adc_valid_i;
      gate_s1  <= read_gate_i;
      bank_s1  <= csr_bank_i;
    end
  end

  always @(posedge clk) begin
    r1_s1 <= adc_r1_i;
    r2_s1 <= adc_r2_i;
  end

  // zeroing and saturation count
  wire take_s1 = valid_s1 && gate_s1;

  wire [1:0] sat1_s1 = {1'b0, (r1_s1[6:0] == ADC_MIN) || (r1_s1[6:0] == ADC_MAX)} +
      {1'b0, (r1_s1[13:7] == ADC_MIN) || (r1_s1[13:7] == ADC_MAX)};
  wire [1:0] sat2_s1 = {1'b0, (r2_s1[6:0] == ADC_MIN) || (r2_s1[6:0] == ADC_MAX)} +
      {1'b0, (r2_s1[13:7] == ADC_MIN) || (r2_s1[13:7] == ADC_MAX)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_x1_o    <= 14'd0;
      eq_x2_o    <= 14'd0;
      eq_xrd_o   <= 1'b0;
      eq_xsor_o  <= 1'b0;
      eq_xbank_o <= 1'b0;
      eq_sat1_o  <= 2'd0;
      eq_sat2_o  <= 2'd0;
      eq_gap_o   <= 1'b0;
    end else begin
      eq_x1_o    <= take_s1 ? r1_s1 : 14'd0;
      eq_x2_o    <= take_s1 ? r2_s1 : 14'd0;
      eq_xrd_o   <= gate_s1;
      eq_xsor_o  <= gate_s1 && !eq_xrd_o;
      eq_xbank_o <= bank_s1;
      eq_sat1_o  <= take_s1 ? sat1_s1 : 2'd0;
      eq_sat2_o  <= take_s1 ? sat2_s1 : 2'd0;
      eq_gap_o   <= gate_s1 && !valid_s1;
    end
  end

endmodule
