package als_top_pkg;

  `include "als_model_dpi.svh"

  // channel
  import "DPI-C" function chandle als_chan_create(input int seed);
  import "DPI-C" function void als_chan_set(
    input chandle chan,
    input string name,
    input real value
  );
  import "DPI-C" function void als_chan_write_sector(
    input chandle chan,
    input int track,
    input int preamble_bits,
    input int unsigned sync_mark,
    input int data_bits,
    input int data_seed_or_pattern
  );
  import "DPI-C" function int als_chan_bit(
    input chandle chan,
    input int track,
    input int index
  );
  import "DPI-C" function int als_chan_bit_count(
    input chandle chan,
    input int track
  );
  import "DPI-C" function int als_chan_sample(
    input chandle chan,
    input int reader,
    input longint index
  );
  import "DPI-C" function real als_chan_t2_instant(
    input chandle chan,
    input longint j
  );

  // double-precision twin on the same channel
  import "DPI-C" function void als_twin_media_channel(
    input chandle chan,
    input real snr_db
  );
  import "DPI-C" function chandle als_twin_chan_run(
    input chandle chan,
    input int start,
    input int stop,
    input string bank_path,
    input string nn_path
  );
  import "DPI-C" function int als_twin_chan_errors(
    input chandle handle,
    input int track,
    input int pass,
    input int first_bit,
    input int bits,
    output int errors
  );
  import "DPI-C" function void als_twin_chan_free(input chandle handle);
  import "DPI-C" function void als_twin_warm_default(input int warm_pen);
  import "DPI-C" function void als_twin_bm_shift_default(input int bm_shift);
  import "DPI-C" function chandle als_twin_chan_run_loop_windows(
    input chandle chan,
    input int start,
    input int stop,
    input string bank_path,
    input string nn_path
  );

  // register table of the software header
  import "DPI-C" function int als_regs_count();
  import "DPI-C" function int als_regs_offset(input int index);
  import "DPI-C" function int unsigned als_regs_reset(input int index);
  import "DPI-C" function string als_regs_name(input int index);
  import "DPI-C" function int als_regs_bank_coef(
    input int bank,
    input int filter,
    input int tap
  );
  import "DPI-C" function int unsigned als_regs_sticky_miss(input int track);
  import "DPI-C" function int unsigned als_regs_sticky_under(input int track);

  localparam int CHAN_RANDOM = -1;
  localparam int CHAN_ALL_TRANSITION = -2;
  localparam int KIND_PRINT_LIMIT = 5;

  int unsigned error_count = 0;
  int unsigned kind_count[string];

  // messages differing only in words that hold a digit are one kind, printed a few times each
  function automatic string error_kind(string message);
    string kind = "";
    string word = "";
    bit number = 0;
    for (int index = 0; index <= message.len(); index++) begin
      if (index == message.len() || message[index] == " ") begin
        kind   = {kind, number ? "#" : word, " "};
        word   = "";
        number = 0;
      end else begin
        word = {word, message.substr(index, index)};
        if (message[index] >= "0" && message[index] <= "9") number = 1;
      end
    end
    return kind;
  endfunction

  function automatic void fail(string message);
    string kind = error_kind(message);
    error_count++;
    if (!kind_count.exists(kind)) kind_count[kind] = 0;
    kind_count[kind]++;
    if (kind_count[kind] <= KIND_PRINT_LIMIT) $display("ERROR %s", message);
    else if (kind_count[kind] == KIND_PRINT_LIMIT + 1)
      $display("ERROR further errors of this kind not printed");
  endfunction

  // 6-bit signed llr field
  function automatic int llr_value(int field);
    return (field & 32) != 0 ? (field & 63) - 64 : field & 63;
  endfunction

  class rng;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E3779B97F4A7C15 + 64'h2545F4914F6CDD1D;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return 32'((state * 64'h2545F4914F6CDD1D) >> 32);
    endfunction

    function int range(int low, int high);
      return low + int'(next() % 32'(high - low + 1));
    endfunction

    function bit chance(int permille);
      return (next() % 1000) < 32'(permille);
    endfunction
  endclass

  // sink ready patterns
  typedef enum int {
    SINK_ALWAYS,
    SINK_RANDOM,
    SINK_BURST
  } sink_mode_e;

  class sink;
    sink_mode_e mode = SINK_ALWAYS;
    int ready_permille = 700;
    int on_min = 1;
    int on_max = 40;
    int off_min = 1;
    int off_max = 40;
    longint stall_from = -1;
    longint stall_to = -1;
    local rng gen;
    local int run_left = 0;
    local bit run_ready = 1;

    function new(longint unsigned seed);
      gen = new(seed);
    endfunction

    function bit next_ready(longint cycle);
      bit ready = 0;
      case (mode)
        SINK_RANDOM: ready = gen.chance(ready_permille);
        SINK_BURST: begin
          if (run_left == 0) begin
            run_ready = !run_ready;
            run_left  = run_ready ? gen.range(on_min, on_max) : gen.range(off_min, off_max);
          end
          run_left--;
          ready = run_ready;
        end
        default: ready = 1;
      endcase
      if (cycle >= stall_from && cycle < stall_to) ready = 0;
      return ready;
    endfunction
  endclass

  // known-data beats of one track
  typedef struct {
    int data;
    bit first;
    int read;
  } kd_beat_t;

  class kd_source;
    kd_beat_t beats[$];
    int gap_permille = 0;
    longint stall_from = -1;
    longint stall_to = -1;
    local rng gen;

    function new(longint unsigned seed);
      gen = new(seed);
    endfunction

    function void add_sector(chandle chan, int track, int first_bit, int count, int read);
      for (int n = 0; n < count; n += 2) begin
        kd_beat_t beat;
        beat.data = als_chan_bit(chan, track, first_bit + n) |
            (als_chan_bit(chan, track, first_bit + n + 1) << 1);
        beat.first = n == 0;
        beat.read = read;
        beats.push_back(beat);
      end
    endfunction

    // the block drops every beat of a read when its gate falls, so the source does as well
    function void drop_read(int read);
      while (beats.size() != 0 && beats[0].read <= read) void'(beats.pop_front());
    endfunction

    function void skip_to_first();
      while (beats.size() != 0 && !beats[0].first) void'(beats.pop_front());
    endfunction

    function bit offer(longint cycle = -1);
      if (cycle >= stall_from && cycle < stall_to) return 0;
      return beats.size() != 0 && !gen.chance(gap_permille);
    endfunction
  endclass

  // known bits that the model's steps carry, against the written bits of the delivered sectors
  class known_check;
    int track;
    chandle chan;
    int firsts[$];
    int sector = -1;
    int position = 0;
    int valid[$];
    int invalid[$];
    int wrong[$];
    int last_valid[$];
    longint outside = 0;

    function new(chandle channel, int known_track);
      chan  = channel;
      track = known_track;
    endfunction

    function void take(int rec_lo);
      int flags = track == 1 ? rec_lo >> 9 : rec_lo >> 12;
      int known = track == 1 ? rec_lo >> 15 : rec_lo >> 17;
      if ((flags & 1) == 0) return;
      if ((flags & 2) != 0) begin
        sector++;
        position = 0;
        valid.push_back(0);
        invalid.push_back(0);
        wrong.push_back(0);
        last_valid.push_back(-1);
      end
      if (sector < 0 || sector >= firsts.size()) begin
        outside++;
        return;
      end
      if ((known & 2) != 0) begin
        valid[sector]++;
        last_valid[sector] = position;
        if ((known & 1) != als_chan_bit(chan, track, firsts[sector] + position)) wrong[sector]++;
      end else begin
        invalid[sector]++;
      end
      position++;
    endfunction

    function int valid_of(int index);
      return index < valid.size() ? valid[index] : 0;
    endfunction

    function int wrong_of(int index);
      return index < wrong.size() ? wrong[index] : 0;
    endfunction
  endclass

  // bank bit of every data step of one track, per data field
  class bank_check;
    int track;
    int bank[$];
    int bits[$];
    int mixed[$];
    longint outside = 0;

    function new(int bank_track);
      track = bank_track;
    endfunction

    function void take(int rec_lo);
      int flags = track == 1 ? rec_lo >> 9 : rec_lo >> 12;
      int step_bank = (rec_lo >> 6) & 1;
      if ((flags & 1) == 0) return;
      if ((flags & 2) != 0) begin
        bank.push_back(step_bank);
        bits.push_back(0);
        mixed.push_back(0);
      end
      if (bank.size() == 0) begin
        outside++;
        return;
      end
      bits[bank.size()-1]++;
      if (step_bank != bank[bank.size()-1]) mixed[bank.size()-1]++;
    endfunction
  endclass

  // slip steps of the model that add a bit, by kind (1 track 2, 2 track 1), with their place in the window
  class slip_check;
    longint step_index = 0;
    longint slips[3] = '{0, 0, 0};
    longint data_slips[3] = '{0, 0, 0};
    longint mid_window[3] = '{0, 0, 0};
    longint on_last[3] = '{0, 0, 0};
    // data bit of each track's latest step, and the fewest bits from a data slip to its sector's end
    longint data_bit[3] = '{0, 0, 0};
    longint before_last[3] = '{-1, -1, -1};
    int window_from = 24;
    int window_to = 40;

    function void take(int rec_lo);
      int kind = rec_lo & 3;
      int flags = 0;
      if (((rec_lo >> 7) & 1) != 0) step_index = 0;
      else step_index++;
      for (int track = 1; track <= 2; track++) begin
        int track_flags = track == 2 ? rec_lo >> 12 : rec_lo >> 9;
        if ((track_flags & 1) != 0 && kind != track)
          data_bit[track] = (track_flags & 2) != 0 ? 0 : data_bit[track] + 1;
      end
      // the closing slip of a read carries the end-of-read flag and adds no delivered bit
      if ((kind != 1 && kind != 2) || ((rec_lo >> 8) & 1) != 0) return;
      slips[kind]++;
      flags = kind == 1 ? rec_lo >> 12 : rec_lo >> 9;
      if ((flags & 1) == 0) return;
      data_slips[kind]++;
      if (int'(step_index % 64) >= window_from && int'(step_index % 64) < window_to) mid_window[kind]++;
      if ((flags & 4) != 0) on_last[kind]++;
      if (before_last[kind] < 0 || 36863 - data_bit[3 - kind] < before_last[kind])
        before_last[kind] = 36863 - data_bit[3 - kind];
    endfunction
  endclass

  // written sectors expected on one stream
  typedef struct {
    int first_bit;
    int count;
    int tolerance;
    int read;
  } sector_t;

  // bits of one delivered sector whose decisions may be wrong, such as those under a noise burst
  typedef struct {
    int sector;
    int from;
    int to;
  } span_t;

  function automatic bit in_spans(span_t spans[$], int sector, int position);
    foreach (spans[index])
      if (spans[index].sector == sector && position >= spans[index].from && position < spans[index].to) return 1;
    return 0;
  endfunction

  class written_check;
    int track;
    chandle chan;
    bit exact = 0;
    sector_t sectors[$];
    int position = 0;
    longint bits = 0;
    longint bit_errors = 0;
    int sectors_done = 0;
    span_t spared[$];
    longint spared_errors = 0;

    function new(chandle channel, int stream_track);
      chan  = channel;
      track = stream_track;
    endfunction

    function void take_llr(int field);
      int value = llr_value(field);
      int written = 0;
      if (sectors.size() == 0) begin
        fail($sformatf("track %0d: llr after every expected sector", track));
        return;
      end
      written = als_chan_bit(chan, track, sectors[0].first_bit + position);
      if ((value > 0) != (written != 0) && in_spans(spared, sectors_done, position)) spared_errors++;
      else if ((value > 0) != (written != 0)) begin
        bit_errors++;
        if (exact)
          fail($sformatf(
               "track %0d: sector %0d data bit %0d written %0d, llr %0d",
               track,
               sectors_done,
               position,
               written,
               value
               ));
      end
      bits++;
      position++;
    endfunction

    function void take_beat(int tdata, int tkeep, bit tlast);
      if (sectors.size() == 0) begin
        fail($sformatf("track %0d: beat after every expected sector", track));
        return;
      end
      take_llr(tdata & 63);
      if ((tkeep & 2) != 0) take_llr((tdata >> 8) & 63);
      if (tlast) begin
        int difference = position - sectors[0].count;
        if (difference > sectors[0].tolerance || difference < -sectors[0].tolerance)
          fail($sformatf(
               "track %0d: sector %0d ends after %0d bits, expected %0d (tolerance %0d)",
               track,
               sectors_done,
               position,
               sectors[0].count,
               sectors[0].tolerance
               ));
        void'(sectors.pop_front());
        sectors_done++;
        position = 0;
      end
    endfunction

    // a reset drops the sectors of the read it cuts
    function void drop_read(int read);
      while (sectors.size() != 0 && sectors[0].read == read) void'(sectors.pop_front());
      position = 0;
    endfunction

    function void finish();
      if (sectors.size() != 0 || position != 0)
        fail($sformatf(
             "track %0d: %0d sectors not delivered, %0d bits of an open sector",
             track,
             sectors.size(),
             position
             ));
    endfunction
  endclass

  // pass-1 steps at the unit boundary against the model's, and their decisions on the written bits
  // rec holds record bits 30:0, tail bits 48:31 (samples and early decisions)
  typedef struct {
    int rec;
    int tail;
    int llr1;
    int llr2;
  } pass1_step_t;

  localparam int RECORD_DATA_BITS = 36864;

  class pass1_check;
    chandle chan;
    pass1_step_t seen[$];
    pass1_step_t expected[$];
    longint compared = 0;
    int firsts[2][$];
    int sector[2] = '{-1, -1};
    int position[2] = '{0, 0};
    longint bits[2] = '{0, 0};
    longint bit_errors[2] = '{0, 0};
    span_t spared[2][$];
    longint spared_errors[2] = '{0, 0};

    // read ends seen in the compared records
    int read_step = 0;
    int previous_kind = 0;
    int sector_bits[2] = '{-1, -1};
    int read_last[2] = '{0, 0};
    int ends = 0;
    int ends_after[4] = '{0, 0, 0, 0};
    int ends_full[2] = '{0, 0};
    int ends_truncated[2] = '{0, 0};
    int ends_outside[2] = '{0, 0};
    int last_on_slip[2] = '{0, 0};
    int last_on_slip_full[2] = '{0, 0};
    int closing_half[2] = '{0, 0};
    int first_half_max = 0;

    function new(chandle channel);
      chan = channel;
    endfunction

    // The record fields that the step record table fixes, so that they are checked apart from the
    // model: zero samples and early decisions of a track a step does not advance, of padding steps and
    // of the first step's y1, and ED1 0 on the closing step.
    function void spec_fields(pass1_step_t step, longint index);
      int kind = step.rec & 3;
      int y1 = step.tail & 255;
      int y2 = step.tail >> 8 & 255;
      int early1 = step.tail >> 16 & 1;
      int early2 = step.tail >> 17 & 1;
      bit closing = (step.rec >> 8 & 1) != 0;
      string problem = "";
      if (kind == 3 && (step.tail != 0 || (step.rec & 'h7_FFBC) != 0)) problem = "padding step with samples, flags or bin";
      if (kind == 1 && (y1 != 0 || early1 != 0)) problem = "track-2 slip step with a y1 sample or ED1";
      if (kind == 2 && (y2 != 0 || early2 != 0)) problem = "track-1 slip step with a y2 sample or ED2";
      if (closing && (kind != 2 || early1 != 0 || (step.rec & 'h7_FE00) != 0))
        problem = "closing step not a track-1 slip step with ED1 0 and no flags";
      if ((step.rec >> 7 & 1) != 0 && y1 != 0) problem = "first step of a read with a y1 sample";
      if ((kind == 1 || kind == 2) && (step.rec >> 2 & 15) != 0) problem = "slip step with a bin";
      if (problem != "") fail($sformatf("pass 1 step %0d record %05h_%08h: %s", index, step.tail, step.rec, problem));
    endfunction

    // kinds of read end, the sector ends and the closing step's place in its window
    function void read_ends(pass1_step_t step);
      int kind = step.rec & 3;
      if ((step.rec >> 7 & 1) != 0) begin
        read_step = 0;
        read_last = '{0, 0};
      end
      for (int track = 0; track < 2; track++) begin
        int flags = (step.rec >> (track == 0 ? 9 : 12)) & 7;
        bit slip = kind == (track == 0 ? 2 : 1);
        if (kind == 3 || kind == (track == 0 ? 1 : 2) || (flags & 1) == 0) continue;
        if ((flags & 2) != 0) sector_bits[track] = 0;
        if (sector_bits[track] >= 0) sector_bits[track]++;
        if ((flags & 4) != 0) begin
          bit full = sector_bits[track] == RECORD_DATA_BITS;
          read_last[track] = full ? 1 : 2;
          if (slip) last_on_slip[track]++;
          if (slip && full) last_on_slip_full[track]++;
          sector_bits[track] = -1;
        end else if (sector_bits[track] >= 0) read_last[track] = 0;
      end
      if ((step.rec >> 8 & 1) != 0) begin
        ends++;
        ends_after[previous_kind]++;
        closing_half[read_step % 64 >= 32]++;
        if (read_step % 64 < 32 && read_step % 64 > first_half_max) first_half_max = read_step % 64;
        for (int track = 0; track < 2; track++)
          if (read_last[track] == 1) ends_full[track]++;
          else if (read_last[track] == 2) ends_truncated[track]++;
          else ends_outside[track]++;
      end
      if (kind != 3) previous_kind = kind;
      read_step++;
    endfunction

    function string ends_text();
      return $sformatf(
          "ENDS reads=%0d after_normal=%0d after_slip2=%0d after_slip1=%0d closing_first_half=%0d closing_second_half=%0d full_end=%0d/%0d truncated_end=%0d/%0d outside_data_end=%0d/%0d last_bit_on_slip=%0d/%0d of_full_sector=%0d/%0d",
          ends, ends_after[0], ends_after[1], ends_after[2], closing_half[0], closing_half[1], ends_full[0],
          ends_full[1], ends_truncated[0], ends_truncated[1], ends_outside[0], ends_outside[1], last_on_slip[0],
          last_on_slip[1], last_on_slip_full[0], last_on_slip_full[1]);
    endfunction

    // data bits of one step, in the order they were written
    function void count(pass1_step_t step);
      int kind = step.rec & 3;
      for (int track = 0; track < 2; track++) begin
        int flags = (step.rec >> (track == 0 ? 9 : 12)) & 7;
        int llr = track == 0 ? step.llr1 : step.llr2;
        if (kind == 3 || kind == (track == 0 ? 1 : 2) || (flags & 1) == 0) continue;
        if ((flags & 2) != 0) begin
          sector[track]++;
          position[track] = 0;
        end
        if (sector[track] < 0 || sector[track] >= firsts[track].size()) continue;
        if ((llr > 0) != (als_chan_bit(chan, track + 1, firsts[track][sector[track]] + position[track]) != 0)) begin
          if (in_spans(spared[track], sector[track], position[track])) spared_errors[track]++;
          else bit_errors[track]++;
        end
        bits[track]++;
        position[track]++;
      end
    endfunction

    function void compare();
      while (seen.size() != 0 && expected.size() != 0) begin
        pass1_step_t step = seen.pop_front();
        pass1_step_t model = expected.pop_front();
        if (step != model)
          fail($sformatf(
               "pass 1 step %0d record %05h_%08h llr %0d %0d, model %05h_%08h llr %0d %0d",
               compared,
               step.tail,
               step.rec,
               step.llr1,
               step.llr2,
               model.tail,
               model.rec,
               model.llr1,
               model.llr2
               ));
        spec_fields(step, compared);
        read_ends(step);
        count(step);
        compared++;
      end
    endfunction

    function void finish();
      if (seen.size() != 0 || expected.size() != 0)
        fail($sformatf(
             "pass 1: %0d steps at the boundary and %0d in the model left over", seen.size(), expected.size()
             ));
    endfunction
  endclass

  // output beats, observed and expected
  typedef struct {
    int data;
    int keep;
    bit last;
    longint appear;
    longint handshake;
    longint previous;
  } port_beat_t;

  typedef struct {
    int data;
    int keep;
    bit last;
    longint due;
    longint depart;
    longint stamp[2];
  } model_beat_t;

  class stream_check;
    int track;
    bit align_mode = 0;
    port_beat_t port_beats[$];
    model_beat_t model_beats[$];
    bit ready_history[$];
    longint compared = 0;
    longint timed = 0;
    int late_max = 0;
    longint late_limit = 10;
    bit late_bound = 0;
    longint ready_window = 8;
    bit timing_check = 1;
    written_check written;
    bit depart_timing = 0;
    longint early = 0;
    bit keep_log = 0;
    port_beat_t seen_log[$];
    model_beat_t model_log[$];

    function new(int stream_track);
      track = stream_track;
    endfunction

    function bit ready_over(longint from, longint to);
      if (from < 0) from = 0;
      if (to >= longint'(ready_history.size())) return 0;
      for (longint cycle = from; cycle <= to; cycle++) if (!ready_history[cycle]) return 0;
      return 1;
    endfunction

    function void check_timing(port_beat_t seen, model_beat_t expected);
      longint target = 0;
      if (seen.appear < expected.due)
        fail($sformatf(
             "track %0d: beat %0d appears at %0d before its due cycle %0d",
             track,
             compared,
             seen.appear,
             expected.due
             ));
      // late beats leave at a time the model does not give, so only their order is checked
      if (!timing_check) return;
      target = expected.due;
      if (track == 2 && seen.previous + 1 > target) target = seen.previous + 1;
      if (depart_timing) target = expected.depart;
      // A beat compared before the model's departure cycle is not timed below, so one that leaves early is
      // caught here. The tests that time departures keep their sinks ready.
      if (depart_timing && seen.appear < expected.depart) begin
        early++;
        if (early <= 5)
          fail($sformatf(
               "track %0d: beat %0d appears at %0d before the model's departure %0d (due %0d)",
               track,
               compared,
               seen.appear,
               expected.depart,
               expected.due
               ));
      end
      if (seen.previous < target && ready_over(target - ready_window, target)) begin
        timed++;
        if (seen.appear != target)
          fail($sformatf(
               "track %0d: beat %0d appears at %0d, expected %0d (due %0d, model departure %0d)",
               track,
               compared,
               seen.appear,
               target,
               expected.due,
               expected.depart
               ));
        // the bound holds only for a sink that is always ready, since backpressure delays later beats
        if (late_bound) begin
          if (int'(seen.appear - expected.due) > late_max)
            late_max = int'(seen.appear - expected.due);
          if (track == 2 && seen.appear - expected.due > late_limit)
            fail($sformatf(
                 "track 2: beat %0d is %0d cycles late", compared, seen.appear - expected.due));
        end
      end
    endfunction

    function void compare();
      if (align_mode) return;
      while (port_beats.size() != 0 && model_beats.size() != 0) begin
        port_beat_t  seen = port_beats.pop_front();
        model_beat_t expected = model_beats.pop_front();
        if (seen.data != expected.data || seen.keep != expected.keep || seen.last != expected.last)
          fail($sformatf(
               "track %0d: beat %0d data %04h keep %0d last %0d, model %04h keep %0d last %0d",
               track,
               compared,
               seen.data,
               seen.keep,
               seen.last,
               expected.data,
               expected.keep,
               expected.last
               ));
        check_timing(seen, expected);
        if (written != null) written.take_beat(seen.data, seen.keep, seen.last);
        if (keep_log) begin
          seen_log.push_back(seen);
          model_log.push_back(expected);
        end
        compared++;
      end
    endfunction

    function void finish();
      if (align_mode) return;
      if (port_beats.size() != 0)
        fail($sformatf("track %0d: %0d port beats beyond the model's", track, port_beats.size()));
      if (model_beats.size() != 0)
        fail($sformatf(
             "track %0d: %0d model beats never seen at the port", track, model_beats.size()));
      if (written != null) written.finish();
    endfunction
  endclass

  // overflow rule on one stream
  class drop_check;
    stream_check stream;
    int matched[$];
    longint drops = 0;
    longint end_drops = 0;
    longint end_drops_after = 0;
    longint held = 0;
    longint runs = 0;
    int min_run = 24;

    function new(stream_check checked);
      stream = checked;
    endfunction

    function bit same(port_beat_t seen, model_beat_t expected);
      return seen.data == expected.data && seen.keep == expected.keep && seen.last == expected.last;
    endfunction

    // a run ends at a tlast beat, so that a held tlast beat never pulls the next sector into its run
    function int run_length(int seen_index, int model_index);
      int length = 0;
      while (seen_index + length < stream.port_beats.size() && model_index + length < stream.model_beats.size() &&
             same(
          stream.port_beats[seen_index+length], stream.model_beats[model_index+length]
      )) begin
        length++;
        if (stream.model_beats[model_index+length-1].last) break;
      end
      return length;
    endfunction

    // greedy longest-run alignment that takes the first candidate reaching min_run. Inside a sector the
    // search stops at the sector's tlast beat, because a seen sector must end with its own tlast.
    function void align();
      int seen_index = 0;
      int model_index = 0;
      bit after_last = 1;
      matched = {};
      for (int index = 0; index < stream.model_beats.size(); index++) matched.push_back(-1);
      while (seen_index < stream.port_beats.size()) begin
        int best_length = 0;
        int best_index = -1;
        int goal = stream.port_beats.size() - seen_index;
        int limit = stream.model_beats.size() - 1;
        if (goal > min_run) goal = min_run;
        if (!after_last)
          for (int index = model_index; index < stream.model_beats.size(); index++)
          if (stream.model_beats[index].last) begin
            limit = index;
            break;
          end
        for (int candidate = model_index; candidate <= limit; candidate++) begin
          int length = run_length(seen_index, candidate);
          if (length > best_length) begin
            best_length = length;
            best_index  = candidate;
          end
          if (best_length >= goal) break;
        end
        if (best_length == 0 && !after_last) begin
          fail($sformatf(
               "track %0d: port beat %0d leaves its sector before the sector's tlast beat",
               stream.track,
               seen_index
               ));
          after_last = 1;
          continue;
        end
        if (best_length == 0) begin
          fail($sformatf(
               "track %0d: port beat %0d (%04h) is no model beat",
               stream.track,
               seen_index,
               stream.port_beats[seen_index].data
               ));
          seen_index++;
          continue;
        end
        best_length = run_length(seen_index, best_index);
        for (int offset = 0; offset < best_length; offset++) begin
          matched[best_index+offset] = seen_index + offset;
          stream.check_timing(stream.port_beats[seen_index+offset],
                              stream.model_beats[best_index+offset]);
          stream.compared++;
        end
        runs++;
        seen_index += best_length;
        model_index = best_index + best_length;
        after_last  = stream.model_beats[model_index-1].last;
      end
    endfunction

    // resume is the first cycle the sink is ready again after its stall
    function void check_rule(longint resume);
      int sector_start = 0;
      bit expect_first = 0;
      for (int index = 0; index < stream.model_beats.size(); index++) begin
        model_beat_t expected = stream.model_beats[index];
        if (matched[index] < 0) begin
          drops++;
          if (expected.last) begin
            if (expected.due < resume) end_drops++;
            else if (expected.due > resume + 600) end_drops_after++;
            else
              fail($sformatf(
                   "track %0d: dropped sector end due at %0d too near the resume at %0d",
                   stream.track,
                   expected.due,
                   resume
                   ));
          end
        end else begin
          if (expect_first && index != sector_start)
            fail($sformatf(
                 "track %0d: beat %0d of a sector seen after a held tlast beat",
                 stream.track,
                 index - sector_start
                 ));
          expect_first = 0;
        end
        if (expected.last) begin
          bit any = 0;
          for (int member = sector_start; member <= index; member++)
          if (matched[member] >= 0) any = 1;
          if (any && matched[index] < 0)
            fail($sformatf(
                 "track %0d: sector ending at model beat %0d seen without its tlast beat",
                 stream.track,
                 index
                 ));
          if (matched[index] >= 0 && index > sector_start && matched[index-1] < 0) begin
            held++;
            expect_first = 1;
          end
          sector_start = index + 1;
        end
      end
    endfunction
  endclass

endpackage
