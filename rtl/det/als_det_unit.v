module als_det_unit #(
    parameter integer FWD_EN = 1,
    parameter integer BWD_EN = 1,
    parameter integer JOB_W  = 2
) (
    input wire clk,
    input wire rst_n,

    input  wire             start_i,
    input  wire [      7:0] start_word_i,
    input  wire             start_bwd_i,
    input  wire             start_long_i,
    input  wire [JOB_W-1:0] start_job_i,
    output wire             busy_o,
    output wire [      5:0] index_o,
    output wire             done_o,

    output wire        rd_en_o,
    output wire [ 7:0] rd_addr_o,
    input  wire [93:0] rd_data_i,

    input wire [ 3:0] csr_bm_shift_i,
    input wire [63:0] csr_tgt0_i,
    input wire [63:0] csr_tgt1_i,

    input wire [191:0] init_i,

    output wire             acs_vld_o,
    output wire             acs_last_o,
    output wire [      5:0] acs_index_o,
    output wire [JOB_W-1:0] acs_job_o,
    output wire [    191:0] metric_o,
    output wire [    191:0] metric_next_o,
    output wire [    575:0] tab_o,
    output wire [      1:0] tab_type_o
);

  `include "als_defs.vh"

  localparam integer TAG_W = JOB_W + 7;
  localparam [7:0] WORD_LAST = 8'd175;

  function automatic [7:0] word_step;
    input [7:0] word;
    input bwd;
    begin
      if (bwd) begin
        word_step = (word == 8'd0) ? WORD_LAST : word - 8'd1;
      end else begin
        word_step = (word == WORD_LAST) ? 8'd0 : word + 8'd1;
      end
    end
  endfunction

  // read sequencer, one word every second cycle
  reg active_q;
  reg [5:0] index_q;
  reg [7:0] word_q;
  reg bwd_q;
  reg long_q;
  reg [JOB_W-1:0] job_q;
  reg [5:0] start_dly_q;

  wire [5:0] index = start_i ? 6'd0 : index_q;
  wire bwd = start_i ? start_bwd_i : bwd_q;
  wire long_job = start_i ? start_long_i : long_q;
  wire [JOB_W-1:0] job = start_i ? start_job_i : job_q;
  wire issue = start_i || active_q;
  wire last = long_job ? (index == 6'd63) : (index == 6'd31);

  assign rd_en_o   = issue && !index[0];
  assign rd_addr_o = start_i ? start_word_i : word_q;
  assign busy_o    = active_q;
  assign index_o   = index_q;
  assign done_o    = issue && last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      index_q <= 6'd0;
      word_q <= 8'd0;
      bwd_q <= 1'b0;
      long_q <= 1'b0;
      job_q <= {JOB_W{1'b0}};
      start_dly_q <= 6'd0;
    end else begin
      start_dly_q <= {start_dly_q[4:0], start_i};
      if (start_i) begin
        bwd_q  <= start_bwd_i;
        long_q <= start_long_i;
        job_q  <= start_job_i;
      end
      if (issue) begin
        active_q <= !last;
        index_q  <= index + 6'd1;
        if (!index[0]) begin
          word_q <= word_step(rd_addr_o, bwd);
        end
      end
    end
  end

  // record of each step, the second of a word held because the other engine reads next
  reg data_vld_q;
  reg data_even_q;
  reg data_bwd_q;
  reg [TAG_W-1:0] data_tag_q;
  reg [ALS_SR_BUF_W-1:0] held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_vld_q  <= 1'b0;
      data_even_q <= 1'b0;
      data_bwd_q  <= 1'b0;
      data_tag_q  <= {TAG_W{1'b0}};
    end else begin
      data_vld_q  <= issue;
      data_even_q <= !index[0];
      data_bwd_q  <= bwd;
      data_tag_q  <= {job, last, index};
    end
  end

  wire [ALS_SR_BUF_W-1:0] word_lo = rd_data_i[0+:ALS_SR_BUF_W];
  wire [ALS_SR_BUF_W-1:0] word_hi = rd_data_i[ALS_SR_BUF_W+:ALS_SR_BUF_W];
  wire [ALS_SR_BUF_W-1:0] record = !data_even_q ? held_q : (data_bwd_q ? word_hi : word_lo);

  always @(posedge clk) begin
    if (data_vld_q && data_even_q) begin
      held_q <= data_bwd_q ? word_lo : word_hi;
    end
  end

  // branch metrics
  wire bm_vld;
  wire [1:0] bm_type;
  wire bm_bwd;
  wire [TAG_W-1:0] bm_tag;
  wire [575:0] bm_cand;
  wire [959:0] bm_diff;

  als_det_bm #(
      .TAG_W(TAG_W)
  ) u_bm (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_vld_i     (data_vld_q),
      .rec_i         (record),
      .bwd_i         (data_bwd_q),
      .tag_i         (data_tag_q),
      .csr_bm_shift_i(csr_bm_shift_i),
      .csr_tgt0_i    (csr_tgt0_i),
      .csr_tgt1_i    (csr_tgt1_i),
      .tab_o         (tab_o),
      .tab_type_o    (tab_type_o),
      .bm_vld_o      (bm_vld),
      .bm_type_o     (bm_type),
      .bm_bwd_o      (bm_bwd),
      .bm_tag_o      (bm_tag),
      .bm_cand_o     (bm_cand),
      .bm_diff_o     (bm_diff)
  );

  // recursion
  als_det_acs #(
      .FWD_EN(FWD_EN),
      .BWD_EN(BWD_EN)
  ) u_acs (
      .clk          (clk),
      .load_i       (start_dly_q[5]),
      .init_i       (init_i),
      .step_vld_i   (bm_vld),
      .step_type_i  (bm_type),
      .step_bwd_i   (bm_bwd),
      .cand_i       (bm_cand),
      .diff_i       (bm_diff),
      .metric_o     (metric_o),
      .metric_next_o(metric_next_o)
  );

  assign acs_vld_o   = bm_vld;
  assign acs_index_o = bm_tag[5:0];
  assign acs_last_o  = bm_tag[6];
  assign acs_job_o   = bm_tag[7+:JOB_W];

endmodule
