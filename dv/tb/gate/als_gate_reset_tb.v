`timescale 1ns / 1ps

module als_gate_reset_tb;

  localparam integer RESET_CYCLES = 8;
  localparam integer RUN_CYCLES = 400;
  localparam integer CONTROLS = 11;
  localparam integer CONTROL_BITS = 13;

  reg clk;
  reg rst_n;

  wire kd1_ready_o;
  wire kd2_ready_o;
  wire pready_o;
  wire [31:0] prdata_o;
  wire pslverr_o;
  wire t1_tvalid_o;
  wire [15:0] t1_tdata_o;
  wire [1:0] t1_tkeep_o;
  wire t1_tlast_o;
  wire t2_tvalid_o;
  wire [15:0] t2_tdata_o;
  wire [1:0] t2_tkeep_o;
  wire t2_tlast_o;
  wire te_valid_o;
  wire [9:0] te_data_o;

  // idle inputs, every register of the design starts at x
  als_top dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_valid_i(1'b0),
      .adc_r1_i   (14'd0),
      .adc_r2_i   (14'd0),
      .read_gate_i(1'b0),
      .kd1_valid_i(1'b0),
      .kd1_ready_o(kd1_ready_o),
      .kd1_data_i (2'd0),
      .kd1_first_i(1'b0),
      .kd2_valid_i(1'b0),
      .kd2_ready_o(kd2_ready_o),
      .kd2_data_i (2'd0),
      .kd2_first_i(1'b0),
      .paddr_i    (16'd0),
      .psel_i     (1'b0),
      .penable_i  (1'b0),
      .pwrite_i   (1'b0),
      .pwdata_i   (32'd0),
      .pstrb_i    (4'd0),
      .pprot_i    (3'd0),
      .pready_o   (pready_o),
      .prdata_o   (prdata_o),
      .pslverr_o  (pslverr_o),
      .t1_tvalid_o(t1_tvalid_o),
      .t1_tready_i(1'b1),
      .t1_tdata_o (t1_tdata_o),
      .t1_tkeep_o (t1_tkeep_o),
      .t1_tlast_o (t1_tlast_o),
      .t2_tvalid_o(t2_tvalid_o),
      .t2_tready_i(1'b1),
      .t2_tdata_o (t2_tdata_o),
      .t2_tkeep_o (t2_tkeep_o),
      .t2_tlast_o (t2_tlast_o),
      .te_valid_o (te_valid_o),
      .te_data_o  (te_data_o)
  );

  // tkeep qualifies the bytes of a beat and is checked with the controls
  wire [CONTROL_BITS-1:0] controls = {
    t1_tvalid_o,
    t1_tlast_o,
    t1_tkeep_o,
    t2_tvalid_o,
    t2_tlast_o,
    t2_tkeep_o,
    pready_o,
    pslverr_o,
    kd1_ready_o,
    kd2_ready_o,
    te_valid_o
  };

  integer cycle;
  integer unknown;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // sampled on the falling edge, from the second reset cycle to the end
  initial begin
    unknown = 0;
    rst_n   = 1'b0;
    for (cycle = 0; cycle < RESET_CYCLES + RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle == RESET_CYCLES) rst_n = 1'b1;
      if (cycle >= 1 && ^controls === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= 10)
          $display("ERROR cycle %0d%s: unknown control output {t1_tvalid, t1_tlast, t1_tkeep, t2_tvalid, t2_tlast, t2_tkeep, pready, pslverr, kd1_ready, kd2_ready, te_valid} = %b",
                   cycle, cycle < RESET_CYCLES ? " in reset" : "", controls);
      end
    end
    if (unknown == 0)
      $display("SUMMARY PASS netlist_reset outputs=%0d reset_cycles=%0d cycles=%0d", CONTROLS,
               RESET_CYCLES, RUN_CYCLES);
    else $display("SUMMARY FAIL netlist_reset unknown_samples=%0d", unknown);
    $finish;
  end

endmodule
