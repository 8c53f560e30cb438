  // known data across reads
  localparam longint KD_ABORT_BITS = 8;
  localparam int KD_RETRY_BITS = 4000;

  bit kd_retry_test = 0;

  // The first read is given the beats of sectors 0 and 1 and stops 8 bits before the end of sector 0, so
  // sector 1's first beat is already waiting. The retry reads sector 2, which stands for sector 0 one
  // revolution later, with its own beats.
  task automatic plan_kd_retry();
    longint abort_stop = sector_start(1, SECTOR_DATA_BITS) - KD_ABORT_BITS;
    longint retry_stop = sector_start(2, SECTOR_DATA_BITS) + HEADER_SPAN + longint'(KD_RETRY_BITS);
    int next_first = int'(sector_start(1, SECTOR_DATA_BITS)) + HEADER_BITS;
    write_sectors(4, SECTOR_DATA_BITS);
    add_read(0, 1, SECTOR_DATA_BITS, abort_stop, 1);
    kd1.add_sector(chan, 1, next_first, SECTOR_DATA_BITS, reads_planned - 1);
    kd2.add_sector(chan, 2, next_first, SECTOR_DATA_BITS, reads_planned - 1);
    add_read(2, 1, SECTOR_DATA_BITS, retry_stop, 1);
  endtask

  task automatic kd_configure(output bit known);
    known = 1;
    case (test_name)
      "kd_retry": begin
        als_chan_set(chan, "t2_offset", 2.0e-4);
        known1 = new(chan, 1);
        known2 = new(chan, 2);
        plan_kd_retry();
        ctrl_mode = CTRL_LMS_EN | CTRL_LMS_KD;
        noisy_channel = 1;
        kd_retry_test = 1;
        note = "known-data lms, a read aborted 8 bits before the end of sector 0, then a retry";
      end
      default: known = 0;
    endcase
  endtask

  // every received bit of both sectors carries its own written bit
  task automatic check_kd_track(known_check known);
    check_known_sectors(known, 2);
    for (int sector = 0; sector < 2; sector++)
      if (known.valid_of(sector) == 0 || known.invalid[sector] != 0 || known.wrong_of(sector) != 0)
        fail($sformatf(
             "track %0d: %s sector has %0d valid and %0d invalid known bits, %0d of them wrong",
             known.track,
             sector == 0 ? "aborted" : "retried",
             known.valid_of(
                 sector
             ),
             known.invalid[sector],
             known.wrong_of(
                 sector
             )
             ));
  endtask

  task automatic kd_conclude();
    if (!kd_retry_test) return;
    check_kd_track(known1);
    check_kd_track(known2);
    if ((end_sticky & (als_regs_sticky_under(1) | als_regs_sticky_under(2))) != 0)
      fail("sticky underrun bit set by an aborted read");
    note = $sformatf(
        "%s, %0d and %0d known bits of the retried sector valid",
        note,
        known1.valid_of(
            1
        ),
        known2.valid_of(
            1
        )
    );
  endtask
