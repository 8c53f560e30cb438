module als_top_tb;
  import als_top_pkg::*;

  localparam int RESET_SYNC_CYCLES = 2;
  localparam int PREAMBLE_BITS = 512;
  localparam int SYNC_BITS = 32;
  localparam int HEADER_BITS = PREAMBLE_BITS + SYNC_BITS;
  localparam longint HEADER_SPAN = longint'(HEADER_BITS);
  localparam int SECTOR_DATA_BITS = 36864;
  localparam int unsigned SYNC_MARK = 32'h1ACF_FC1D;
  localparam longint LATENCY_RESET = 590;
  localparam int REG_LATENCY = 'h0010;
  longint LATENCY = LATENCY_RESET;
  bit latency_set = 0;
  localparam longint READ_LEAD = 8;
  localparam longint EQ_DELAY = 5;
  localparam longint DRAIN_CYCLES = 1400;

  localparam int REG_ID = 'h0000;
  localparam int REG_CTRL = 'h0004;
  localparam int REG_STATUS = 'h0008;
  localparam int REG_STICKY = 'h000C;
  localparam int REG_FRAME = 'h0014;
  localparam int REG_SYNC1 = 'h0018;
  localparam int REG_SYNC2 = 'h001C;
  localparam int REG_LOOP = 'h0024;
  localparam int REG_LOCK = 'h0030;
  localparam int REG_GEAR = 'h0034;
  localparam int REG_TONE = 'h0038;
  localparam int LOCK_RESET = 'h0C28_0330;
  localparam int REG_SATCNT1 = 'h0040;
  localparam int REG_SATCNT2 = 'h0044;
  localparam int REG_MISSCNT1 = 'h0048;
  localparam int REG_MISSCNT2 = 'h004C;
  localparam int REG_DROPCNT1 = 'h0050;
  localparam int REG_DROPCNT2 = 'h0054;
  localparam int REG_ENDCNT1 = 'h0058;
  localparam int REG_ENDCNT2 = 'h005C;
  localparam int REG_BURST = 'h003C;
  localparam int REG_HOLDCNT = 'h0064;
  localparam int BANK0_BASE = 'h1000;
  localparam int BANK1_BASE = 'h2000;
  localparam int CAPTURE_BASE = 'h8000;
  localparam int unsigned CTRL_LMS_EN = 32'h1;
  localparam int unsigned CTRL_LMS_KD = 32'h2;
  localparam int unsigned CTRL_SWAP = 32'h4;
  localparam int unsigned BAD_MARK = ~SYNC_MARK;
  localparam int FIR_COEFFICIENTS = 48;
  localparam int unsigned STICKY_OVFL1 = 32'h400;
  localparam int unsigned STICKY_OVFL2 = 32'h800;
  localparam int SWAP_SECTORS = 3;
  localparam int BANK_FREE = 0;
  localparam int BANK_ACTIVE = 1;
  localparam int BANK_DRAINING = 2;
  localparam int STATUS_POLL_CYCLES = 1;
  localparam longint SWAP_WAIT_CYCLES = 24000;
  localparam longint MIN_SKEW_CYCLES = 4;
  localparam real SAT_GAIN = 56.0;
  localparam real SAT_DEEP_GAIN = 64.0;

  // Slips against strong cross taps. The phases put a slip on the last bit of a sector for the seeds of
  // the test list. They follow the loop's response, so a loop change needs new ones: +slip_phase= sets
  // the phase, and the failure gives the distance of the nearest slip. The cross terms push the tracking
  // error past the default lock threshold every few hundred cycles, so the threshold is raised to keep the
  // lock status at the sync marks unambiguous.
  localparam real SLIP_PHASE_POS = 0.5726;
  localparam real SLIP_PHASE_NEG = 0.7300;
  localparam string XTALK_BANK = "dv/tests/cases/bank_xtalk.txt";
  localparam longint SLIPS_MIN = 20;
  localparam int XTALK_LOCK_THR = 160;

  // ports
  logic        clk = 0;
  logic        rst_n = 1;
  logic        adc_valid_i = 0;
  logic [13:0] adc_r1_i = '0;
  logic [13:0] adc_r2_i = '0;
  logic        read_gate_i = 0;
  logic        kd1_valid_i = 0;
  logic        kd1_ready_o;
  logic [ 1:0] kd1_data_i = '0;
  logic        kd1_first_i = 0;
  logic        kd2_valid_i = 0;
  logic        kd2_ready_o;
  logic [ 1:0] kd2_data_i = '0;
  logic        kd2_first_i = 0;
  logic [15:0] paddr_i = '0;
  logic        psel_i = 0;
  logic        penable_i = 0;
  logic        pwrite_i = 0;
  logic [31:0] pwdata_i = '0;
  logic [ 3:0] pstrb_i = '0;
  logic [ 2:0] pprot_i = '0;
  logic        pready_o;
  logic [31:0] prdata_o;
  logic        pslverr_o;
  logic        t1_tvalid_o;
  logic        t1_tready_i = 0;
  logic [15:0] t1_tdata_o;
  logic [ 1:0] t1_tkeep_o;
  logic        t1_tlast_o;
  logic        t2_tvalid_o;
  logic        t2_tready_i = 0;
  logic [15:0] t2_tdata_o;
  logic [ 1:0] t2_tkeep_o;
  logic        t2_tlast_o;
  logic        te_valid_o;
  logic [ 9:0] te_data_o;

  als_top dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_valid_i(adc_valid_i),
      .adc_r1_i   (adc_r1_i),
      .adc_r2_i   (adc_r2_i),
      .read_gate_i(read_gate_i),
      .kd1_valid_i(kd1_valid_i),
      .kd1_ready_o(kd1_ready_o),
      .kd1_data_i (kd1_data_i),
      .kd1_first_i(kd1_first_i),
      .kd2_valid_i(kd2_valid_i),
      .kd2_ready_o(kd2_ready_o),
      .kd2_data_i (kd2_data_i),
      .kd2_first_i(kd2_first_i),
      .paddr_i    (paddr_i),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .pprot_i    (pprot_i),
      .pready_o   (pready_o),
      .prdata_o   (prdata_o),
      .pslverr_o  (pslverr_o),
      .t1_tvalid_o(t1_tvalid_o),
      .t1_tready_i(t1_tready_i),
      .t1_tdata_o (t1_tdata_o),
      .t1_tkeep_o (t1_tkeep_o),
      .t1_tlast_o (t1_tlast_o),
      .t2_tvalid_o(t2_tvalid_o),
      .t2_tready_i(t2_tready_i),
      .t2_tdata_o (t2_tdata_o),
      .t2_tkeep_o (t2_tkeep_o),
      .t2_tlast_o (t2_tlast_o),
      .te_valid_o (te_valid_o),
      .te_data_o  (te_data_o)
  );

  always #5 clk = ~clk;

  // test setup
  string test_name;
  int seed = 0;
  longint budget = 0;
  string bank_file;
  string nn_bank_file;
  string nn_float_file;
  string note;
  chandle chan;
  chandle model;
  rng gen;
  sink sink1;
  sink sink2;
  kd_source kd1;
  kd_source kd2;
  written_check written1;
  written_check written2;
  stream_check stream1;
  stream_check stream2;
  drop_check drops1;
  drop_check drops2;
  bit check_written = 0;
  bit overflow_test = 0;
  bit traffic_test = 1;
  bit noisy_channel = 0;
  int unsigned ctrl_mode = 0;
  bit lms_adapts = 1;
  int unsigned loaded_bank[int];
  known_check known1;
  known_check known2;
  bank_check banks1;
  bank_check banks2;
  bit swap_test = 0;
  int data_pattern = CHAN_RANDOM;
  pass1_check pass1;
  bit ber_test = 0;
  bit twin_band = 0;
  real ber_snr = 0.0;
  slip_check slip_steps;
  int slip_kind = 0;
  int lock_threshold = -1;
  int miss1_sector = -1;
  int miss2_sector = -1;
  longint stall_resume = -1;

  // intake cycle now on the ports, -1 in reset
  longint cycle = -1;
  int sync_count = 0;
  int reset_edges = 0;
  longint ticks = 0;
  longint cycle_base = 0;
  int reset_read = -1;
  longint reset_at = -1;
  longint resets = 0;
  longint unchecked_at_reset = 0;
  bit finished = 0;

  // read windows in channel indices
  typedef struct {
    longint start;
    longint stop;
    int read;
  } window_t;
  window_t windows[$];
  window_t read_plan[$];
  sector_t planned[$];
  longint chan_origin = 0;
  bit chan_started = 0;
  longint first_read_cycle = -1;
  longint last_read_end_cycle = -1;
  longint reads_started = 0;
  int reads_planned = 0;

  // values on the ports in this cycle
  bit adc_valid_now = 0;
  int r1_now[2] = '{0, 0};
  int r2_now[2] = '{0, 0};
  bit gate_now = 0;
  bit gate_history[$];

  // apb master
  typedef struct {
    bit write;
    int addr;
    int unsigned data;
    bit model_check;
    int strobe;
  } apb_command_t;
  typedef struct {
    int unsigned rdata;
    bit error;
  } apb_result_t;
  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;
  apb_command_t apb_queue[$];
  apb_result_t apb_results[int];
  apb_state_e apb_state = APB_IDLE;
  apb_command_t apb_current;
  int apb_issued = 0;
  int apb_completed = 0;
  int apb_waits = 0;
  int unsigned apb_sampled = 0;
  int unsigned apb_sampled_mask = 0;
  int apb_sampled_error = 0;
  longint apb_first_setup = -1;
  longint apb_writes = 0;
  longint apb_reads = 0;
  longint write_done_cycle = -1;

  // port monitors
  bit pending[1:2] = '{0, 0};
  port_beat_t held[1:2];
  longint handshake[1:2] = '{-1, -1};
  int port_te[$];
  int model_te[$];
  longint te_compared = 0;
  longint te_delay = -1;
  longint kd_beats1 = 0;
  longint kd_beats2 = 0;
  longint slips1 = 0;
  longint slips2 = 0;
  longint steps = 0;

  // reset checks
  task automatic check_reset_outputs();
    if (t1_tvalid_o !== 1'b0 || t2_tvalid_o !== 1'b0) fail("tvalid not low during reset");
    if (kd1_ready_o !== 1'b0 || kd2_ready_o !== 1'b0) fail("known-data ready not low during reset");
    if (pready_o !== 1'b0) fail("pready not low during reset");
  endtask

  // register map
  function automatic bit bank_offset_mapped(int offset);
    if (offset < 4 * 48) return 1;
    if (offset == 'h100 || offset == 'h104) return 1;
    if (offset >= 'h400 && offset < 'h400 + 4 * 368) return 1;
    if (offset >= 'hA00 && offset < 'hA00 + 4 * 34) return 1;
    if (offset == 'hB00) return 1;
    return 0;
  endfunction

  function automatic bit write_error(int addr, int strobe);
    int model_error = 0;
    int unsigned status = 0;
    int bank_state = 0;
    addr = addr & ~3;
    if (strobe != 'hF) return 1;
    if (addr >= CAPTURE_BASE) return 1;
    if (addr >= BANK0_BASE && addr < BANK1_BASE + 'h1000) begin
      if (!bank_offset_mapped(addr & 'hFFF)) return 1;
      status = als_mdl_apb_read(model, REG_STATUS, model_error);
      bank_state = addr < BANK1_BASE ? int'((status >> 4) & 3) : int'((status >> 6) & 3);
      return bank_state != 0;
    end
    if (addr <= 'h3C || (addr >= 'h40 && addr <= 'h64)) return 0;
    return 1;
  endfunction

  // apb completion, after the model has taken this cycle
  task automatic apb_complete();
    apb_result_t result;
    int expected_waits = 0;
    result.rdata   = prdata_o;
    result.error   = pslverr_o;
    // every access takes exactly one wait state
    expected_waits = 1;
    if (apb_waits != expected_waits)
      fail($sformatf(
           "apb %s %04h took %0d wait states, expected %0d",
           apb_current.write ? "write" : "read",
           apb_current.addr,
           apb_waits,
           expected_waits
           ));
    if (apb_current.write) begin
      bit expected_error = write_error(apb_current.addr, apb_current.strobe);
      apb_writes++;
      write_done_cycle = cycle;
      if (apb_current.model_check && pslverr_o !== expected_error)
        fail($sformatf(
             "apb write %04h strobes %01h pslverr %0b, expected %0b",
             apb_current.addr,
             apb_current.strobe,
             pslverr_o,
             expected_error
             ));
      // the model also sees refused partial writes, because one to the other bank holds a pending swap
      if (pslverr_o === 1'b0 || apb_current.strobe != 'hF) begin
        void'(als_mdl_apb_write_strb(model, apb_current.addr, apb_current.data, apb_current.strobe));
        hold_mirror_write(apb_current.addr, apb_current.data, apb_current.strobe);
      end
    end else begin
      int model_error = apb_sampled_error;
      int unsigned expected = apb_sampled;
      int unsigned mask = apb_sampled_mask;
      apb_reads++;
      if (pslverr_o === 1'b1 && prdata_o !== 32'h0)
        fail($sformatf("apb read %04h with error returns %08h", apb_current.addr, prdata_o));
      if (apb_current.model_check) begin
        if (model_error >= 0 && pslverr_o !== model_error[0])
          fail($sformatf(
               "apb read %04h pslverr %0b, model %0d", apb_current.addr, pslverr_o, model_error));
        if (((prdata_o ^ expected) & mask) != 0)
          fail($sformatf(
               "apb read %04h returns %08h, model %08h under mask %08h, completing in cycle %0d",
               apb_current.addr,
               prdata_o,
               expected,
               mask,
               cycle
               ));
      end
    end
    apb_results[apb_completed] = result;
    apb_completed++;
  endtask

  // output stream, one track
  task automatic watch_stream(int track, logic tvalid, logic tready, logic [15:0] tdata,
                              logic [1:0] tkeep, logic tlast, stream_check stream);
    if (pending[track]) begin
      if (tvalid !== 1'b1)
        fail($sformatf("track %0d: tvalid fell before the handshake at cycle %0d", track, cycle));
      else if (tdata !== held[track].data[15:0] || tkeep !== held[track].keep[1:0] || tlast !== held[track].last)
        fail($sformatf("track %0d: beat changed under backpressure at cycle %0d", track, cycle));
    end
    stream.ready_history.push_back(tready);
    if (tvalid === 1'b1) begin
      if (!pending[track]) begin
        held[track].data = int'(tdata);
        held[track].keep = int'(tkeep);
        held[track].last = tlast;
        held[track].appear = cycle;
        held[track].previous = handshake[track];
        if (tdata[7:6] != 0 || tdata[15:14] != 0)
          fail($sformatf("track %0d: tdata %04h has padding bits set", track, tdata));
        if (tdata[5:0] == 0 || tdata[5:0] == 6'h20)
          fail($sformatf(
               "track %0d: earlier llr %0d out of range", track, llr_value(int'(tdata[5:0]))));
        if (tkeep == 2'b11 && (tdata[13:8] == 0 || tdata[13:8] == 6'h20))
          fail($sformatf(
               "track %0d: later llr %0d out of range", track, llr_value(int'(tdata[13:8]))));
        if (tkeep != 2'b11 && !(tkeep == 2'b01 && tlast))
          fail($sformatf("track %0d: tkeep %02b with tlast %0b", track, tkeep, tlast));
      end
      if (tready === 1'b1) begin
        held[track].handshake = cycle;
        stream.port_beats.push_back(held[track]);
        handshake[track] = cycle;
        pending[track]   = 0;
      end else begin
        pending[track] = 1;
      end
    end else begin
      pending[track] = 0;
    end
  endtask

  // timing-error word, valid for exactly the read cycles at one delay
  task automatic watch_te();
    bit expected_valid = 0;
    if (te_delay < 0 && te_valid_o === 1'b1) begin
      if (first_read_cycle < 0)
        fail($sformatf("te_valid high at cycle %0d before any read", cycle));
      else te_delay = cycle - first_read_cycle;
    end
    if (te_delay >= 0) begin
      expected_valid = cycle - te_delay >= 0 ? gate_history[cycle-te_delay] : 1'b0;
      if (te_valid_o !== expected_valid)
        fail($sformatf(
             "te_valid %0b at cycle %0d, read gate %0b at delay %0d",
             te_valid_o,
             cycle,
             expected_valid,
             te_delay
             ));
    end
    if (te_valid_o === 1'b1) port_te.push_back(int'(te_data_o));
  endtask

  // steps leaving pass 1, lane 0 first
  task automatic watch_pass1();
    for (int lane = 0; lane < 2; lane++)
    if (dut.det_vld[lane] === 1'b1) begin
      pass1_step_t step;
      step.rec  = int'(dut.det_rec[31*lane+:31]);
      step.tail = int'(dut.frm_al1_y[18*lane+:18]);
      step.llr1 = int'($signed(dut.det_llr1[14*lane+:14]));
      step.llr2 = int'($signed(dut.det_llr2[14*lane+:14]));
      pass1.seen.push_back(step);
    end
    if (dut.frm_al1_vld !== dut.det_vld)
      fail($sformatf("record tails valid %b with pass-1 steps valid %b", dut.frm_al1_vld, dut.det_vld));
  endtask

  task automatic pop_model();
    int te, tdata, tkeep, tlast, due, depart, stamp0, stamp1;
    int rec_lo, rec_hi, llr1, llr2;
    model_beat_t beat;
    while (als_mdl_te_pop(model, te) != 0) model_te.push_back(te & 1023);
    while (als_mdl_beat_pop_stamped(
        model, 1, tdata, tkeep, tlast, due, depart, stamp0, stamp1
    ) != 0) begin
      beat = '{
          data: tdata & 'hFFFF,
          keep: tkeep & 3,
          last: tlast[0],
          due: longint'(due),
          depart: longint'(depart),
          stamp: '{longint'(stamp0), longint'(stamp1)}
      };
      stream1.model_beats.push_back(beat);
    end
    while (als_mdl_beat_pop_stamped(
        model, 2, tdata, tkeep, tlast, due, depart, stamp0, stamp1
    ) != 0) begin
      beat = '{
          data: tdata & 'hFFFF,
          keep: tkeep & 3,
          last: tlast[0],
          due: longint'(due),
          depart: longint'(depart),
          stamp: '{longint'(stamp0), longint'(stamp1)}
      };
      stream2.model_beats.push_back(beat);
    end
    while (als_mdl_step_pop(
        model, rec_lo, rec_hi, llr1, llr2
    ) != 0) begin
      steps++;
      if (known1 != null) known1.take(rec_lo);
      if (known2 != null) known2.take(rec_lo);
      if (banks1 != null) banks1.take(rec_lo);
      if (banks2 != null) banks2.take(rec_lo);
      if (slip_steps != null) slip_steps.take(rec_lo);
      exact_step(rec_lo);
      tail_step(rec_lo);
      if ((rec_lo & 3) == 1) slips2++;
      if ((rec_lo & 3) == 2) slips1++;
    end
    while (als_mdl_step1_pop(
        model, rec_lo, rec_hi, llr1, llr2
    ) != 0) begin
      pass1_step_t step;
      step.rec  = rec_lo & 32'h7FFF_FFFF;
      step.tail = (rec_lo >> 31 & 1) | (rec_hi & 'h1FFFF) << 1;
      step.llr1 = llr1;
      step.llr2 = llr2;
      pass1.expected.push_back(step);
      csr_take_step1(llr1, llr2);
    end
  endtask

  task automatic compare_te();
    while (port_te.size() != 0 && model_te.size() != 0) begin
      int seen = port_te.pop_front();
      int expected = model_te.pop_front();
      if (seen != expected)
        fail($sformatf("te word %0d is %03h, model %03h", te_compared, seen, expected));
      te_compared++;
    end
  endtask

  // one intake cycle at the ports
  task automatic monitor_cycle();
    als_mdl_cycle(model, int'(adc_valid_now), r1_now[0], r1_now[1], r2_now[0], r2_now[1],
                  int'(gate_now));
    hold_cycle();
    gate_history.push_back(gate_now);

    if (psel_i && penable_i) begin
      if (pready_o === 1'b1) apb_complete();
      else begin
        // read data is sampled in the first cycle of the access phase
        if (apb_waits == 0 && !apb_current.write) begin
          apb_sampled = als_mdl_apb_read(model, apb_current.addr, apb_sampled_error);
          apb_sampled_mask = als_mdl_apb_mask(model, apb_current.addr);
        end
        if (apb_waits == 0 && apb_current.write) als_mdl_apb_write_begin(model, apb_current.addr);
        apb_waits++;
      end
    end

    if (kd1_valid_i && kd1_ready_o === 1'b1) begin
      als_mdl_kd_beat(model, 1, int'(kd1_data_i), int'(kd1_first_i));
      void'(kd1.beats.pop_front());
      kd_beats1++;
    end
    if (kd2_valid_i && kd2_ready_o === 1'b1) begin
      als_mdl_kd_beat(model, 2, int'(kd2_data_i), int'(kd2_first_i));
      void'(kd2.beats.pop_front());
      kd_beats2++;
    end

    watch_stream(1, t1_tvalid_o, t1_tready_i, t1_tdata_o, t1_tkeep_o, t1_tlast_o, stream1);
    watch_stream(2, t2_tvalid_o, t2_tready_i, t2_tdata_o, t2_tkeep_o, t2_tlast_o, stream2);
    watch_te();
    watch_pass1();

    pop_model();
    compare_te();
    pass1.compare();
    stream1.compare();
    stream2.compare();
    slip_cycle();
    loop_cycle();
  endtask

  // port values for the cycle now starting
  task automatic drive_cycle();
    longint index = 0;
    bit gate = 0;
    int ended = -1;
    bit read_closed = 0;

    adc_valid_now = 0;
    gate = 0;
    r1_now = '{0, 0};
    r2_now = '{0, 0};
    if (cycle >= 0 && chan_started) begin
      index = 2 * (ticks - chan_origin);
      adc_valid_now = 1;
      if (index >= 0)
        for (int lane = 0; lane < 2; lane++) begin
          r1_now[lane] = als_chan_sample(chan, 1, index + longint'(lane));
          r2_now[lane] = als_chan_sample(chan, 2, index + longint'(lane));
        end
      while (windows.size() != 0 && index >= windows[0].stop) begin
        ended = windows[0].read;
        void'(windows.pop_front());
        last_read_end_cycle = cycle;
      end
      if (windows.size() != 0 && index >= windows[0].start) begin
        gate = 1;
        if (first_read_cycle < 0) first_read_cycle = cycle;
        if (!gate_now) reads_started++;
      end
    end
    regs_drive_adjust(gate);
    loop_drive_adjust();
    hold_drive_adjust();
    if (ended >= 0 && gate_now && !gate) read_closed = 1;
    gate_now = gate;
    adc_valid_i <= adc_valid_now;
    adc_r1_i <= {r1_now[1][6:0], r1_now[0][6:0]};
    adc_r2_i <= {r2_now[1][6:0], r2_now[0][6:0]};
    read_gate_i <= gate;

    // apb
    case (apb_state)
      APB_ACCESS: begin
        if (pready_o === 1'b1) begin
          psel_i <= 0;
          penable_i <= 0;
          apb_state = APB_IDLE;
        end
      end
      APB_SETUP: begin
        penable_i <= 1;
        apb_waits = 0;
        apb_state = APB_ACCESS;
      end
      default: ;
    endcase
    if (apb_state == APB_IDLE && cycle >= 0 && apb_queue.size() != 0) begin
      apb_current = apb_queue.pop_front();
      if (apb_first_setup < 0) apb_first_setup = cycle;
      psel_i <= 1;
      penable_i <= 0;
      pwrite_i <= apb_current.write;
      paddr_i <= 16'(apb_current.addr);
      pwdata_i <= apb_current.write ? apb_current.data : gen.next();
      pstrb_i <= apb_current.write ? 4'(apb_current.strobe) : 4'h0;
      pprot_i <= 3'(gen.next());
      apb_state = APB_SETUP;
    end

    // known data
    // At a gate fall the rest of the read's beats are dropped and a waiting beat is withdrawn, because the
    // block flushes the read's beats and takes none while the gate is low.
    if (read_closed) begin
      kd1.drop_read(ended);
      kd2.drop_read(ended);
    end
    if (read_closed || !(kd1_valid_i && kd1_ready_o !== 1'b1) || cycle < 0) begin
      bit offer = !read_closed && kd1.offer(cycle);
      kd1_valid_i <= offer;
      kd1_data_i  <= offer ? 2'(kd1.beats[0].data) : 2'(gen.next());
      kd1_first_i <= offer ? kd1.beats[0].first : 1'b0;
    end
    if (read_closed || !(kd2_valid_i && kd2_ready_o !== 1'b1) || cycle < 0) begin
      bit offer = !read_closed && kd2.offer(cycle);
      kd2_valid_i <= offer;
      kd2_data_i  <= offer ? 2'(kd2.beats[0].data) : 2'(gen.next());
      kd2_first_i <= offer ? kd2.beats[0].first : 1'b0;
    end

    // sinks
    t1_tready_i <= sink1.next_ready(cycle);
    t2_tready_i <= sink2.next_ready(cycle);
  endtask

  // reset under traffic
  task automatic restart_after_reset();
    resets++;
    unchecked_at_reset += longint'(stream1.port_beats.size()) + longint'(stream2.port_beats.size());
    stream1.port_beats.delete();
    stream2.port_beats.delete();
    stream1.model_beats.delete();
    stream2.model_beats.delete();
    stream1.ready_history.delete();
    stream2.ready_history.delete();
    port_te.delete();
    model_te.delete();
    pass1.seen.delete();
    pass1.expected.delete();
    gate_history.delete();
    first_read_cycle = -1;
    pending = '{0, 0};
    handshake = '{-1, -1};
    als_mdl_reset(model);
    // an access in flight is held through the reset, as APB4 requires, and its wait states count again
    // from the release
    apb_waits = 0;
    while (windows.size() != 0 && windows[0].read <= reset_read) void'(windows.pop_front());
    written1.drop_read(reset_read);
    written2.drop_read(reset_read);
    kd1.skip_to_first();
    kd2.skip_to_first();
    cycle = -1;
  endtask

  always @(posedge clk) begin
    if (!finished) begin
      if (!rst_n) begin
        // from a random initial state the internal reset may have no falling edge to act on, so the outputs
        // are checked from the second clock edge of the reset on
        if (reset_edges > 0) check_reset_outputs();
        reset_edges++;
        sync_count = 0;
        if (cycle >= 0) restart_after_reset();
      end else if (sync_count < RESET_SYNC_CYCLES) begin
        check_reset_outputs();
        sync_count++;
        if (sync_count == RESET_SYNC_CYCLES) begin
          cycle = 0;
          cycle_base = ticks + 1;
        end
      end else begin
        monitor_cycle();
        cycle++;
        if (cycle > budget) begin
          fail($sformatf("cycle budget of %0d cycles exceeded", budget));
          conclude(0);
        end
      end
      if (!finished) begin
        ticks++;
        drive_cycle();
      end
    end
  end

  // sector layout, identical on both tracks
  function automatic longint sector_start(int sector, int data_bits);
    return longint'(sector) * (HEADER_SPAN + longint'(data_bits));
  endfunction

  function automatic int track2_bits_before(int first_bit, longint stop);
    int count = 0;
    while (als_chan_t2_instant(
        chan, longint'(first_bit) + longint'(count)
    ) < real'(stop - 1))
    count++;
    return count;
  endfunction

  // one read from the preamble of start_sector to channel index stop
  task automatic add_read(int start_sector, int sectors, int written_bits, longint stop,
                          bit truncated);
    window_t window;
    window.start = sector_start(start_sector, written_bits) + READ_LEAD;
    window.stop  = stop;
    window.read  = reads_planned;
    windows.push_back(window);
    read_plan.push_back(window);
    for (int sector = start_sector; sector < start_sector + sectors; sector++) begin
      int first = int'(sector_start(sector, written_bits)) + HEADER_BITS;
      bit last_one = sector == start_sector + sectors - 1;
      sector_t expected1;
      sector_t expected2;
      expected1 = '{first_bit: first, count: SECTOR_DATA_BITS, tolerance: 0, read: reads_planned};
      expected2 = expected1;
      if (truncated && last_one) begin
        // the bits of the last EQ_DELAY samples of a read have no equalized sample, so they are not received
        expected1.count = int'(stop - EQ_DELAY) - first;
        expected1.tolerance = 2;
        expected2.count = track2_bits_before(first, stop - EQ_DELAY);
        expected2.tolerance = 3;
      end
      // a sector whose sync mark track 1 misses is never delivered on track 1
      if (sector != miss1_sector) begin
        written1.sectors.push_back(expected1);
        if (known1 != null) known1.firsts.push_back(first);
        pass1.firsts[0].push_back(first);
      end
      if (sector != miss2_sector) begin
        written2.sectors.push_back(expected2);
        pass1.firsts[1].push_back(first);
        if (known2 != null) known2.firsts.push_back(first);
      end
      planned.push_back(expected1);
      kd1.add_sector(
          chan, 1, first,
          expected1.count + 64 > SECTOR_DATA_BITS ? SECTOR_DATA_BITS : expected1.count + 64,
          reads_planned);
      kd2.add_sector(
          chan, 2, first,
          expected2.count + 64 > SECTOR_DATA_BITS ? SECTOR_DATA_BITS : expected2.count + 64,
          reads_planned);
    end
    reads_planned++;
  endtask

  task automatic write_sectors(int count, int data_bits);
    for (int sector = 0; sector < count; sector++) begin
      als_chan_write_sector(chan, 1, PREAMBLE_BITS, sector == miss1_sector ? BAD_MARK : SYNC_MARK,
                            data_bits, data_pattern);
      als_chan_write_sector(chan, 2, PREAMBLE_BITS, sector == miss2_sector ? BAD_MARK : SYNC_MARK,
                            data_bits, data_pattern);
    end
  endtask

  // full sectors back to back in one read, ending in the next preamble
  task automatic plan_full_sectors(int sectors);
    longint stop = 0;
    write_sectors(sectors + 1, SECTOR_DATA_BITS);
    stop = sector_start(sectors, SECTOR_DATA_BITS);
    if (als_chan_t2_instant(chan, stop) > real'(stop))
      stop = longint'(als_chan_t2_instant(chan, stop));
    stop = (stop + 128) & ~longint'(1);
    add_read(0, sectors, SECTOR_DATA_BITS, stop, 0);
  endtask

  // truncated reads separated by gap cycles with the gate low
  task automatic plan_short_reads(int reads, int data_bits, int gap_cycles);
    int written_bits = data_bits + 2 * gap_cycles - int'(READ_LEAD);
    write_sectors(reads + 1, written_bits);
    for (int read = 0; read < reads; read++)
      add_read(read, 1, written_bits, sector_start(read, written_bits
               ) + HEADER_SPAN + longint'(data_bits), 1);
  endtask

  // Full sectors up to the read-length limit in one read, then one-sector reads, each after a gap of
  // the minimum 200 cycles. Each track's preamble after a gap is lengthened so that 512 preamble bits
  // follow the next read's start on that track, since track 2 drifts against track 1.
  localparam int LIMIT_SECTORS = 16;
  localparam int LIMIT_READS = 3;
  localparam longint MIN_GAP_CYCLES = 200;
  localparam longint TAIL_BITS = 16;
  bit limit_test = 0;

  function automatic longint track2_index_at(real instant);
    real phase = als_chan_t2_instant(chan, 0);
    real period = als_chan_t2_instant(chan, 1) - phase;
    return longint'($ceil((instant - phase) / period));
  endfunction

  task automatic plan_limit_reads();
    longint next[2] = '{0, 0};
    longint start = READ_LEAD;
    int sector = 0;
    for (int read = 0; read < LIMIT_READS; read++) begin
      int count = read == 0 ? LIMIT_SECTORS : 1;
      longint stop;
      window_t window;
      for (int index = 0; index < count; index++, sector++) begin
        longint preamble[2];
        sector_t expected;
        preamble[0] = longint'(PREAMBLE_BITS);
        preamble[1] = longint'(PREAMBLE_BITS);
        // the sectors after a gap start 512 bits after the read's start on each track
        if (read > 0 && index == 0) begin
          preamble[0] = start + longint'(PREAMBLE_BITS) - next[0];
          preamble[1] = track2_index_at(real'(start)) + longint'(PREAMBLE_BITS) - next[1];
        end
        for (int track = 1; track <= 2; track++) begin
          als_chan_write_sector(chan, track, int'(preamble[track-1]), SYNC_MARK, SECTOR_DATA_BITS, CHAN_RANDOM);
          expected = '{
              first_bit: int'(next[track-1] + preamble[track-1]) + SYNC_BITS,
              count: SECTOR_DATA_BITS,
              tolerance: 0,
              read: reads_planned
          };
          if (track == 1) begin
            written1.sectors.push_back(expected);
            kd1.add_sector(chan, 1, expected.first_bit, SECTOR_DATA_BITS, reads_planned);
          end else begin
            written2.sectors.push_back(expected);
            kd2.add_sector(chan, 2, expected.first_bit, SECTOR_DATA_BITS, reads_planned);
          end
          next[track-1] += preamble[track-1] + longint'(SYNC_BITS) + longint'(SECTOR_DATA_BITS);
        end
      end

      // the read ends just after the later track's data field, then the gate stays low for the gap
      stop = next[0];
      if (longint'($ceil(als_chan_t2_instant(chan, next[1]))) > stop)
        stop = longint'($ceil(als_chan_t2_instant(chan, next[1])));
      stop = (stop + TAIL_BITS + 1) & ~longint'(1);
      window = '{start: start, stop: stop, read: reads_planned};
      windows.push_back(window);
      reads_planned++;
      start = stop + 2 * MIN_GAP_CYCLES;
    end

    // the preamble that the last read ends in
    for (int track = 1; track <= 2; track++)
      als_chan_write_sector(chan, track, PREAMBLE_BITS, SYNC_MARK, SECTOR_DATA_BITS, CHAN_RANDOM);
  endtask

  // apb
  task automatic apb_post(bit write, int addr, int unsigned data, bit model_check = 1,
                         int strobe = 'hF);
    apb_queue.push_back('{write: write, addr: addr, data: data, model_check: model_check, strobe: strobe});
    apb_issued++;
  endtask

  task automatic apb_drain();
    while (apb_completed < apb_issued) @(negedge clk);
  endtask

  task automatic apb_read(int addr, output int unsigned data, input bit model_check = 1);
    int id = apb_issued;
    apb_post(0, addr, 0, model_check);
    while (apb_completed <= id) @(negedge clk);
    data = apb_results[id].rdata;
  endtask

  task automatic apb_access(bit write, int addr, int unsigned data, output int unsigned rdata,
                            output bit error, input int strobe = 'hF);
    int id = apb_issued;
    apb_post(write, addr, data, 1, strobe);
    while (apb_completed <= id) @(negedge clk);
    rdata = apb_results[id].rdata;
    error = apb_results[id].error;
  endtask

  // offset-value lines of a bank file, 0 when it cannot be opened
  function automatic bit read_bank_file(string path, ref int unsigned entries[int]);
    int file = 0;
    int offset = 0;
    int unsigned value = 0;
    file = $fopen(path, "r");
    if (file == 0) return 0;
    while (!$feof(
        file
    )) begin
      string line;
      if ($fgets(line, file) == 0) break;
      if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
      if ($sscanf(line, "%h %h", offset, value) != 2) begin
        fail($sformatf("unparsed line in %s: %s", path, line));
        continue;
      end
      entries[offset] = value;
    end
    $fclose(file);
    if (entries.num() == 0) fail($sformatf("bank file %s holds no entries", path));
    return 1;
  endfunction

  // a bank file into bank 1
  task automatic load_bank_file(string path);
    int unsigned entries[int];
    if (!read_bank_file(path, entries)) begin
      fail($sformatf("cannot open bank file %s", path));
      conclude(0);
    end
    foreach (entries[offset]) begin
      int unsigned value = regs_bank_start(offset, entries[offset]);
      apb_post(1, BANK1_BASE + offset, value);
      loaded_bank[offset] = value;
    end
  endtask

  // an empty perceptron file name leaves the perceptron all zero, so pass 2 repeats pass 1
  task automatic load_bank();
    int unsigned status = 0;
    load_bank_file(bank_file);
    if (nn_bank_file != "") load_bank_file(nn_bank_file);
    if (latency_set) apb_post(1, REG_LATENCY, LATENCY[31:0]);
    apb_post(1, REG_CTRL, CTRL_SWAP);
    apb_drain();
    for (int poll = 0; poll < 64; poll++) begin
      apb_read(REG_STATUS, status);
      if ((status & 32'hC) == 32'h4) break;
    end
    if ((status & 32'hC) != 32'h4)
      fail($sformatf("bank 1 not active after the swap, status %08h", status));
  endtask

  function automatic longint cycle_of_index(longint index);
    return chan_origin + index / 2 - cycle_base;
  endfunction

  task automatic start_channel();
    chan_origin  = ticks + 16;
    chan_started = 1;
  endtask

  task automatic wait_reads_done();
    while (windows.size() != 0) @(negedge clk);
    while (cycle < last_read_end_cycle + DRAIN_CYCLES) @(negedge clk);
  endtask

  // counters and status at the end
  int unsigned end_sticky;
  int unsigned end_drop1;
  int unsigned end_drop2;
  int unsigned end_ends1;
  int unsigned end_ends2;
  int unsigned end_holds;

  task automatic read_end_registers();
    int unsigned value = 0;
    apb_read(REG_STATUS, value);
    apb_read(REG_STICKY, end_sticky, !overflow_test);
    for (int addr = REG_SATCNT1; addr < REG_DROPCNT1; addr += 4) apb_read(addr, value);
    apb_read(REG_DROPCNT1, end_drop1, !overflow_test);
    apb_read(REG_DROPCNT2, end_drop2, !overflow_test);
    apb_read(REG_ENDCNT1, end_ends1, !overflow_test);
    apb_read(REG_ENDCNT2, end_ends2, !overflow_test);
    apb_read(REG_HOLDCNT, end_holds);
    if (overflow_test) begin
      int model_error = 0;
      int unsigned expected = als_mdl_apb_read(model, REG_STICKY, model_error);
      int unsigned mask = als_mdl_apb_mask(model, REG_STICKY) & ~(STICKY_OVFL1 | STICKY_OVFL2);
      if (((end_sticky ^ expected) & mask) != 0)
        fail($sformatf("sticky %08h, model %08h under mask %08h", end_sticky, expected, mask));
    end
  endtask

  task automatic check_drop_rule(drop_check drops, int unsigned sticky_bit, int unsigned drop_count,
                                 int unsigned end_count);
    drops.align();
    drops.check_rule(stall_resume);
    if (drops.drops == 0)
      fail($sformatf("track %0d: the stall dropped no beat", drops.stream.track));
    if (drops.end_drops == 0)
      fail($sformatf("track %0d: the stall spanned no dropped sector end", drops.stream.track));
    if (drops.held == 0)
      fail($sformatf("track %0d: no held tlast beat was seen", drops.stream.track));
    if (longint'(drop_count) != drops.drops)
      fail($sformatf(
           "track %0d: DROPCNT %0d, dropped beats %0d", drops.stream.track, drop_count, drops.drops
           ));
    if (longint'(end_count) != drops.end_drops)
      fail($sformatf(
           "track %0d: ENDCNT %0d, sector ends dropped while held %0d",
           drops.stream.track,
           end_count,
           drops.end_drops
           ));
    if ((end_sticky & sticky_bit) == 0)
      fail($sformatf("track %0d: sticky overflow bit clear", drops.stream.track));
  endtask

  // pass-2 decisions at the ports and pass-1 decisions at the unit boundary against the twin's on the
  // same reads; the fixed-point and noise-cancellation targets apply to each track
  localparam real TWIN_TOLERANCE = 0.10;
  // SYNC_TOL 5, because on this channel the early decisions miss a mark with one in some sectors; the
  // preamble stays 11 bits away from the mark
  localparam int unsigned MEDIA_FRAME = 32'h5280_0040;
  localparam real RATIO_LIMIT = 0.75;

  // +bm_shift= and +warm_pen= set DET for a read and the twin alike, and +twin_windows runs the twin in
  // the detector windows with the warm-up penalty instead of over the whole read
  localparam int unsigned DET_RESET = 32'h003F_0408;
  int det_bm_shift = -1;
  int det_warm_pen = -1;
  bit twin_windows = 0;

  function automatic int unsigned det_value();
    int unsigned value = DET_RESET;
    if (det_bm_shift >= 0) value = value & ~32'hF00 | (det_bm_shift & 15) << 8;
    if (det_warm_pen >= 0) value = value & ~32'h3F_0000 | (det_warm_pen & 63) << 16;
    return value;
  endfunction

  task automatic check_ber();
    longint twin_bits[2] = '{0, 0};
    longint twin1[2] = '{0, 0};
    longint twin2[2] = '{0, 0};
    longint rtl_bits[2];
    longint rtl1[2];
    longint rtl2[2];
    string figures = "";
    rtl_bits = '{written1.bits, written2.bits};
    rtl1 = '{pass1.bit_errors[0], pass1.bit_errors[1]};
    rtl2 = '{written1.bit_errors, written2.bit_errors};
    foreach (read_plan[index]) begin
      chandle handle = twin_windows ?
          als_twin_chan_run_loop_windows(chan, int'(read_plan[index].start), int'(read_plan[index].stop),
                                         bank_file, nn_float_file) :
          als_twin_chan_run(chan, int'(read_plan[index].start), int'(read_plan[index].stop),
                            bank_file, nn_float_file);
      if (handle == null) begin
        fail($sformatf("the twin cannot run read %0d", index));
        return;
      end
      foreach (planned[sector])
      if (planned[sector].read == read_plan[index].read)
        for (int track = 1; track <= 2; track++) begin
          int errors = 0;
          int bits = als_twin_chan_errors(handle, track, 1, planned[sector].first_bit, planned[sector].count, errors);
          twin1[track-1] += longint'(errors);
          twin_bits[track-1] += longint'(bits);
          if (als_twin_chan_errors(handle, track, 2, planned[sector].first_bit, planned[sector].count, errors) != bits ||
              bits < 0)
            fail($sformatf("the twin counts no pass-2 bits in sector %0d", sector));
          twin2[track-1] += longint'(errors);
        end
      als_twin_chan_free(handle);
    end
    for (int track = 0; track < 2; track++) begin
      real twin_ber = real'(twin2[track]) / real'(twin_bits[track]);
      real rtl_ber = real'(rtl2[track]) / real'(rtl_bits[track]);
      figures = $sformatf(
          "%s track%0d bits=%0d pass1=%0d pass2=%0d twin_pass1=%0d twin_pass2=%0d ratio=%.3f twin_ratio=%.3f",
          figures,
          track + 1,
          rtl_bits[track],
          rtl1[track],
          rtl2[track],
          twin1[track],
          twin2[track],
          rtl1[track] != 0 ? real'(rtl2[track]) / real'(rtl1[track]) : 0.0,
          twin1[track] != 0 ? real'(twin2[track]) / real'(twin1[track]) : 0.0
      );
      if (twin_bits[track] != rtl_bits[track] || pass1.bits[track] != rtl_bits[track])
        fail($sformatf(
             "track %0d: %0d bits at the port, %0d after pass 1, %0d in the twin",
             track + 1,
             rtl_bits[track],
             pass1.bits[track],
             twin_bits[track]
             ));
      if (twin_band &&
          (rtl_ber > twin_ber * (1.0 + TWIN_TOLERANCE) || rtl_ber < twin_ber * (1.0 - TWIN_TOLERANCE)))
        fail($sformatf(
             "track %0d: pass-2 ber %.3e not within %.0f%% of the twin's %.3e",
             track + 1,
             rtl_ber,
             100 * TWIN_TOLERANCE,
             twin_ber
             ));
      if (real'(rtl2[track]) > RATIO_LIMIT * real'(rtl1[track]))
        fail($sformatf(
             "track %0d: pass-2 errors %0d above %.2f times the pass-1 errors %0d",
             track + 1,
             rtl2[track],
             RATIO_LIMIT,
             rtl1[track]
             ));
    end
    if (det_bm_shift >= 0 || det_warm_pen >= 0 || twin_windows)
      figures = $sformatf("%s det=%08h twin=%s", figures, det_value(), twin_windows ? "windows" : "whole");
    note = $sformatf("%s,%s", note, figures);
  endtask

  // final comparison and summary line
  task automatic conclude(bit complete);
    string verdict;
    string ber;
    string late;
    string extra;
    string counts;
    finished = 1;
    if (complete) begin
      als_mdl_flush(model);
      pop_model();
      compare_te();
      stream1.compare();
      stream2.compare();
      if (port_te.size() != 0 || model_te.size() != 0)
        fail(
            $sformatf(
            "te words left over: %0d at the port, %0d in the model", port_te.size(), model_te.size()
            ));
      stream1.finish();
      stream2.finish();
      pass1.finish();
      if (pass1.compared == 0) fail("no pass-1 step was compared");
      note = $sformatf("%s, %s model_closing=%0d model_tail=%0d model_formed=%0d model_overrun=%0d", note,
                       pass1.ends_text(), als_mdl_read_ends(model, 0), als_mdl_read_ends(model, 1),
                       als_mdl_read_ends(model, 2), als_mdl_read_ends(model, 3));
      if (written1.exact && pass1.bit_errors[0] + pass1.bit_errors[1] != 0)
        fail($sformatf(
             "pass 1 decides %0d and %0d bits wrong at zero noise", pass1.bit_errors[0], pass1.bit_errors[1]
             ));
      if (ber_test) check_ber();
      // all-zero weights give zero estimates, so pass 2 repeats the decisions of pass 1
      if (nn_bank_file == "" &&
          (pass1.bit_errors[0] != written1.bit_errors || pass1.bit_errors[1] != written2.bit_errors))
        fail($sformatf(
             "zero perceptron: pass 1 decides %0d and %0d bits wrong, the ports %0d and %0d",
             pass1.bit_errors[0],
             pass1.bit_errors[1],
             written1.bit_errors,
             written2.bit_errors
             ));
      if (overflow_test) begin
        check_drop_rule(drops1, STICKY_OVFL1, end_drop1, end_ends1);
        check_drop_rule(drops2, STICKY_OVFL2, end_drop2, end_ends2);
      end
      if (test_name == "zero_noise_offset" && slips1 + slips2 == 0) fail("no slip step in the run");
      if (swap_test) check_swap_banks();
      if (slip_steps != null && !limit_test) check_slip_steps();
      if (limit_test) check_limit_reads();
      slip_conclude();
      if (reset_read >= 0 && resets != regs_resets())
        fail($sformatf("%0d resets, expected %0d", resets, regs_resets()));
      if (te_compared == 0) fail("no te word was compared");
      if (traffic_test) begin
        if (stream1.compared == 0 || stream2.compared == 0) fail("a stream delivered no beat");
        if (kd_beats1 == 0 || kd_beats2 == 0) fail("no known-data beat was accepted on a track");
      end
    end else begin
      fail("test did not complete");
    end
    verdict = error_count == 0 ? "PASS" : "FAIL";
    ber = check_written ? $sformatf(
        " bits=%0d/%0d biterr=%0d/%0d ber=%.2e/%.2e",
        written1.bits,
        written2.bits,
        written1.bit_errors,
        written2.bit_errors,
        written1.bits != 0 ? real'(written1.bit_errors) / real'(written1.bits) : 0.0,
        written2.bits != 0 ? real'(written2.bit_errors) / real'(written2.bits) : 0.0
    ) : " bits=unchecked";
    late = stream1.late_bound && stream2.late_bound ?
        $sformatf("%0d/%0d", stream1.late_max, stream2.late_max) : "unbounded";
    extra = "";
    if (reset_read >= 0)
      extra = $sformatf(" reset_at=%0d unchecked_at_reset=%0d", reset_at, unchecked_at_reset);
    if (overflow_test)
      extra = $sformatf(
          " dropped=%0d/%0d end_dropped=%0d/%0d held=%0d/%0d runs=%0d/%0d",
          drops1.drops,
          drops2.drops,
          drops1.end_drops,
          drops2.end_drops,
          drops1.held,
          drops2.held,
          drops1.runs,
          drops2.runs
      );
    counts = $sformatf(
        "seed=%0d cycles=%0d reads=%0d beats=%0d/%0d timed=%0d/%0d late_max=%s te=%0d te_delay=%0d",
        seed,
        cycle,
        reads_started,
        stream1.compared,
        stream2.compared,
        stream1.timed,
        stream2.timed,
        late,
        te_compared,
        te_delay
    );
    $display("SUMMARY %s %s %s pass1_steps=%0d steps=%0d slips=%0d/%0d apb=%0d/%0d kd=%0d/%0d%s%s%s%s errors=%0d (%s)",
             verdict, test_name, counts, pass1.compared, steps, slips1, slips2, apb_writes, apb_reads, kd_beats1,
             kd_beats2, ber, extra, alltrans_summary(), late_summary(), error_count, note);
    if (error_count != 0) $fatal(1, "%s failed with %0d errors", test_name, error_count);
    $finish;
  endtask

  // tests
  task automatic setup_common();
    chan = als_chan_create(seed);
    model = als_mdl_create();
    gen = new(longint'(seed) * 7 + 1);
    sink1 = new(longint'(seed) * 7 + 2);
    sink2 = new(longint'(seed) * 7 + 3);
    kd1 = new(longint'(seed) * 7 + 4);
    kd2 = new(longint'(seed) * 7 + 5);
    written1 = new(chan, 1);
    written2 = new(chan, 2);
    stream1 = new(1);
    stream2 = new(2);
    pass1 = new(chan);
    check_written = 1;
  endtask

  task automatic configure_test();
    case (test_name)
      "zero_noise": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 0.0);
        plan_full_sectors(2);
        note = "two full sectors back to back";
      end
      "zero_noise_offset": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        plan_full_sectors(2);
        note = "two full sectors back to back at +2e-4";
      end
      "random_noise": begin
        als_chan_set(chan, "t2_offset", 2.0e-4);
        plan_full_sectors(1);
        note = "one full sector, default noise at +2e-4";
      end
      "backpressure": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        plan_short_reads(2, 4000, 200);
        sink1.mode = SINK_RANDOM;
        sink1.ready_permille = 980;
        sink2.mode = SINK_BURST;
        sink2.on_min = 100;
        sink2.on_max = 300;
        sink2.off_min = 1;
        sink2.off_max = 6;
        kd1.gap_permille = 30;
        kd2.gap_permille = 30;
        note = "two reads truncated after 4000 data bits";
      end
      "overflow": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        plan_short_reads(4, 3000, 200);
        overflow_test = 1;
        check_written = 0;
        note = "four reads truncated after 3000 data bits, written-bit check off because beats are dropped";
      end
      "reset_traffic": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        // the bank is written again after the reset, which with the perceptron takes about 1,400 cycles,
        // so the reads are 1,600 cycles apart to let it finish before the next read
        plan_short_reads(3, 4000, 1600);
        reset_read = 0;
        note = "reset in the data of the first of three reads truncated after 4000 data bits";
      end
      "reads": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        plan_short_reads(4, 2000, 200);
        kd1.gap_permille = 30;
        kd2.gap_permille = 30;
        note = "four reads truncated after 2000 data bits";
      end
      "lms_dd": begin
        als_chan_set(chan, "t2_offset", 5.0e-4);
        plan_full_sectors(2);
        ctrl_mode = CTRL_LMS_EN;
        noisy_channel = 1;
        note = "decision-directed lms over two full sectors, default noise at +5e-4";
      end
      "lms_kd_miss": begin
        als_chan_set(chan, "t2_offset", 2.0e-4);
        known1 = new(chan, 1);
        known2 = new(chan, 2);
        miss1_sector = 1;
        plan_full_sectors(3);
        ctrl_mode = CTRL_LMS_EN | CTRL_LMS_KD;
        noisy_channel = 1;
        note = "known-data lms over three full sectors, track 1 misses the second mark, default noise";
      end
      "kd_underrun": begin
        als_chan_set(chan, "t2_offset", 2.0e-4);
        known1 = new(chan, 1);
        known2 = new(chan, 2);
        plan_full_sectors(2);
        ctrl_mode = CTRL_LMS_EN | CTRL_LMS_KD;
        noisy_channel = 1;
        note = "known-data lms over two full sectors, track-2 known data stalled mid-sector, default noise";
      end
      "ber_short", "ber_26", "ber_28", "ber_30": begin
        ber_snr = test_name == "ber_26" ? 26.0 : test_name == "ber_28" ? 28.0 : 30.0;
        als_twin_media_channel(chan, ber_snr);
        plan_full_sectors(test_name == "ber_short" ? 2 : 6);
        ber_test = 1;
        // the 10% band is a figure over 200,000 bits per track, so two sectors only report the twin's
        twin_band = test_name != "ber_short";
        noisy_channel = 1;
        note = $sformatf("%0d full sectors of the media-noise channel at %.0f dB",
                         test_name == "ber_short" ? 2 : 6, ber_snr);
      end
      "zero_bank": begin
        als_chan_set(chan, "t2_offset", 2.0e-4);
        plan_full_sectors(1);
        nn_bank_file = "";
        noisy_channel = 1;
        note = "one full sector, default noise at +2e-4, all-zero perceptron";
      end
      "swap_skew": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", -5.0e-4);
        plan_full_sectors(SWAP_SECTORS);
        banks1 = new(1);
        banks2 = new(2);
        swap_test = 1;
        note = "three full sectors at -5e-4, swaps in the first data field and in the skew after the second";
      end
      "slip_pairing_pos", "slip_pairing_neg": begin
        bit positive = test_name == "slip_pairing_pos";
        real slip_phase;
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "xtalk", 0.25);
        als_chan_set(chan, "t2_offset", positive ? 5.0e-4 : -5.0e-4);
        slip_phase = positive ? SLIP_PHASE_POS : SLIP_PHASE_NEG;
        void'($value$plusargs("slip_phase=%f", slip_phase));
        als_chan_set(chan, "t2_phase", slip_phase);
        bank_file = XTALK_BANK;
        plan_full_sectors(2);
        slip_steps = new();
        slip_kind = positive ? 1 : 2;
        lock_threshold = XTALK_LOCK_THR;
        note = $sformatf(
            "two full sectors at %s5e-4 with strong cross taps, phase %.4f", positive ? "+" : "-",
            slip_phase);
      end
      "reads_limit": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 5.0e-4);
        plan_limit_reads();
        slip_steps = new();
        slip_kind = 1;
        limit_test = 1;
        note = $sformatf(
            "%0d full sectors in one read at +5e-4, then %0d one-sector reads after gaps of %0d cycles",
            LIMIT_SECTORS,
            LIMIT_READS - 1,
            MIN_GAP_CYCLES
        );
      end
      "wrap_parked": begin
        als_chan_set(chan, "t2_offset", 0.0);
        als_chan_set(chan, "t2_phase", 0.0);
        plan_full_sectors(1);
        slip_steps = new();
        noisy_channel = 1;
        note = "one full sector, default noise, zero offset with track 2 on the wrap boundary";
      end
      "sat_counts", "sat_deep": begin
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        als_chan_set(chan, "gain", test_name == "sat_deep" ? SAT_DEEP_GAIN : SAT_GAIN);
        plan_short_reads(1, 2000, 200);
        note = "one read truncated after 2000 data bits with the reader gain into the adc limits";
      end
      "regs": begin
        window_t window;
        als_chan_set(chan, "noiseless", 1.0);
        als_chan_set(chan, "t2_offset", 2.0e-4);
        write_sectors(2, 4000);
        window.start = READ_LEAD;
        window.stop = HEADER_SPAN + 2000;
        window.read = reads_planned;
        windows.push_back(window);
        reads_planned++;
        traffic_test = 0;
        note = "reset values, apb errors, w1c and wc after a read that misses both marks";
      end
      default: begin
        bit known;
        regs_configure(known);
        if (!known) slip_configure(known);
        if (!known) configure_more(known);
        if (!known) kd_configure(known);
        if (!known) configure_alltrans(known);
        if (!known) configure_late(known);
        if (!known) configure_loop(known);
        if (!known) configure_csr(known);
        if (!known) miss_configure(known);
        if (!known) miss2_configure(known);
        if (!known) hold_configure(known);
        if (!known) begin
          fail($sformatf("unknown test %s", test_name));
          conclude(0);
        end
      end
    endcase
    stream1.late_bound = sink1.mode == SINK_ALWAYS && !overflow_test;
    stream2.late_bound = sink2.mode == SINK_ALWAYS && !overflow_test;
    if (check_written) begin
      written1.exact  = test_name != "random_noise" && !noisy_channel;
      written2.exact  = written1.exact;
      stream1.written = written1;
      stream2.written = written2;
    end
    slip_after_configure();
  endtask

  task automatic check_slip_steps();
    int other = 3 - slip_kind;
    // At zero offset the true relative phase never wraps. The loop starts half a bit away from a phase on
    // the boundary, so acquisition may settle on either side of it with one slip, and no other is allowed.
    if (slip_kind == 0) begin
      if (slip_steps.data_slips[1] + slip_steps.data_slips[2] != 0 ||
          slip_steps.slips[1] + slip_steps.slips[2] > 1)
        fail($sformatf(
             "%0d track-2 and %0d track-1 slips at zero offset, %0d and %0d in data",
             slip_steps.slips[1],
             slip_steps.slips[2],
             slip_steps.data_slips[1],
             slip_steps.data_slips[2]
             ));
      note = $sformatf(
          "%s, %0d slips in acquisition, %0d in data",
          note,
          slip_steps.slips[1] + slip_steps.slips[2] - slip_steps.data_slips[1] - slip_steps.data_slips[2],
          slip_steps.data_slips[1] + slip_steps.data_slips[2]
      );
      return;
    end
    if (slip_steps.slips[slip_kind] < SLIPS_MIN)
      fail($sformatf(
           "%0d slips of kind %0d, expected at least %0d", slip_steps.slips[slip_kind], slip_kind, SLIPS_MIN));
    if (slip_steps.slips[other] != 0)
      fail($sformatf("%0d slips of kind %0d against the offset", slip_steps.slips[other], other));
    if (slip_steps.mid_window[slip_kind] == 0)
      fail($sformatf(
           "no data slip at steps %0d to %0d of a window", slip_steps.window_from, slip_steps.window_to - 1));
    if (slip_steps.on_last[slip_kind] == 0)
      fail($sformatf(
           "no slip on the last bit of a sector, the nearest data slip is %0d bits before one",
           slip_steps.before_last[slip_kind]));
    note = $sformatf(
        "%s, %0d slips of kind %0d, %0d in data, %0d mid-window, %0d on a sector's last bit",
        note,
        slip_steps.slips[slip_kind],
        slip_kind,
        slip_steps.data_slips[slip_kind],
        slip_steps.mid_window[slip_kind],
        slip_steps.on_last[slip_kind]
    );
  endtask

  // within the read-length limit no beat is late and the step fifo never overruns
  task automatic check_limit_reads();
    int unsigned late_overrun = 32'h380;
    if (reads_started != longint'(LIMIT_READS))
      fail($sformatf("%0d reads started, expected %0d", reads_started, LIMIT_READS));
    if ((end_sticky & late_overrun) != 0)
      fail($sformatf("sticky %08h has a late or overrun bit within the read-length limit", end_sticky));
    note = $sformatf("%s, %0d track-2 slips, %0d track-1 slips", note, slip_steps.slips[1], slip_steps.slips[2]);
  endtask

  // the stall ends long before the next sector's first known-data beat is needed
  localparam longint KD_STALL_CYCLES = 150;

  task automatic plan_kd_stall();
    longint from;
    from = cycle_of_index(sector_start(0, SECTOR_DATA_BITS) + HEADER_SPAN + longint'(SECTOR_DATA_BITS) / 2);
    kd2.stall_from = from;
    kd2.stall_to = from + KD_STALL_CYCLES;
  endtask

  function automatic int unsigned sign_extend10(int unsigned value);
    return (value & 32'h200) != 0 ? value | 32'hFFFF_FC00 : value & 32'h3FF;
  endfunction

  // active bank after lms, against the model and the loaded values
  task automatic check_lms_bank();
    int unsigned status = 0;
    int unsigned value = 0;
    int bank = 0;
    int defined = 0;
    int changed = 0;
    apb_read(REG_STATUS, status);
    bank = int'((status >> 2) & 1);
    if (bank != lms_bank_expected())
      fail($sformatf("bank %0d active at the end, expected bank %0d", bank, lms_bank_expected()));
    for (int index = 0; index < FIR_COEFFICIENTS; index++) begin
      int filter = index / 12;
      int tap = index % 12;
      int addr = als_regs_bank_coef(bank, filter, tap);
      int unsigned start = loaded_bank.exists(4 * index) ? sign_extend10(loaded_bank[4*index]) : 0;
      bit frozen = (filter == 0 || filter == 3) && (tap == 5 || tap == 6);
      if (als_mdl_apb_mask(model, addr) == 32'hFFFF_FFFF) defined++;
      apb_read(addr, value);
      if (frozen && value != start)
        fail($sformatf(
             "filter %0d tap %0d reads %08h after lms, loaded %08h", filter, tap, value, start));
      if (!frozen && value != start) changed++;
    end
    if (defined == 0) fail("the model defines no coefficient read of the active bank");
    if (changed == 0 && lms_adapts) fail("lms changed no coefficient");
    if (changed != 0 && !lms_adapts) fail($sformatf("lms changed %0d coefficients without valid known data", changed));
    note = $sformatf("%s, %0d coefficients compared, %0d adapted", note, defined, changed);
  endtask

  // known bits of every delivered sector, all valid and equal to the written bits
  task automatic check_known_full(known_check known, int sector);
    int count = known.valid_of(sector);
    if (count != SECTOR_DATA_BITS || known.wrong_of(sector) != 0)
      fail($sformatf(
           "track %0d: sector %0d has %0d valid known bits, %0d of them wrong",
           known.track,
           sector,
           count,
           known.wrong_of(sector)
           ));
  endtask

  task automatic check_known_sectors(known_check known, int sectors);
    if (known.valid.size() != sectors || known.outside != 0)
      fail($sformatf(
           "track %0d: model steps hold %0d data fields and %0d bits outside them, expected %0d",
           known.track,
           known.valid.size(),
           known.outside,
           sectors
           ));
  endtask

  task automatic check_kd_miss();
    int unsigned count = 0;
    check_known_sectors(known1, 2);
    check_known_sectors(known2, 3);
    for (int sector = 0; sector < 2; sector++) check_known_full(known1, sector);
    for (int sector = 0; sector < 3; sector++) check_known_full(known2, sector);
    if ((end_sticky & als_regs_sticky_miss(1)) == 0) fail("sticky MISS1 clear after the missed mark");
    if ((end_sticky & als_regs_sticky_miss(2)) != 0) fail("sticky MISS2 set without a miss");
    apb_read(REG_MISSCNT1, count);
    if (count != 1) fail($sformatf("MISSCNT1 %0d, expected 1", count));
    apb_read(REG_MISSCNT2, count);
    if (count != 0) fail($sformatf("MISSCNT2 %0d, expected 0", count));
  endtask

  task automatic check_kd_underrun();
    check_known_sectors(known1, 2);
    check_known_sectors(known2, 2);
    for (int sector = 0; sector < 2; sector++) check_known_full(known1, sector);
    check_known_full(known2, 1);
    if (known2.valid_of(0) == 0 || known2.valid_of(0) >= SECTOR_DATA_BITS || known2.wrong_of(0) != 0 ||
        known2.last_valid[0] != known2.valid[0] - 1)
      fail($sformatf(
           "track 2: underrun sector has %0d valid known bits ending at bit %0d, %0d wrong",
           known2.valid_of(0),
           known2.last_valid.size() != 0 ? known2.last_valid[0] : -1,
           known2.wrong_of(0)
           ));
    if ((end_sticky & als_regs_sticky_under(2)) == 0) fail("sticky UNDER2 clear after the stall");
    if ((end_sticky & als_regs_sticky_under(1)) != 0) fail("sticky UNDER1 set without an underrun");
    note = $sformatf("%s, %0d known bits valid before the underrun", note, known2.valid_of(0));
  endtask

  // register checks
  function automatic bit bank_entry(int index, output int offset);
    if (index < FIR_COEFFICIENTS) offset = 4 * index;
    else if (index < FIR_COEFFICIENTS + 2) offset = 'h100 + 4 * (index - FIR_COEFFICIENTS);
    else if (index < FIR_COEFFICIENTS + 2 + 368) offset = 'h400 + 4 * (index - FIR_COEFFICIENTS - 2);
    else if (index < FIR_COEFFICIENTS + 2 + 368 + 34)
      offset = 'hA00 + 4 * (index - FIR_COEFFICIENTS - 2 - 368);
    else if (index == FIR_COEFFICIENTS + 2 + 368 + 34) offset = 'hB00;
    else return 0;
    return 1;
  endfunction

  task automatic check_reset_values(string when);
    int unsigned value = 0;
    int offset = 0;
    for (int index = 0; index < als_regs_count(); index++) begin
      apb_read(als_regs_offset(index), value);
      if (value != als_regs_reset(index))
        fail($sformatf(
             "%s: %s reads %08h, reset value %08h", when, als_regs_name(index), value, als_regs_reset(index)
             ));
    end
    for (int bank = 0; bank < 2; bank++)
      for (int index = 0; bank_entry(index, offset); index++) begin
        apb_read((bank != 0 ? BANK1_BASE : BANK0_BASE) + offset, value);
        if (value != 0) fail($sformatf("%s: bank %0d offset %03h reads %08h", when, bank, offset, value));
      end
  endtask

  task automatic probe(bit write, int addr, int unsigned data, bit expected_error,
                       int unsigned expected_data = 0, int strobe = 'hF);
    int unsigned value = 0;
    bit error = 0;
    if (write && als_mdl_apb_write_strb_err(model, addr, strobe) != int'(expected_error))
      fail($sformatf(
           "model write error %0d at %04h with strobes %01h",
           als_mdl_apb_write_strb_err(model, addr, strobe),
           addr,
           strobe
           ));
    apb_access(write, addr, data, value, error, strobe);
    if (error != expected_error)
      fail($sformatf(
           "apb %s %04h strobes %01h pslverr %0b, expected %0b",
           write ? "write" : "read",
           addr,
           strobe,
           error,
           expected_error
           ));
    if (!write && value != expected_data)
      fail($sformatf("apb read %04h returns %08h, expected %08h", addr, value, expected_data));
  endtask

  // a write with a strobe low is refused, and the word it aims at, or one it could alias to, is unchanged
  int partial_writes = 0;

  task automatic probe_partial(int addr, int unsigned data, int strobe, int check_addr);
    int unsigned earlier = 0;
    int unsigned later = 0;
    bit error = 0;
    apb_access(0, check_addr, 0, earlier, error);
    probe(1, addr, data, 1, 0, strobe);
    apb_access(0, check_addr, 0, later, error);
    if (later != earlier)
      fail($sformatf(
           "%04h reads %08h after a write to %04h with strobes %01h, %08h before",
           check_addr,
           later,
           addr,
           strobe,
           earlier
           ));
    partial_writes++;
  endtask

  task automatic check_access_errors();
    int unmapped[] = '{'h0068, 'h00FC, 'h0FFC, 'h10C0, 'h1108, 'h13FC, 'h19C0, 'h1A88, 'h1FFC,
                       'h20C0, 'h2108, 'h29C0, 'h2A88, 'h2FFC, 'h3000, 'h7FFC};
    int capture_error = 0;

    // reads
    foreach (unmapped[index]) probe(0, unmapped[index], 0, 1);
    // no capture has been made, so the model refuses capture reads unless it was built without capture
    void'(als_mdl_apb_read(model, CAPTURE_BASE, capture_error));
    probe(0, CAPTURE_BASE, 0, capture_error != 0);
    probe(0, 'hFFFC, 0, capture_error != 0);
    probe(0, REG_ID + 3, 0, 0, als_regs_reset(0));

    // writes with an error, bank 0 being active
    foreach (unmapped[index]) probe(1, unmapped[index], 32'h155, 1);
    probe(1, BANK0_BASE, 32'h155, 1);
    probe(1, BANK0_BASE + 4 * 47, 32'h3FF, 1);
    probe(1, BANK0_BASE + 'h100, 32'h0102_0304, 1);
    probe(1, BANK0_BASE + 'h400, 32'h7F, 1);
    probe(1, BANK0_BASE + 'hA00, 32'h7F, 1);
    probe(1, CAPTURE_BASE, 32'h1, 1);
    probe(1, 'hFFFC, 32'h1, 1);

    // partial writes to registers, a free bank and unmapped words
    probe_partial(REG_LATENCY, 32'h155, 'b0011, REG_LATENCY);
    probe_partial(REG_SYNC1, 32'h0, 'b1110, REG_SYNC1);
    probe_partial(REG_LOOP, 32'h0, 'b0000, REG_LOOP);
    probe_partial(REG_GEAR, 32'hFFFF_FFFF, 'b1100, REG_GEAR);
    probe_partial(REG_CTRL, CTRL_SWAP | CTRL_LMS_EN, 'b0001, REG_CTRL);
    probe_partial(BANK1_BASE + 4 * 3, 32'h155, 'b0011, BANK1_BASE + 4 * 3);
    probe_partial(BANK1_BASE + 'h104, 32'h0F0F_0F0F, 'b1000, BANK1_BASE + 'h104);
    probe_partial(BANK1_BASE + 'h400, 32'h7F, 'b1110, BANK1_BASE + 'h400);
    probe_partial(REG_TONE, 32'h0, 'b0111, REG_TONE);
    probe_partial('h0068, 32'hFFFF_FFFF, 'b0111, REG_LOCK);
    probe_partial(REG_BURST, 32'h0, 'b1110, REG_BURST);
    probe_partial(BANK1_BASE + 'h108, 32'h7F7F_7F7F, 'b1011, BANK1_BASE + 'h104);

    // read-only registers take a write without an error
    probe(1, REG_ID, 32'h0, 0);
    probe(1, REG_STATUS, 32'hFFFF_FFFF, 0);
    probe(1, als_regs_cappos(), 32'h3F, 0);
    check_reset_values("after error writes");

    // a free bank takes writes and reads back sign-extended
    probe(1, BANK1_BASE, 32'h3FF, 0);
    probe(0, BANK1_BASE, 0, 0, 32'hFFFF_FFFF);
    probe(1, BANK1_BASE + 4, 32'hFFFF_F200, 0);
    probe(0, BANK1_BASE + 4, 0, 0, 32'hFFFF_FE00);
    probe(1, BANK1_BASE + 'h400, 32'h180, 0);
    probe(0, BANK1_BASE + 'h400, 0, 0, 32'hFFFF_FF80);
    probe(1, BANK1_BASE + 'hA00, 32'h7F, 0);
    probe(0, BANK1_BASE + 'hA00, 0, 0, 32'h7F);
    probe(1, BANK1_BASE, 32'h0, 0);
    probe(1, BANK1_BASE + 4, 32'h0, 0);
    probe(1, BANK1_BASE + 'h400, 32'h0, 0);
    probe(1, BANK1_BASE + 'hA00, 32'h0, 0);
  endtask

  // sticky bits and counters left by the read, then cleared
  task automatic check_clears();
    int unsigned both = als_regs_sticky_miss(1) | als_regs_sticky_miss(2);
    if ((end_sticky & both) != both)
      fail($sformatf("sticky %08h after two missed marks", end_sticky));
    probe(0, REG_MISSCNT1, 0, 0, 1);
    probe(0, REG_MISSCNT2, 0, 0, 1);
    probe_partial(REG_STICKY, both, 'b0001, REG_STICKY);
    probe_partial(REG_MISSCNT1, 32'h0, 'b1100, REG_MISSCNT1);
    probe_partial(BANK0_BASE + 4 * 5, 32'h3FF, 'b0001, BANK0_BASE + 4 * 5);
    probe(0, REG_MISSCNT1, 0, 0, 1);
    probe(1, REG_STICKY, als_regs_sticky_miss(1), 0);
    probe(0, REG_STICKY, 0, 0, end_sticky & ~als_regs_sticky_miss(1));
    probe(1, REG_STICKY, 0, 0);
    probe(0, REG_STICKY, 0, 0, end_sticky & ~als_regs_sticky_miss(1));
    probe(1, REG_MISSCNT1, 32'h1234, 0);
    probe(0, REG_MISSCNT1, 0, 0, 0);
    probe(0, REG_MISSCNT2, 0, 0, 1);
    probe(1, REG_MISSCNT2, 32'h0, 0);
    probe(0, REG_MISSCNT2, 0, 0, 0);
  endtask

  // saturation counters kept by a write to the other counter, cleared by their own
  task automatic check_sat_clears();
    int unsigned count1 = 0;
    int unsigned count2 = 0;
    int model_error = 0;
    if ((als_mdl_apb_mask(model, REG_SATCNT1) & 32'hFFFF) != 32'hFFFF ||
        (als_mdl_apb_mask(model, REG_SATCNT2) & 32'hFFFF) != 32'hFFFF)
      fail("the model leaves a saturation count open after the read");
    count1 = als_mdl_apb_read(model, REG_SATCNT1, model_error);
    count2 = als_mdl_apb_read(model, REG_SATCNT2, model_error);
    if (count1 == 0 || count2 == 0)
      fail($sformatf("saturated samples counted by the model: %0d and %0d", count1, count2));
    probe(0, REG_SATCNT1, 0, 0, count1);
    probe(0, REG_SATCNT2, 0, 0, count2);
    probe(1, REG_SATCNT2, 32'h5A5A, 0);
    probe(0, REG_SATCNT1, 0, 0, count1);
    probe(0, REG_SATCNT2, 0, 0, 0);
    probe(1, REG_SATCNT1, 32'h0, 0);
    probe(0, REG_SATCNT1, 0, 0, 0);
    probe(0, REG_SATCNT2, 0, 0, 0);
    note = $sformatf("%s, %0d and %0d saturated samples counted", note, count1, count2);
  endtask

  // stall both sinks from the middle of the first read's delivery to the middle of the third's
  task automatic plan_stall();
    longint from;
    longint to;
    from = cycle_of_index((windows[0].start + windows[0].stop) / 2) + LATENCY;
    to = cycle_of_index((windows[2].start + windows[2].stop) / 2) + LATENCY + 200;
    sink1.stall_from = from;
    sink1.stall_to = to;
    sink2.stall_from = from;
    sink2.stall_to = to;
    stall_resume = to;
    stream1.align_mode = 1;
    stream2.align_mode = 1;
    drops1 = new(stream1);
    drops2 = new(stream2);
  endtask

  // bank swaps against the skew between the tracks' data fields
  int sector_bank[SWAP_SECTORS] = '{1, 0, 1};
  longint swap_written[$];
  longint swap_seen[$];

  function automatic int bank_state(int unsigned status, int bank);
    return int'((status >> (4 + 2 * bank)) & 3);
  endfunction

  task automatic wait_bank_free(int bank);
    int unsigned status = 0;
    for (int poll = 0; poll < 64; poll++) begin
      apb_read(REG_STATUS, status);
      if (bank_state(status, bank) == BANK_FREE) return;
    end
    fail($sformatf("bank %0d never free, status %08h", bank, status));
  endtask

  // bank 0 takes the loaded coefficients with every own target tap one lsb higher, so the banks'
  // branch metrics differ and a swap in the wrong cycle changes the llrs
  task automatic load_bank0_skewed();
    if (!loaded_bank.exists('h100)) fail("the loaded bank has no own target");
    foreach (loaded_bank[offset]) begin
      int unsigned value = loaded_bank[offset];
      if (offset == 'h100) for (int tap = 0; tap < 4; tap++) value[8*tap+:8] = value[8*tap+:8] + 8'd1;
      value = regs_bank0_value(offset, value);
      apb_post(1, BANK0_BASE + offset, value);
    end
    apb_drain();
  endtask

  // swap written in intake cycle at, then status polled until the old bank is free
  task automatic swap_at(longint at, int new_bank);
    int unsigned status = 0;
    int old_bank = 1 - new_bank;
    bit pending_seen = 0;
    bit draining_seen = 0;
    bit free_seen = 0;
    longint limit = at + SWAP_WAIT_CYCLES;
    if (cycle > at - 3) fail($sformatf("swap due at cycle %0d requested late at cycle %0d", at, cycle));
    while (cycle < at - 3) @(negedge clk);
    apb_post(1, REG_CTRL, CTRL_SWAP);
    apb_drain();
    swap_written.push_back(write_done_cycle);
    if (write_done_cycle != at)
      fail($sformatf("swap written in cycle %0d, planned for %0d", write_done_cycle, at));

    // the first read follows the write at once, because the second swap can apply within 30 cycles
    while (!free_seen && cycle < limit) begin
      apb_read(REG_STATUS, status);
      if (((status >> 2) & 1) != new_bank) begin
        if ((status & 8) != 0) pending_seen = 1;
        repeat (STATUS_POLL_CYCLES) @(negedge clk);
        continue;
      end
      if (swap_seen.size() < swap_written.size()) swap_seen.push_back(cycle);
      if ((status & 8) != 0) fail($sformatf("swap still pending with bank %0d active", new_bank));
      if (bank_state(status, new_bank) != BANK_ACTIVE)
        fail($sformatf("bank %0d active in status %08h without its active state", new_bank, status));
      case (bank_state(status, old_bank))
        BANK_DRAINING: begin
          draining_seen = 1;
          regs_draining_probe(old_bank);
        end
        BANK_FREE: free_seen = 1;
        default: fail($sformatf("bank %0d in state %0d after the swap", old_bank, bank_state(status, old_bank)));
      endcase
      if (!free_seen) repeat (STATUS_POLL_CYCLES) @(negedge clk);
    end
    if (!pending_seen) fail($sformatf("swap to bank %0d never seen pending", new_bank));
    if (!draining_seen) fail($sformatf("bank %0d never seen draining after the swap", old_bank));
    if (!free_seen) fail($sformatf("bank %0d not free %0d cycles after the swap", old_bank, SWAP_WAIT_CYCLES));
  endtask

  function automatic longint data_end(int sector);
    return sector_start(sector, SECTOR_DATA_BITS) + HEADER_SPAN + longint'(SECTOR_DATA_BITS);
  endfunction

  task automatic run_swaps();
    longint track1_end;
    longint track2_end;

    // in the middle of track 1's first data field
    swap_at(cycle_of_index(sector_start(0, SECTOR_DATA_BITS) + HEADER_SPAN + longint'(SECTOR_DATA_BITS) / 2), 0);

    // between the ends of the two tracks' second data fields
    track1_end = cycle_of_index(data_end(1));
    track2_end = cycle_of_index(longint'($ceil(als_chan_t2_instant(chan, data_end(1)))));
    if (track2_end - track1_end < MIN_SKEW_CYCLES)
      fail($sformatf("track 2's data field ends %0d cycles after track 1's", track2_end - track1_end));
    swap_at((track1_end + track2_end) / 2, 1);
    note = $sformatf(
        "%s, swaps written in cycles %0d and %0d and seen from %0d and %0d, second data fields end in %0d and %0d",
        note,
        swap_written[0],
        swap_written[1],
        swap_seen.size() > 0 ? swap_seen[0] : -1,
        swap_seen.size() > 1 ? swap_seen[1] : -1,
        track1_end,
        track2_end
    );
  endtask

  // every data field of the model's steps on one bank, the one in use when the field began
  task automatic check_bank_fields(bank_check banks);
    if (banks.bank.size() != SWAP_SECTORS || banks.outside != 0) begin
      fail($sformatf(
           "track %0d: model steps hold %0d data fields and %0d steps outside them, expected %0d",
           banks.track,
           banks.bank.size(),
           banks.outside,
           SWAP_SECTORS
           ));
      return;
    end
    for (int sector = 0; sector < SWAP_SECTORS; sector++)
      if (banks.bank[sector] != sector_bank[sector] || banks.mixed[sector] != 0 ||
          banks.bits[sector] != SECTOR_DATA_BITS)
        fail($sformatf(
             "track %0d: sector %0d has %0d data steps on bank %0d with %0d on the other, expected bank %0d",
             banks.track,
             sector,
             banks.bits[sector],
             banks.bank[sector],
             banks.mixed[sector],
             sector_bank[sector]
             ));
  endtask

  task automatic check_swap_banks();
    if (swap_written.size() != 2) fail($sformatf("%0d swaps written, expected 2", swap_written.size()));
    check_bank_fields(banks1);
    check_bank_fields(banks2);
  endtask

  `include "als_top_regs.svh"
  `include "als_top_slip.svh"
  `include "dv/tb/top/als_top_more.svh"
  `include "als_top_kd.svh"
  `include "als_top_alltrans.svh"
  `include "als_top_late.svh"
  `include "als_top_loop.svh"
  `include "als_top_csr.svh"
  `include "als_top_miss.svh"
  `include "als_top_miss2.svh"
  `include "als_top_hold.svh"

  initial begin
    static int unsigned value = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "zero_noise";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("budget=%d", budget)) budget = 100000;
    if (!$value$plusargs("bank=%s", bank_file)) bank_file = "dv/tests/cases/bank_default.txt";
    if (!$value$plusargs("nnbank=%s", nn_bank_file)) nn_bank_file = "dv/tests/cases/nnp_bank.txt";
    if (nn_bank_file == "zero") nn_bank_file = "";
    if (!$value$plusargs("nnfloat=%s", nn_float_file)) nn_float_file = "dv/tests/cases/nnp_float.txt";
    latency_set = $value$plusargs("latency=%d", LATENCY);
    if ($value$plusargs("bm_shift=%d", det_bm_shift)) als_twin_bm_shift_default(det_bm_shift);
    if ($value$plusargs("warm_pen=%d", det_warm_pen)) als_twin_warm_default(det_warm_pen);
    twin_windows = $test$plusargs("twin_windows");
    setup_common();
    configure_test();

    // reset, asserted and released between edges
    $assertoff(0, dut);
    #2 rst_n = 0;
    @(posedge clk);

    // from a random initial state the synchronized reset may have no falling edge, so the bound checkers
    // start after the first clock edge of the reset, like the output checks above
    @(negedge clk);
    $asserton(0, dut);
    repeat (gen.range(2, 9)) @(posedge clk);
    @(negedge clk);
    rst_n = 1;

    // an access in the first cycle after reset
    if (test_name == "regs") begin
      check_reset_values("after reset");
      if (apb_first_setup != 0)
        fail($sformatf("first apb access set up in cycle %0d after reset, expected 0", apb_first_setup));
      check_access_errors();
    end else begin
      apb_read(REG_ID, value);
    end
    load_bank();
    if (swap_test) begin
      wait_bank_free(0);
      load_bank0_skewed();
    end
    if (ctrl_mode != 0) apb_post(1, REG_CTRL, ctrl_mode);
    if (ber_test) apb_post(1, REG_FRAME, MEDIA_FRAME);
    if (det_bm_shift >= 0 || det_warm_pen >= 0) apb_post(1, REG_DET, det_value());
    if (lock_threshold >= 0) apb_post(1, REG_LOCK, (LOCK_RESET & ~32'hFF) | lock_threshold);
    if (lms_mu >= 0) apb_post(1, REG_LMS, lms_mu);
    if (test_name == "regs") begin
      apb_post(1, REG_SYNC1, BAD_MARK);
      apb_post(1, REG_SYNC2, BAD_MARK);
    end
    setup_more();
    setup_loop();
    setup_csr();
    miss_setup();
    miss2_setup();
    apb_drain();
    start_channel();
    if (overflow_test) plan_stall();
    if (test_name == "kd_underrun") plan_kd_stall();
    if (swap_test) run_swaps();
    regs_during_run();
    run_more();
    run_alltrans();
    run_loop();
    run_csr();
    run_hold();
    if (reset_read >= 0) begin
      reset_at = cycle_of_index((windows[0].start + windows[0].stop) / 2) + LATENCY;
      while (cycle < reset_at) @(posedge clk);
      #2 rst_n = 0;
      repeat (gen.range(2, 6)) @(posedge clk);
      @(negedge clk);
      rst_n = 1;
      apb_read(REG_ID, value);
      regs_after_reset();
      load_bank();
    end
    wait_reads_done();
    read_end_registers();
    if (ctrl_mode != 0) check_lms_bank();
    if (test_name == "lms_kd_miss") check_kd_miss();
    if (test_name == "kd_underrun") check_kd_underrun();
    kd_conclude();
    if (test_name == "regs") begin
      check_clears();
      note = $sformatf("%s, %0d partial writes refused", note, partial_writes);
    end
    if (test_name == "sat_counts" || test_name == "sat_deep") check_sat_clears();
    regs_final_checks();
    check_more();
    check_alltrans();
    check_late();
    check_loop();
    check_csr();
    miss_conclude();
    miss2_conclude();
    conclude(1);
  end

endmodule
