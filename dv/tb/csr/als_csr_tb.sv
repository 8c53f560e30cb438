module als_csr_tb;

  localparam int CAP_STEPS = 4096;
  localparam int CAP_BASE = 'h8000;
  localparam int A_CTRL = 'h0004;
  localparam int A_STATUS = 'h0008;
  localparam int A_LATENCY = 'h0010;
  localparam int A_CAPPOS = 'h0060;
  localparam int WINDOW_STEPS = 64;
  localparam int STATUS_IDLE = 'h10;
  localparam int CTRL_CAP_ARM = 8;
  localparam int STATUS_BUSY = 1 << 8;
  localparam int STATUS_DONE = 1 << 9;
  localparam int REPORT_LIMIT = 10;

  // step record fields
  localparam int SR_SOR = 7;
  localparam int SR_FIRST1 = 10;

  // ports
  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic [     15:0] paddr_i = '0;
  logic             psel_i = 1'b0;
  logic             penable_i = 1'b0;
  logic             pwrite_i = 1'b0;
  logic [     31:0] pwdata_i = '0;
  logic [      3:0] pstrb_i = '0;
  wire              pready_o;
  wire  [     31:0] prdata_o;
  wire              pslverr_o;
  logic [      1:0] frm_step_vld_i = '0;
  logic [     97:0] frm_step_i = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  wire  [      6:0] csr_coef_addr;
  wire              csr_coef_wr;
  wire  [      9:0] csr_coef_wdata;
  wire  [      9:0] csr_open_10         [0:4];
  wire  [      4:0] csr_open_5;
  wire  [      3:0] csr_open_4          [0:6];
  wire  [      5:0] csr_open_6          [0:2];
  wire  [      7:0] csr_open_8          [0:1];
  wire  [      2:0] csr_sync_tol;
  wire  [     23:0] csr_preeq;
  wire  [     31:0] csr_sync            [0:1];
  wire  [     63:0] csr_tgt             [0:1];
  wire  [8*402-1:0] csr_nn              [0:1];
  wire  [     15:0] csr_nns             [0:1];
  wire              csr_bank;
  wire              csr_lms_en;
  wire              csr_lms_kd;
  wire              csr_tone_en;
  wire              csr_tone_xacq;
  wire  [      5:0] csr_tone_thr;
  wire  [      4:0] csr_tone_len;
  wire  [      3:0] csr_tone_cross;
  wire              csr_fhold;
  wire              csr_burst_en;
  wire  [      9:0] csr_burst_thr;
  wire  [      7:0] csr_burst_len;
  wire  [      7:0] csr_burst_max;
  /* verilator lint_on UNUSEDSIGNAL */

  als_csr dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .read_gate_i     (1'b0),
      .csr_bank_o      (csr_bank),
      .csr_lms_en_o    (csr_lms_en),
      .csr_lms_kd_o    (csr_lms_kd),
      .csr_lms_mu_o    (csr_open_4[0]),
      .csr_coef_addr_o (csr_coef_addr),
      .csr_coef_wr_o   (csr_coef_wr),
      .csr_coef_wdata_o(csr_coef_wdata),
      .eq_coef_rdata_i (10'd0),
      .csr_acq_kp_o    (csr_open_4[1]),
      .csr_acq_ki_o    (csr_open_4[2]),
      .csr_trk_kp_o    (csr_open_4[3]),
      .csr_trk_ki_o    (csr_open_4[4]),
      .csr_trk_ki2_o   (csr_open_5),
      .csr_gear_len_o  (csr_open_10[4]),
      .csr_fhold_o     (csr_fhold),
      .csr_acq_len_o   (csr_open_10[0]),
      .csr_preeq_o     (csr_preeq),
      .csr_lock_thr_o  (csr_open_8[0]),
      .csr_lock_down_o (csr_open_4[6]),
      .csr_lock_on_o   (csr_open_6[0]),
      .csr_lock_off_o  (csr_open_6[1]),
      .csr_tone_en_o   (csr_tone_en),
      .csr_tone_xacq_o (csr_tone_xacq),
      .csr_tone_thr_o  (csr_tone_thr),
      .csr_tone_len_o  (csr_tone_len),
      .csr_tone_cross_o(csr_tone_cross),
      .csr_burst_en_o  (csr_burst_en),
      .csr_burst_thr_o (csr_burst_thr),
      .csr_burst_len_o (csr_burst_len),
      .csr_burst_max_o (csr_burst_max),
      .csr_pre_det_o   (csr_open_10[1]),
      .csr_sync_win_o  (csr_open_10[2]),
      .csr_sync_tol_o  (csr_sync_tol),
      .csr_sync1_o     (csr_sync[0]),
      .csr_sync2_o     (csr_sync[1]),
      .csr_tgt0_o      (csr_tgt[0]),
      .csr_tgt1_o      (csr_tgt[1]),
      .csr_bm_shift_o  (csr_open_4[5]),
      .csr_warm_pen_o  (csr_open_6[2]),
      .csr_latency_o   (csr_open_10[3]),
      .csr_llr_scale_o (csr_open_8[1]),
      .csr_nn0_o       (csr_nn[0]),
      .csr_nn1_o       (csr_nn[1]),
      .csr_nns0_o      (csr_nns[0]),
      .csr_nns1_o      (csr_nns[1]),
      .itr_lock_i      (1'b0),
      .itr_burst_i     (1'b0),
      .frm_fs1_i       (2'd0),
      .frm_fs2_i       (2'd0),
      .frm_busy_i      (1'b0),
      .det_busy_i      (1'b0),
      .nnp_busy_i      (1'b0),
      .det2_busy_i     (1'b0),
      .out_busy_i      (1'b0),
      .det2_vld_i      (2'b00),
      .det2_bank_i     (2'b00),
      .frm_step_vld_i  (frm_step_vld_i),
      .frm_step_i      (frm_step_i),
      .eq_sat1_i       (2'b00),
      .eq_sat2_i       (2'b00),
      .eq_gap_i        (1'b0),
      .frm_miss1_i     (2'b00),
      .frm_miss2_i     (2'b00),
      .frm_trunc1_i    (1'b0),
      .frm_trunc2_i    (1'b0),
      .frm_overrun_i   (1'b0),
      .frm_under1_i    (1'b0),
      .frm_under2_i    (1'b0),
      .frm_lockloss_i  (1'b0),
      .out_late1_i     (1'b0),
      .out_late2_i     (1'b0),
      .out_drop1_i     (1'b0),
      .out_drop2_i     (1'b0),
      .out_enddrop1_i  (1'b0),
      .out_enddrop2_i  (1'b0)
  );

  always #1 clk = ~clk;

  // test state
  string  test_name;
  int     seed;
  longint cycle = 0;
  int     errors = 0;
  int     checks = 0;
  bit     in_reset = 1'b1;

  task automatic fail(string msg);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // capture record from the step record fields, as the interface manual lays them out
  function automatic logic [38:0] expected_record(logic [46:0] s);
    logic [38:0] r;
    r[7:0]   = s[38:31];
    r[15:8]  = s[46:39];
    r[16]    = s[15];
    r[17]    = s[16];
    r[18]    = s[17];
    r[19]    = s[18];
    r[23:20] = s[5:2];
    r[25:24] = s[1:0];
    r[26]    = s[6];
    r[38:27] = s[30:19];
    return r;
  endfunction

  // capture reference, cycle by cycle from the interface rules
  typedef enum int {
    M_IDLE,
    M_ARMED,
    M_FILL,
    M_DONE
  } mstate_t;

  mstate_t        m_state = M_IDLE;
  int             m_index = 0;
  longint         m_last_issue = 0;
  logic    [38:0] m_mem                [CAP_STEPS];
  longint         m_step0_serial = -1;
  longint         m_arm_cycle = -1;
  int             m_captures = 0;
  int             m_restarts = 0;
  int             m_restarts_lane1 = 0;
  int             m_step0_lane1 = 0;
  int             m_read_pos = 0;
  int             m_cappos = 0;
  int             m_cappos_prev = 0;
  int             cappos_exact = 0;
  bit             vis_busy             [        4];
  bit             vis_done             [        4];
  bit             vis_valid            [        4];

  function automatic bit model_busy(longint t);
    return m_state == M_ARMED || m_state == M_FILL || (m_state == M_DONE && t < m_last_issue + 3);
  endfunction

  function automatic bit model_done(longint t);
    return m_state == M_DONE && t >= m_last_issue + 3;
  endfunction

  function automatic void model_step(logic [46:0] s, longint serial, longint t, int lane);
    int pos = s[SR_SOR] ? 0 : m_read_pos;
    m_read_pos = (pos + 1) % WINDOW_STEPS;
    if (m_state != M_ARMED && m_state != M_FILL) return;
    if (s[SR_SOR]) begin
      if (m_state == M_FILL) m_restarts++;
      if (m_state == M_FILL && lane == 1) m_restarts_lane1++;
      m_state = M_ARMED;
      return;
    end
    if (m_state == M_ARMED) begin
      if (!s[SR_FIRST1]) return;
      m_state = M_FILL;
      m_index = 0;
      m_step0_serial = serial;
      m_cappos_prev = m_cappos;
      m_cappos = pos;
      if (lane == 1) m_step0_lane1++;
    end
    m_mem[m_index] = expected_record(s);
    m_index++;
    if (m_index == CAP_STEPS) begin
      m_state = M_DONE;
      m_last_issue = t;
      m_captures++;
    end
  endfunction

  // step stream: tokens are steps, idle cycles and pauses
  typedef struct {
    int          kind;
    logic [46:0] step;
    longint      serial;
  } token_t;

  localparam int T_STEP = 0;
  localparam int T_GAP = 1;
  localparam int T_PAUSE = 2;

  token_t stream_q            [$];
  longint push_serial = 0;
  longint lane_serial         [2];
  longint resume_cycle = 0;
  bit     paused = 1'b0;
  bit     force_issue = 1'b0;
  int     pair_percent = 60;
  int     single_percent = 30;

  function automatic logic [46:0] random_step(bit sor, bit first1);
    logic [46:0] s;
    s = {15'($urandom), $urandom};
    s[SR_SOR] = sor;
    s[SR_FIRST1] = first1;
    return s;
  endfunction

  function automatic void push_step(bit sor, bit first1);
    token_t t;
    t.kind   = T_STEP;
    t.step   = random_step(sor, first1);
    t.serial = push_serial++;
    stream_q.push_back(t);
  endfunction

  function automatic void push_mark(int kind);
    token_t t;
    t.kind   = kind;
    t.step   = '0;
    t.serial = -1;
    stream_q.push_back(t);
  endfunction

  // a read: start step, preamble steps, then data bit 0 of a sector every sector_len steps
  function automatic void push_read(int steps, int preamble, int sector_len, int gap);
    for (int i = 0; i < steps; i++) begin
      push_step(i == 0, i >= preamble && (i - preamble) % sector_len == 0);
    end
    for (int i = 0; i < gap; i++) push_mark(T_GAP);
  endfunction

  function automatic int stream_steps();
    int n = 0;
    foreach (stream_q[i]) if (stream_q[i].kind == T_STEP) n++;
    return n;
  endfunction

  function automatic bit stream_has_first();
    foreach (stream_q[i])
    if (stream_q[i].kind == T_STEP && stream_q[i].step[SR_FIRST1]) return 1'b1;
    return 1'b0;
  endfunction

  // apb transfers
  typedef struct {
    bit          write;
    int          addr;
    logic [31:0] data;
    logic [3:0]  strobe;
    int          resume_after;
    int          setup_delay;
    bit          sync;
  } apb_op_t;

  apb_op_t       apb_q                      [$];
  apb_op_t       apb_cur;
  int            apb_phase = 0;
  longint        apb_setup_cycle = 0;
  longint        release_cycle = -1;
  longint        first_setup = -1;
  bit            first_setup_pending = 1'b0;
  longint        apb_hold_until = 0;
  logic    [1:0] lms_bits = 2'b00;
  int            reads_refused = 0;
  int            reads_data = 0;
  int            arms_taken = 0;
  int            arms_ignored = 0;
  int            edge_read_hits             [8];

  function automatic void apb_push(bit write, int addr, logic [31:0] data,
                                   logic [3:0] strobe = 4'hF);
    apb_op_t op;
    op.write = write;
    op.addr = addr;
    op.data = data;
    op.strobe = strobe;
    op.sync = 1'b0;
    op.resume_after = 0;
    op.setup_delay = 0;
    apb_q.push_back(op);
  endfunction

  // the stream resumes resume_after cycles after the pop, the setup cycle comes setup_delay cycles after it
  function automatic void apb_push_sync(bit write, int addr, logic [31:0] data, int resume_after,
                                        int setup_delay);
    apb_op_t op;
    op.write = write;
    op.addr = addr;
    op.data = data;
    op.strobe = 4'hF;
    op.sync = 1'b1;
    op.resume_after = resume_after;
    op.setup_delay = setup_delay;
    apb_q.push_back(op);
  endfunction

  function automatic int random_capture_addr();
    return CAP_BASE + int'($urandom_range(0, 2 * CAP_STEPS - 1)) * 4;
  endfunction

  // expected response of a transfer that completes in cycle t, set up in cycle t - 2
  task automatic check_transfer(apb_op_t op, longint t, logic [31:0] rdata, logic err);
    logic [31:0] want;
    logic        want_err;
    int          ring_setup = int'((t - 2) % 4);
    int          ring_first = int'((t - 1) % 4);
    int          index;

    want = '0;
    want_err = 1'b0;
    if (op.addr >= CAP_BASE) begin
      index = (op.addr - CAP_BASE) >> 3;
      if (op.write || !vis_valid[ring_setup] || !vis_done[ring_setup]) begin
        want_err = 1'b1;
      end else if ((op.addr & 4) != 0) begin
        want = {25'd0, m_mem[index][38:32]};
      end else begin
        want = m_mem[index][31:0];
      end
      if (!op.write) begin
        if (want_err) reads_refused++;
        else reads_data++;
        if (t - 2 - m_last_issue >= 0 && t - 2 - m_last_issue < 8 && m_captures > 0)
          edge_read_hits[3'(t-2-m_last_issue)]++;
      end
    end else if (op.write) begin
      want_err = op.strobe != 4'hF;
    end else if (op.addr == A_CTRL) begin
      want = {30'd0, lms_bits};
    end else if (op.addr == A_STATUS) begin
      want = STATUS_IDLE | (vis_busy[ring_first] ? STATUS_BUSY : 0) |
          (vis_done[ring_first] ? STATUS_DONE : 0);
    end else if (op.addr == A_LATENCY) begin
      want = 32'd590;
    end else if (op.addr == A_CAPPOS) begin
      // the old or the new position while a step 0 is on its way, the new one once the capture is done
      if (vis_done[ring_first]) begin
        want = 32'(m_cappos);
        cappos_exact++;
      end else begin
        want = rdata === 32'(m_cappos_prev) ? 32'(m_cappos_prev) : 32'(m_cappos);
      end
    end
    if (op.write) want = '0;
    checks++;
    if (err !== want_err || rdata !== want) begin
      fail($sformatf(
           "%s 0x%04x: got err %0b data 0x%08x, want err %0b data 0x%08x",
           op.write ? "write" : "read",
           op.addr,
           err,
           rdata,
           want_err,
           want
           ));
    end
  endtask

  // one process for stimulus and checking, so every cycle is seen in order
  int            ring;
  int            lanes;
  int            want_lanes;
  int            pick;
  logic   [46:0] lane_step  [2];
  longint        next_serial[2];
  token_t        token;

  always @(posedge clk) begin
    ring = int'(cycle % 4);
    if (in_reset) begin
      foreach (vis_valid[i]) vis_valid[i] = 1'b0;
      psel_i <= 1'b0;
      penable_i <= 1'b0;
    end else begin
      vis_busy[ring]  = model_busy(cycle);
      vis_done[ring]  = model_done(cycle);
      vis_valid[ring] = 1'b1;

      // transfer ending in this cycle, an arm first
      if (apb_phase == 2 && cycle == apb_setup_cycle + 1) begin
        if (pready_o !== 1'b0) fail("PREADY without its wait state");
      end else if (apb_phase == 2) begin
        if (pready_o !== 1'b1) fail("PREADY missing after one wait state");
        if (apb_cur.write && apb_cur.addr == A_CTRL && apb_cur.strobe == 4'hF) begin
          lms_bits = apb_cur.data[1:0];
          if (apb_cur.data[3]) begin
            if (!vis_busy[ring]) begin
              m_state = M_ARMED;
              m_arm_cycle = cycle;
              arms_taken++;
            end else begin
              arms_ignored++;
            end
          end
        end
        check_transfer(apb_cur, cycle, prdata_o, pslverr_o);
        apb_phase = 0;
        psel_i <= 1'b0;
        penable_i <= 1'b0;
      end else if (apb_phase == 1) begin
        penable_i <= 1'b1;
        apb_phase = 2;
      end else if (pready_o !== 1'b0) begin
        fail("PREADY outside an access");
      end

      // steps issued in this cycle
      for (int lane = 0; lane < 2; lane++) begin
        if (frm_step_vld_i[lane])
          model_step(frm_step_i[lane*49+:47], lane_serial[lane], cycle, lane);
      end
    end

    // next transfer
    if (!in_reset && apb_phase == 0 && apb_q.size() != 0) begin
      if (apb_q[0].sync) begin
        resume_cycle = cycle + 1 + longint'(apb_q[0].resume_after);
        apb_hold_until = cycle + 1 + longint'(apb_q[0].setup_delay);
        paused = 1'b0;
        force_issue = 1'b1;
        apb_q[0].sync = 1'b0;
      end
      if (cycle + 1 >= apb_hold_until) begin
        apb_cur = apb_q.pop_front();
        apb_setup_cycle = cycle + 1;
        if (first_setup_pending) first_setup = cycle + 1;
        first_setup_pending = 1'b0;
        psel_i <= 1'b1;
        penable_i <= 1'b0;
        pwrite_i <= apb_cur.write;
        paddr_i <= 16'(apb_cur.addr);
        pwdata_i <= apb_cur.write ? apb_cur.data : $urandom;
        pstrb_i <= apb_cur.write ? apb_cur.strobe : 4'h0;
        apb_phase = 1;
      end
    end

    // next cycle's steps, lane 1 only with lane 0
    lanes = 0;
    lane_step[0] = '0;
    lane_step[1] = '0;
    next_serial[0] = -1;
    next_serial[1] = -1;
    if (!in_reset && !paused && cycle + 1 >= resume_cycle) begin
      pick = $urandom_range(0, 99);
      want_lanes = pick < pair_percent ? 2 : (pick < pair_percent + single_percent ? 1 : 0);
      if (force_issue && want_lanes == 0) want_lanes = 1;
      force_issue = 1'b0;
      while (lanes < want_lanes && stream_q.size() != 0) begin
        if (stream_q[0].kind == T_PAUSE) begin
          void'(stream_q.pop_front());
          paused = 1'b1;
          break;
        end
        if (stream_q[0].kind == T_GAP) begin
          if (lanes == 0) void'(stream_q.pop_front());
          break;
        end
        token = stream_q.pop_front();
        lane_step[lanes] = token.step;
        next_serial[lanes] = token.serial;
        lanes++;
      end
    end
    frm_step_vld_i <= lanes == 2 ? 2'b11 : (lanes == 1 ? 2'b01 : 2'b00);
    // the early decisions (record bits 48:47) are random, the capture does not record them
    frm_step_i <= {2'($urandom), lane_step[1], 2'($urandom), lane_step[0]};
    lane_serial <= next_serial;

    cycle <= cycle + 1;
  end

  // waits
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_apb_idle();
    while (apb_q.size() != 0 || apb_phase != 0) @(posedge clk);
  endtask

  task automatic wait_stream_empty();
    while (stream_q.size() != 0 && !paused) @(posedge clk);
  endtask

  task automatic poll_status_until_done();
    int polls = 0;
    forever begin
      apb_push(1'b0, A_STATUS, '0);
      wait_apb_idle();
      if (model_done(cycle)) break;
      polls++;
      if (polls > 100000) begin
        fail("status never showed the capture done");
        break;
      end
    end
  endtask

  // a capture left armed, or filling without enough steps queued, gets one more read
  task automatic finish_capture();
    if (m_state == M_ARMED && !stream_has_first() ||
        m_state == M_FILL && stream_steps() < CAP_STEPS - m_index) begin
      push_read(6000, 10, 9000, 0);
    end
    poll_status_until_done();
  endtask

  task automatic read_all_capture();
    apb_push(1'b0, A_CAPPOS, '0);
    for (int i = 0; i < 2 * CAP_STEPS; i++) apb_push(1'b0, CAP_BASE + 4 * i, '0);
    wait_apb_idle();
  endtask

  task automatic arm();
    apb_push(1'b1, A_CTRL, 32'(CTRL_CAP_ARM | $urandom_range(0, 3)));
  endtask

  // every refused capture access and the unmapped-free checks of the window
  task automatic error_cases();
    apb_push(1'b0, CAP_BASE, '0);
    apb_push(1'b0, 'hFFFC, '0);
    apb_push(1'b1, CAP_BASE, $urandom);
    apb_push(1'b1, 'hFFFC, $urandom);
    apb_push(1'b1, random_capture_addr(), $urandom);
    apb_push(1'b1, random_capture_addr(), $urandom, 4'h7);
    apb_push(1'b1, A_CTRL, CTRL_CAP_ARM, 4'hE);
    apb_push(1'b1, A_CAPPOS, $urandom);
    apb_push(1'b0, A_CAPPOS, '0);
    apb_push(1'b0, A_CTRL, '0);
    apb_push(1'b0, A_STATUS, '0);
    wait_apb_idle();
  endtask

  // random transfers while the stream runs
  task automatic random_traffic(int n, bit allow_arm);
    for (int i = 0; i < n; i++) begin
      int choice = $urandom_range(0, 10);
      if (!allow_arm && choice == 6) choice = 5;
      case (choice)
        0, 1, 2: apb_push(1'b0, random_capture_addr(), '0);
        3, 4: apb_push(1'b0, A_STATUS, '0);
        5: apb_push(1'b0, A_CTRL, '0);
        6: arm();
        7: apb_push(1'b1, random_capture_addr(), $urandom);
        8: apb_push(1'b1, A_CTRL, 32'($urandom_range(0, 3)));
        9: apb_push(1'b0, A_CAPPOS, '0);
        default: apb_push(1'b0, A_LATENCY, '0);
      endcase
      wait_apb_idle();
      wait_cycles($urandom_range(0, 40));
    end
  endtask

  // reset, asserted between edges; with access_first a capture read is set up in the cycle in which reset
  // is released, so the first edge out of reset samples it
  task automatic apply_reset(int hold, bit access_first);
    #0.5;
    rst_n = 1'b0;
    in_reset = 1'b1;
    apb_q.delete();
    apb_phase = 0;
    stream_q.delete();
    paused = 1'b0;
    m_state = M_IDLE;
    lms_bits = 2'b00;
    m_read_pos = 0;
    m_cappos = 0;
    m_cappos_prev = 0;
    repeat (hold) @(negedge clk);
    in_reset = 1'b0;
    first_setup_pending = 1'b1;
    if (access_first) apb_push(1'b0, CAP_BASE + 8, '0);
    @(negedge clk);
    rst_n = 1'b1;
    release_cycle = cycle;
  endtask

  // tests
  task automatic test_fill();
    error_cases();
    for (int round = 0; round < 2; round++) begin
      arm();
      wait_apb_idle();
      push_read(700, 120, 9000, 30);
      push_read(14000, 200 + round, 9000, 40);
      random_traffic(60, 1'b1);
      finish_capture();
      error_cases();
      read_all_capture();
      wait_stream_empty();
    end
  endtask

  // two-step cycles only, so the second restart and the final step 0 fall on lane 1
  task automatic test_restart();
    pair_percent   = 100;
    single_percent = 0;
    arm();
    wait_apb_idle();
    push_read(3000, 100, 9000, 20);
    push_read(1999, 50, 9000, 0);
    push_read(9000, 332, 9000, 10);
    random_traffic(40, 1'b0);
    poll_status_until_done();
    read_all_capture();
    if (m_restarts != 2) fail($sformatf("%0d restarts, want 2", m_restarts));
    if (m_restarts_lane1 != 1) fail($sformatf("%0d restarts on lane 1, want 1", m_restarts_lane1));
    if (m_step0_lane1 != 1) fail($sformatf("step 0 on lane 1 %0d times, want 1", m_step0_lane1));
  endtask

  // arm completion against the issue of data bit 0, and arm and reads against the issue of step 4,095
  task automatic test_edges();
    int offsets[3] = '{1, 2, 3};
    longint want_serial;
    longint first_serial;

    for (int d = -1; d <= 1; d++) begin
      stream_q.delete();
      push_read(5, 100, 100, 0);
      first_serial = push_serial;
      push_mark(T_PAUSE);
      push_step(1'b0, 1'b1);
      for (int i = 0; i < 199; i++) push_step(1'b0, 1'b0);
      push_step(1'b0, 1'b1);
      for (int i = 0; i < CAP_STEPS + 300; i++) push_step(1'b0, 1'b0);
      while (!paused) @(posedge clk);
      wait_cycles(3);
      apb_push_sync(1'b1, A_CTRL, CTRL_CAP_ARM, d + 2, 0);
      wait_apb_idle();
      poll_status_until_done();
      want_serial = d < 0 ? first_serial + 200 : first_serial;
      if (m_step0_serial != want_serial)
        fail($sformatf(
             "arm at offset %0d: step 0 is serial %0d, want %0d", d, m_step0_serial, want_serial));
      read_all_capture();
    end

    // arm in the cycles after step 4,095
    foreach (offsets[k]) begin
      stream_q.delete();
      arm();
      wait_apb_idle();
      push_read(10, 3, 100, 0);
      for (int i = 0; i < CAP_STEPS - 8; i++) push_step(1'b0, 1'b0);
      push_mark(T_PAUSE);
      for (int i = 0; i < 40; i++) push_step(1'b0, 1'b0);
      while (!paused) @(posedge clk);
      wait_cycles(2);
      if (m_state != M_FILL || m_index != CAP_STEPS - 1)
        fail("stream not paused before step 4,095");
      apb_push_sync(1'b1, A_CTRL, CTRL_CAP_ARM, offsets[k] == 1 ? 1 : 0,
                    offsets[k] == 1 ? 0 : offsets[k] - 2);
      apb_push(1'b0, A_STATUS, '0);
      wait_apb_idle();
      if (offsets[k] < 3 && !model_done(cycle)) fail("arm right after step 4,095 was taken");
      if (offsets[k] == 3 && !model_busy(cycle))
        fail("arm three cycles after step 4,095 was ignored");
    end

    // capture reads set up around the end of the capture
    for (int h = 0; h < 6; h++) begin
      stream_q.delete();
      if (!model_busy(cycle)) arm();
      wait_apb_idle();
      push_read(10, 3, 100, 0);
      for (int i = 0; i < CAP_STEPS - 8; i++) push_step(1'b0, 1'b0);
      push_mark(T_PAUSE);
      for (int i = 0; i < 40; i++) push_step(1'b0, 1'b0);
      while (!paused) @(posedge clk);
      wait_cycles(2);
      if (m_state != M_FILL || m_index != CAP_STEPS - 1)
        fail("stream not paused before step 4,095");
      apb_push_sync(1'b0, random_capture_addr(), '0, 0, h);
      for (int i = 0; i < 4; i++) apb_push(1'b0, random_capture_addr(), '0);
      wait_apb_idle();
      wait_stream_empty();
    end
    for (int k = 1; k < 6; k++) begin
      if (edge_read_hits[k] == 0)
        fail($sformatf("no capture read set up %0d cycles after step 4,095", k));
    end
  endtask

  task automatic test_reset();
    // reset while filling, then a transfer in the first cycle after release
    arm();
    wait_apb_idle();
    push_read(9000, 50, 9000, 10);
    wait_cycles(1500);
    apply_reset(3, 1'b1);
    apb_push(1'b0, A_STATUS, '0);
    wait_apb_idle();
    if (first_setup != release_cycle)
      fail($sformatf(
           "first setup after reset in cycle %0d, reset released in %0d", first_setup, release_cycle
           ));

    // a full capture, then reset in the middle of a capture read
    arm();
    wait_apb_idle();
    push_read(6000, 70, 9000, 10);
    poll_status_until_done();
    read_all_capture();
    wait_stream_empty();
    apb_push(1'b0, random_capture_addr(), '0);
    @(posedge clk);
    @(posedge clk);
    apply_reset(2, 1'b0);
    apb_push(1'b0, A_CTRL, '0);
    error_cases();

    // the capture after reset overwrites every record
    arm();
    wait_apb_idle();
    push_read(5000, 10, 9000, 10);
    poll_status_until_done();
    read_all_capture();
  endtask

  task automatic test_random();
    for (int round = 0; round < 4; round++) begin
      pair_percent   = $urandom_range(10, 90);
      single_percent = $urandom_range(0, 100 - pair_percent);
      if (pair_percent + single_percent < 20) single_percent = 20;
      for (int r = 0; r < 3; r++) begin
        push_read($urandom_range(200, 7000), $urandom_range(1, 150), $urandom_range(500, 3000),
                  $urandom_range(0, 20));
      end
      random_traffic(80, 1'b1);
      if (m_state == M_DONE) read_all_capture();
      wait_stream_empty();
    end
    arm();
    wait_apb_idle();
    push_read(8000, 20, 9000, 0);
    finish_capture();
    read_all_capture();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "fill";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (edge_read_hits[i]) edge_read_hits[i] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    @(posedge clk);
    case (test_name)
      "fill": test_fill();
      "restart": test_restart();
      "edges": test_edges();
      "reset": test_reset();
      "random": test_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_apb_idle();
    wait_cycles(10);
    if (m_captures == 0) fail("no capture completed");
    if (reads_data == 0) fail("no capture read returned data");
    if (reads_refused == 0) fail("no capture read was refused");
    if (cappos_exact == 0) fail("CAPPOS never read while a capture was done");
    $display("capture reads set up 0 to 5 cycles after step 4,095: %0d %0d %0d %0d %0d %0d",
             edge_read_hits[0], edge_read_hits[1], edge_read_hits[2], edge_read_hits[3],
             edge_read_hits[4], edge_read_hits[5]);
    $display("step 0 on lane 1: %0d, restarts on lane 1: %0d, CAPPOS read %0d times while done",
             m_step0_lane1, m_restarts_lane1, cappos_exact);
    $display(
        "captures %0d, restarts %0d, arms taken %0d, ignored %0d, capture reads %0d with data, %0d refused",
        m_captures, m_restarts, arms_taken, arms_ignored, reads_data, reads_refused);
    $display("SUMMARY %s %s checks=%0d errors=%0d cycles=%0d", errors == 0 ? "PASS" : "FAIL",
             test_name, checks, errors, cycle);
    $finish;
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > 3_000_000) begin
      $display("SUMMARY FAIL %s watchdog at cycle %0d", test_name, cycle);
      $finish;
    end
  end

endmodule
