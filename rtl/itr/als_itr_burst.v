module als_itr_burst (
    input wire clk,
    input wire rst_n,

    input wire eq_xrd_i,
    input wire eq_xsor_i,

    input wire       csr_burst_en_i,
    input wire [9:0] csr_burst_thr_i,
    input wire [7:0] csr_burst_len_i,
    input wire [7:0] csr_burst_max_i,

    input wire        itr_trk_s10_i,
    input wire [10:0] frm_ted_i,

    output wire itr_burst_hold_s10_o,
    output reg  itr_burst_start_s11_o
);

  `include "als_defs.vh"

  localparam integer MAG_W = ALS_TED_W;
  localparam integer SUM_W = ALS_BURST_SUM_W;
  localparam integer LEN_W = ALS_BURST_LEN_W;
  localparam integer RUN_W = ALS_BURST_RUN_W;
  localparam integer DECAY = ALS_BURST_DECAY;

  wire read_start = eq_xrd_i && eq_xsor_i;
  wire trk = eq_xrd_i && itr_trk_s10_i;

  // magnitude of the tracking error, 1024 for the most negative code
  wire [MAG_W-1:0] mag = frm_ted_i[MAG_W-1] ? -frm_ted_i : frm_ted_i;

  // decaying sum of |et| over the tracking errors
  reg [SUM_W-1:0] sum_q;
  wire [SUM_W-1:0] sum_next = sum_q - (sum_q >> DECAY) + {{(SUM_W - MAG_W) {1'b0}}, mag};
  wire [SUM_W-1:0] thr_sum = {
    {(SUM_W - ALS_BURST_THR_W - DECAY) {1'b0}}, csr_burst_thr_i, {DECAY{1'b0}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= {SUM_W{1'b0}};
    end else if (read_start) begin
      sum_q <= {SUM_W{1'b0}};
    end else if (trk) begin
      sum_q <= sum_next;
    end
  end

  // Hold from a trigger to LEN cycles after the last one, cut 4 MAX cycles after its start. The run count
  // is nonzero exactly when the cycle before was held and not cut, so a trigger right after a hold's last
  // cycle extends that hold instead of starting one.
  reg [LEN_W-1:0] left_q;
  reg [RUN_W-1:0] run_q;
  reg barred_q;
  wire above = trk && sum_next > thr_sum;
  wire over = csr_burst_en_i && above;
  wire trigger = over && !barred_q;
  wire holding = left_q != {LEN_W{1'b0}};
  wire in_hold = trigger || holding;
  wire [RUN_W-1:0] run_next = run_q + 1'b1;
  wire run_end = run_next >= {csr_burst_max_i, 2'b00};
  wire start = trigger && run_q == {RUN_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q   <= {LEN_W{1'b0}};
      run_q    <= {RUN_W{1'b0}};
      barred_q <= 1'b0;
    end else if (read_start) begin
      left_q   <= {LEN_W{1'b0}};
      run_q    <= {RUN_W{1'b0}};
      barred_q <= 1'b0;
    end else if (eq_xrd_i) begin
      if (in_hold && run_end) begin
        left_q   <= {LEN_W{1'b0}};
        run_q    <= {RUN_W{1'b0}};
        barred_q <= 1'b1;
      end else begin
        if (trigger) begin
          left_q <= csr_burst_len_i;
        end else if (holding) begin
          left_q <= left_q - 1'b1;
        end
        run_q <= in_hold ? run_next : {RUN_W{1'b0}};
        if (trk && !above) begin
          barred_q <= 1'b0;
        end
      end
    end
  end

  assign itr_burst_hold_s10_o = trk && in_hold;

  // one pulse per hold for the hold counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_burst_start_s11_o <= 1'b0;
    end else begin
      itr_burst_start_s11_o <= start;
    end
  end

endmodule
