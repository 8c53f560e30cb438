module als_det_engine #(
    parameter integer ENGINE = 0
) (
    input wire clk,
    input wire rst_n,
    input wire phase_i,

    input wire       desc_push_i,
    input wire [9:0] desc_s0_i,
    input wire [7:0] desc_word_i,
    input wire       desc_first_i,
    input wire       desc_last_i,
    input wire       desc_mark_last_i,
    input wire [3:0] desc_warm_fwd_i,
    input wire       desc_warm_bwd_wr_i,
    input wire [3:0] desc_warm_bwd_i,
    input wire [9:0] arrived_i,

    input  wire bu_turn_i,
    input  wire bu_gap_ok_i,
    output wire bu_start_o,
    output wire bu_last_o,

    output wire        acq_rd_en_o,
    output wire [ 7:0] acq_rd_addr_o,
    input  wire [93:0] acq_rd_data_i,
    output wire        fu_rd_en_o,
    output wire [ 7:0] fu_rd_addr_o,
    input  wire [93:0] fu_rd_data_i,
    output wire        bu_rd_en_o,
    output wire [ 7:0] bu_rd_addr_o,
    input  wire [93:0] bu_rd_data_i,

    input wire [ 3:0] csr_bm_shift_i,
    input wire [63:0] csr_tgt0_i,
    input wire [63:0] csr_tgt1_i,
    input wire [ 5:0] warm_pen_i,
    input wire [ 7:0] warm_pen3_i,

    output wire        out_vld_o,
    output wire [27:0] out_llr1_o,
    output wire [27:0] out_llr2_o
);

  `include "als_defs.vh"

  localparam integer SLOTS = 8;
  localparam integer PTR_W = 4;
  localparam integer CNT_W = 10;
  localparam integer MW = ALS_STATES * ALS_PM_W;
  localparam [1:0] ACQ_IDLE = 2'd0;
  localparam [1:0] ACQ_FWD = 2'd1;
  localparam [1:0] ACQ_WAIT = 2'd2;
  localparam [1:0] ACQ_BWD = 2'd3;

  function automatic [2:0] ones;
    input [3:0] bits;
    begin
      ones = {2'b00, bits[0]} + {2'b00, bits[1]} + {2'b00, bits[2]} + {2'b00, bits[3]};
    end
  endfunction

  function automatic [7:0] word_add;
    input [7:0] word;
    input [7:0] offset;
    reg [8:0] total;
    begin
      total = {1'b0, word} + {1'b0, offset};
      word_add = (total >= 9'd176) ? total[7:0] - 8'd176 : total[7:0];
    end
  endfunction

  // window descriptors, with the early-decision states that start the warm-ups
  reg [SLOTS*CNT_W-1:0] desc_s0_q;
  reg [SLOTS*8-1:0] desc_word_q;
  reg [SLOTS-1:0] desc_first_q;
  reg [SLOTS-1:0] desc_last_q;
  reg [SLOTS*4-1:0] desc_warm_fwd_q;
  reg [SLOTS*4-1:0] desc_warm_bwd_q;
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] acq_ptr_q;
  reg [PTR_W-1:0] fu_ptr_q;
  reg [PTR_W-1:0] bu_ptr_q;
  reg [PTR_W-1:0] out_ptr_q;
  reg [1:0] acq_state_q;

  wire [2:0] wr_prev = wr_ptr_q[2:0] - 3'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_s0_q <= {SLOTS * CNT_W{1'b0}};
      desc_word_q <= {SLOTS * 8{1'b0}};
      desc_first_q <= {SLOTS{1'b0}};
      desc_last_q <= {SLOTS{1'b0}};
      desc_warm_fwd_q <= {SLOTS * 4{1'b0}};
      desc_warm_bwd_q <= {SLOTS * 4{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
    end else begin
      if (desc_mark_last_i) begin
        desc_last_q[wr_prev] <= 1'b1;
      end
      if (desc_warm_bwd_wr_i) begin
        desc_warm_bwd_q[wr_prev*4+:4] <= desc_warm_bwd_i;
      end
      if (desc_push_i) begin
        desc_s0_q[wr_ptr_q[2:0]*CNT_W+:CNT_W] <= desc_s0_i;
        desc_word_q[wr_ptr_q[2:0]*8+:8] <= desc_word_i;
        desc_first_q[wr_ptr_q[2:0]] <= desc_first_i;
        desc_last_q[wr_ptr_q[2:0]] <= desc_last_i;
        desc_warm_fwd_q[wr_ptr_q[2:0]*4+:4] <= desc_warm_fwd_i;
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
    end
  end

  wire my_phase = (phase_i == ENGINE[0]);

  // acquisition unit, forward warm-up then backward warm-up
  wire [2:0] acq_slot = acq_ptr_q[2:0];
  wire acq_has = acq_ptr_q != wr_ptr_q;
  wire acq_first = desc_first_q[acq_slot];
  wire [CNT_W-1:0] acq_s0 = desc_s0_q[acq_slot*CNT_W+:CNT_W];
  wire [7:0] acq_word = desc_word_q[acq_slot*8+:8];
  wire [CNT_W-1:0] acq_seen = arrived_i - acq_s0;
  wire [PTR_W-1:0] fu_lead = fu_ptr_q - acq_ptr_q;
  wire [PTR_W-1:0] acq_lead_bu = acq_ptr_q - bu_ptr_q;
  wire acq_busy;
  wire acq_done;

  wire fwd_start = (acq_state_q == ACQ_IDLE) && acq_has && !acq_first && !acq_busy && my_phase
      && !fu_lead[PTR_W-1];
  wire bwd_ready = (acq_state_q == ACQ_WAIT) || ((acq_state_q == ACQ_IDLE) && acq_has && acq_first);
  wire bwd_start = bwd_ready && !acq_busy && my_phase && (acq_seen >= 10'd96)
      && (acq_lead_bu <= 4'd1);
  wire acq_start = fwd_start || bwd_start;
  wire [7:0] acq_start_word = fwd_start ? word_add(acq_word, 8'd160) : word_add(acq_word, 8'd47);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_state_q <= ACQ_IDLE;
      acq_ptr_q   <= {PTR_W{1'b0}};
    end else begin
      case (acq_state_q)
        ACQ_IDLE: begin
          if (bwd_start) begin
            acq_state_q <= ACQ_BWD;
          end else if (fwd_start) begin
            acq_state_q <= ACQ_FWD;
          end else if (acq_has && acq_first) begin
            acq_state_q <= ACQ_WAIT;
          end
        end
        ACQ_FWD: begin
          if (acq_done) begin
            acq_state_q <= ACQ_WAIT;
          end
        end
        ACQ_WAIT: begin
          if (bwd_start) begin
            acq_state_q <= ACQ_BWD;
          end
        end
        default: begin
          if (acq_done) begin
            acq_state_q <= ACQ_IDLE;
            acq_ptr_q   <= acq_ptr_q + 1'b1;
          end
        end
      endcase
    end
  end

  // warm-up start metrics, the penalty times the state bits that differ from the early decisions
  // A forward warm-up can only start from idle, so the state picks the descriptor field and the start
  // conditions stay off this path.
  reg [3:0] warm_state_q;
  wire warm_fwd = (acq_state_q == ACQ_IDLE) && !acq_first;
  wire [3:0] warm_fwd_state = desc_warm_fwd_q[acq_slot*4+:4];
  wire [3:0] warm_bwd_state = desc_warm_bwd_q[acq_slot*4+:4];
  wire [3:0] warm_state = warm_fwd ? warm_fwd_state : warm_bwd_state;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_state_q <= 4'd0;
    end else if (acq_start) begin
      warm_state_q <= warm_state;
    end
  end

  reg [MW-1:0] warm_init;
  integer m;
  always @* begin
    for (m = 0; m < ALS_STATES; m = m + 1) begin
      case (ones(
          m[3:0] ^ warm_state_q
      ))
        3'd0: warm_init[m*ALS_PM_W+:ALS_PM_W] = {ALS_PM_W{1'b0}};
        3'd1: warm_init[m*ALS_PM_W+:ALS_PM_W] = {6'd0, warm_pen_i};
        3'd2: warm_init[m*ALS_PM_W+:ALS_PM_W] = {5'd0, warm_pen_i, 1'b0};
        3'd3: warm_init[m*ALS_PM_W+:ALS_PM_W] = {4'd0, warm_pen3_i};
        default: warm_init[m*ALS_PM_W+:ALS_PM_W] = {4'd0, warm_pen_i, 2'b00};
      endcase
    end
  end

  // forward unit
  wire [2:0] fu_slot = fu_ptr_q[2:0];
  wire fu_has = fu_ptr_q != wr_ptr_q;
  wire [CNT_W-1:0] fu_seen = arrived_i - desc_s0_q[fu_slot*CNT_W+:CNT_W];
  wire [PTR_W-1:0] acq_lead_fu = acq_ptr_q - fu_ptr_q;
  wire fu_fwd_ready = desc_first_q[fu_slot] || ((acq_lead_fu != 4'd0) && !acq_lead_fu[PTR_W-1])
      || ((acq_lead_fu == 4'd0) && ((acq_state_q == ACQ_WAIT) || (acq_state_q == ACQ_BWD)));
  wire fu_busy;
  wire bu_start;
  wire [PTR_W-1:0] bu_next = bu_ptr_q + 1'b1;
  wire bu_caught_up = (bu_ptr_q == fu_ptr_q) || (bu_start && (bu_next == fu_ptr_q));
  wire fu_start = fu_has && !fu_busy && my_phase && fu_fwd_ready && (fu_seen >= 10'd64)
      && bu_caught_up;
  reg fu_first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fu_ptr_q   <= {PTR_W{1'b0}};
      fu_first_q <= 1'b0;
    end else if (fu_start) begin
      fu_ptr_q   <= fu_ptr_q + 1'b1;
      fu_first_q <= desc_first_q[fu_slot];
    end
  end

  // backward unit
  wire [2:0] bu_slot = bu_ptr_q[2:0];
  wire [PTR_W-1:0] fu_running = fu_ptr_q - 1'b1;
  wire bu_has = bu_ptr_q != fu_ptr_q;
  // The backward unit may start as the forward unit issues its last word, two cycles before it ends.
  // The alpha of the window's last step is then still being written, so the llr stage takes it from the
  // forward unit's metric register.
  wire [5:0] fu_index;
  wire fu_ending = fu_index == 6'd62;
  wire fu_finished = bu_has && !(fu_busy && (fu_running == bu_ptr_q) && !fu_ending);
  wire [PTR_W-1:0] acq_lead_bu_now = acq_ptr_q - bu_ptr_q;
  wire bu_bwd_ready = (acq_lead_bu_now != 4'd0) && !acq_lead_bu_now[PTR_W-1];
  wire bu_busy;
  reg bu_slot0_q;

  assign bu_start = fu_finished && bu_bwd_ready && !bu_busy && my_phase && bu_turn_i && bu_gap_ok_i;
  assign bu_start_o = bu_start;
  assign bu_last_o = desc_last_q[bu_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bu_ptr_q   <= {PTR_W{1'b0}};
      bu_slot0_q <= 1'b0;
    end else if (bu_start) begin
      bu_ptr_q   <= bu_ptr_q + 1'b1;
      bu_slot0_q <= bu_slot[0];
    end
  end

  // units
  wire acq_acs_vld;
  wire acq_acs_last;
  wire [1:0] acq_acs_job;
  wire [MW-1:0] acq_next;
  wire fu_acs_vld;
  wire [5:0] fu_acs_index;
  wire [0:0] fu_acs_job;
  wire [MW-1:0] fu_metric;
  wire bu_acs_vld;
  wire bu_acs_last;
  wire [5:0] bu_acs_index;
  wire [0:0] bu_acs_job;
  wire [MW-1:0] bu_metric;
  wire [575:0] bu_tab;
  wire [1:0] bu_tab_type;
  // outputs of the shared unit that this engine does not need for a given role
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] acq_acs_index;
  wire [5:0] acq_index;
  wire [5:0] bu_index;
  wire [MW-1:0] acq_metric;
  wire [575:0] acq_tab;
  wire [1:0] acq_tab_type;
  wire fu_done;
  wire fu_acs_last;
  wire [MW-1:0] fu_next;
  wire [575:0] fu_tab;
  wire [1:0] fu_tab_type;
  wire bu_done;
  wire [MW-1:0] bu_metric_next;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [MW-1:0] fwd_hold_q;
  reg [MW-1:0] bwd_hold0_q;
  reg [MW-1:0] bwd_hold1_q;

  // a unit that starts as the warm-up ends takes its result straight from the acquisition unit
  wire acq_fwd_final = acq_acs_vld && acq_acs_last && !acq_acs_job[1];
  wire acq_bwd_final = acq_acs_vld && acq_acs_last && acq_acs_job[1];
  wire [MW-1:0] fu_init = fu_first_q ? {MW{1'b0}} : (acq_fwd_final ? acq_next : fwd_hold_q);
  wire [MW-1:0] bu_hold = bu_slot0_q ? bwd_hold1_q : bwd_hold0_q;
  wire [MW-1:0] bu_init = (acq_bwd_final && (acq_acs_job[0] == bu_slot0_q)) ? acq_next : bu_hold;

  // warm-up results wait here, the backward ones per window parity
  always @(posedge clk) begin
    if (acq_fwd_final) begin
      fwd_hold_q <= acq_next;
    end
    if (acq_bwd_final && !acq_acs_job[0]) begin
      bwd_hold0_q <= acq_next;
    end
    if (acq_bwd_final && acq_acs_job[0]) begin
      bwd_hold1_q <= acq_next;
    end
  end

  als_det_unit #(
      .FWD_EN(1),
      .BWD_EN(1),
      .JOB_W (2)
  ) u_acq (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_i       (acq_start),
      .start_word_i  (acq_start_word),
      .start_bwd_i   (bwd_start),
      .start_long_i  (1'b0),
      .start_job_i   ({bwd_start, acq_slot[0]}),
      .busy_o        (acq_busy),
      .index_o       (acq_index),
      .done_o        (acq_done),
      .rd_en_o       (acq_rd_en_o),
      .rd_addr_o     (acq_rd_addr_o),
      .rd_data_i     (acq_rd_data_i),
      .csr_bm_shift_i(csr_bm_shift_i),
      .csr_tgt0_i    (csr_tgt0_i),
      .csr_tgt1_i    (csr_tgt1_i),
      .init_i        (warm_init),
      .acs_vld_o     (acq_acs_vld),
      .acs_last_o    (acq_acs_last),
      .acs_index_o   (acq_acs_index),
      .acs_job_o     (acq_acs_job),
      .metric_o      (acq_metric),
      .metric_next_o (acq_next),
      .tab_o         (acq_tab),
      .tab_type_o    (acq_tab_type)
  );

  als_det_unit #(
      .FWD_EN(1),
      .BWD_EN(0),
      .JOB_W (1)
  ) u_fu (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_i       (fu_start),
      .start_word_i  (desc_word_q[fu_slot*8+:8]),
      .start_bwd_i   (1'b0),
      .start_long_i  (1'b1),
      .start_job_i   (fu_slot[0]),
      .busy_o        (fu_busy),
      .index_o       (fu_index),
      .done_o        (fu_done),
      .rd_en_o       (fu_rd_en_o),
      .rd_addr_o     (fu_rd_addr_o),
      .rd_data_i     (fu_rd_data_i),
      .csr_bm_shift_i(csr_bm_shift_i),
      .csr_tgt0_i    (csr_tgt0_i),
      .csr_tgt1_i    (csr_tgt1_i),
      .init_i        (fu_init),
      .acs_vld_o     (fu_acs_vld),
      .acs_last_o    (fu_acs_last),
      .acs_index_o   (fu_acs_index),
      .acs_job_o     (fu_acs_job),
      .metric_o      (fu_metric),
      .metric_next_o (fu_next),
      .tab_o         (fu_tab),
      .tab_type_o    (fu_tab_type)
  );

  als_det_unit #(
      .FWD_EN(0),
      .BWD_EN(1),
      .JOB_W (1)
  ) u_bu (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_i       (bu_start),
      .start_word_i  (word_add(desc_word_q[bu_slot*8+:8], 8'd31)),
      .start_bwd_i   (1'b1),
      .start_long_i  (1'b1),
      .start_job_i   (bu_slot[0]),
      .busy_o        (bu_busy),
      .index_o       (bu_index),
      .done_o        (bu_done),
      .rd_en_o       (bu_rd_en_o),
      .rd_addr_o     (bu_rd_addr_o),
      .rd_data_i     (bu_rd_data_i),
      .csr_bm_shift_i(csr_bm_shift_i),
      .csr_tgt0_i    (csr_tgt0_i),
      .csr_tgt1_i    (csr_tgt1_i),
      .init_i        (bu_init),
      .acs_vld_o     (bu_acs_vld),
      .acs_last_o    (bu_acs_last),
      .acs_index_o   (bu_acs_index),
      .acs_job_o     (bu_acs_job),
      .metric_o      (bu_metric),
      .metric_next_o (bu_metric_next),
      .tab_o         (bu_tab),
      .tab_type_o    (bu_tab_type)
  );

  // forward-metric store, address direction alternating per window
  wire [5:0] fm_wr_addr = fu_acs_job[0] ? ~fu_acs_index : fu_acs_index;
  wire [5:0] fm_rd_addr = bu_acs_job[0] ? bu_acs_index : ~bu_acs_index;
  wire [MW-1:0] fm_rd_data;

  als_ram_1r1w #(
      .WIDTH (MW),
      .DEPTH (ALS_WIN),
      .ADDR_W(6)
  ) u_fm (
      .clk    (clk),
      .wr_en  (fu_acs_vld),
      .wr_addr(fm_wr_addr),
      .wr_data(fu_metric),
      .rd_en  (bu_acs_vld),
      .rd_addr(fm_rd_addr),
      .rd_data(fm_rd_data)
  );

  // llr stage inputs one cycle after the backward recursion step
  reg alpha_bypass_q;
  reg llr_vld_q;
  reg [6:0] llr_tag_q;
  reg [MW-1:0] llr_beta_q;
  reg [575:0] tab_d1_q;
  reg [575:0] tab_d2_q;
  reg [1:0] tab_type_d1_q;
  reg [1:0] tab_type_d2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alpha_bypass_q <= 1'b0;
      llr_vld_q <= 1'b0;
      llr_tag_q <= 7'd0;
      tab_type_d1_q <= 2'd0;
      tab_type_d2_q <= 2'd0;
    end else begin
      alpha_bypass_q <= bu_acs_vld && (bu_acs_index == 6'd0) && fu_acs_vld && (fu_acs_index == 6'd62);
      llr_vld_q <= bu_acs_vld;
      llr_tag_q <= {bu_acs_last, fm_rd_addr};
      tab_type_d1_q <= bu_tab_type;
      tab_type_d2_q <= tab_type_d1_q;
    end
  end

  reg [MW-1:0] beta_rel;
  integer s;
  always @* begin
    for (s = 0; s < ALS_STATES; s = s + 1) begin
      beta_rel[s*ALS_PM_W+:ALS_PM_W] = bu_metric[s*ALS_PM_W+:ALS_PM_W] - bu_metric[0+:ALS_PM_W];
    end
  end

  always @(posedge clk) begin
    llr_beta_q <= beta_rel;
    tab_d1_q   <= bu_tab;
    tab_d2_q   <= tab_d1_q;
  end

  wire llr_vld;
  wire [6:0] llr_tag;
  wire [ALS_LLR_W-1:0] llr1;
  wire [ALS_LLR_W-1:0] llr2;

  als_det_llr #(
      .TAG_W(7)
  ) u_llr (
      .clk    (clk),
      .rst_n  (rst_n),
      .vld_i  (llr_vld_q),
      .type_i (tab_type_d2_q),
      .tag_i  (llr_tag_q),
      .alpha_i(alpha_bypass_q ? fu_metric : fm_rd_data),
      .beta_i (llr_beta_q),
      .tab_i  (tab_d2_q),
      .vld_o  (llr_vld),
      .tag_o  (llr_tag),
      .llr1_o (llr1),
      .llr2_o (llr2)
  );

  // reorder buffer, same address as the forward-metric store of the step
  reg [2*ALS_LLR_W-1:0] reorder_q[0:ALS_WIN-1];

  always @(posedge clk) begin
    if (llr_vld) begin
      reorder_q[llr_tag[5:0]] <= {llr2, llr1};
    end
  end

  // in-order drain, two steps a cycle, then zero LLRs over the look-ahead after a read's last window
  // the drain starts with the window's last llr, which bypasses the reorder buffer
  reg out_active_q;
  reg [5:0] out_index_q;
  wire out_go = llr_vld && llr_tag[6];
  wire [2:0] out_slot = out_ptr_q[2:0];
  wire out_dir = out_ptr_q[0];
  wire out_tail = desc_last_q[out_slot];
  wire out_run = out_go || out_active_q;
  wire [5:0] out_index = out_go ? 6'd0 : out_index_q;
  wire out_end = out_tail ? (out_index == 6'd47) : (out_index == 6'd31);
  wire [5:0] even_addr = {out_index[4:0], 1'b0};
  wire [5:0] addr0 = out_dir ? ~even_addr : even_addr;
  wire [5:0] addr1 = out_dir ? ~(even_addr + 6'd1) : even_addr + 6'd1;
  wire out_zero = out_index[5];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_active_q <= 1'b0;
      out_index_q <= 6'd0;
      out_ptr_q <= {PTR_W{1'b0}};
    end else begin
      if (out_run) begin
        out_active_q <= !out_end;
        out_index_q  <= out_index + 6'd1;
        if (out_end) begin
          out_ptr_q <= out_ptr_q + 1'b1;
        end
      end
    end
  end

  wire [2*ALS_LLR_W-1:0] out_first = out_go ? {llr2, llr1} : reorder_q[addr0];
  wire [2*ALS_LLR_W-1:0] out_step0 = out_zero ? {2 * ALS_LLR_W{1'b0}} : out_first;
  wire [2*ALS_LLR_W-1:0] out_step1 = out_zero ? {2 * ALS_LLR_W{1'b0}} : reorder_q[addr1];

  // engine 0 drains one cycle later, so that both engines read the step buffer on their own parity
  generate
    if (ENGINE == 0) begin : g_late
      reg late_vld_q;
      reg [2*ALS_LLR_W-1:0] late_step0_q;
      reg [2*ALS_LLR_W-1:0] late_step1_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          late_vld_q <= 1'b0;
        end else begin
          late_vld_q <= out_run;
        end
      end

      always @(posedge clk) begin
        late_step0_q <= out_step0;
        late_step1_q <= out_step1;
      end

      assign out_vld_o  = late_vld_q;
      assign out_llr1_o = {late_step1_q[0+:ALS_LLR_W], late_step0_q[0+:ALS_LLR_W]};
      assign out_llr2_o = {late_step1_q[ALS_LLR_W+:ALS_LLR_W], late_step0_q[ALS_LLR_W+:ALS_LLR_W]};
    end else begin : g_early
      assign out_vld_o  = out_run;
      assign out_llr1_o = {out_step1[0+:ALS_LLR_W], out_step0[0+:ALS_LLR_W]};
      assign out_llr2_o = {out_step1[ALS_LLR_W+:ALS_LLR_W], out_step0[ALS_LLR_W+:ALS_LLR_W]};
    end
  endgenerate

endmodule
