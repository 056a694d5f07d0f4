module tb_soft_map;

  import mz_top_pkg::*;

  int unsigned mark;
  int unsigned mismatches;
  int unsigned sequences;

  // Failures a sequence of beats must give
  function automatic void expect_failures(int unsigned count, string what);
    int unsigned seen = error_count - mark;
    sequences++;
    if (seen != count) begin
      mismatches++;
      $error("%s: %0d failures, %0d expected", what, seen, count);
    end else $display("%s: %0d failures as expected", what, count);
    mark = error_count;
  endfunction

  // Two blocks of one job on queue 2: A has 100 bytes from 0x1000 and its record at 0x2000, B has 50
  // bytes from 0x1064 and its record at 0x2010
  initial begin
    int a;
    int b;
    failures_expected = 1;
    a = mz_soft_map::add(64'h1000, 64'h1064, 64'h2000, 2, "A");
    b = mz_soft_map::add(64'h1064, 64'h1096, 64'h2010, 2, "B");
    mark = error_count;

    mz_soft_map::note_beat(64'h1000, '1, 2);
    mz_soft_map::note_beat(64'h1040, 64'h0000_000F_FFFF_FFFF, 2);
    mz_soft_map::note_beat(64'h2000, 64'h0000_0000_0000_FFFF, 2);
    expect_failures(0, "block A in full, then its record");
    mz_soft_map::note_beat(64'h2000, 64'h0000_0000_FFFF_0000, 2);
    expect_failures(1, "record of B before any of its bytes");
    mz_soft_map::note_beat(64'h1040, 64'h0000_000F_0000_0000, 2);
    expect_failures(1, "a byte of A after its record");
    mz_soft_map::note_beat(64'h1040, 64'h0000_0030_0000_0000, 3);
    expect_failures(2, "a byte of B on another ID, after its record");
    mz_soft_map::note_beat(64'h1040, 64'h0000_0018_0000_0000, 2);
    expect_failures(3, "one beat across A and B, both after their records");

    // The same place taken by a new job starts clean
    a = mz_soft_map::add(64'h1000, 64'h1064, 64'h2000, 1, "C");
    b = mz_soft_map::add(64'h1064, 64'h1096, 64'h2010, 1, "D");
    mz_soft_map::note_beat(64'h1000, '1, 1);
    mz_soft_map::note_beat(64'h1040, '1, 1);
    expect_failures(1, "last beat of C with every strobe");
    mz_soft_map::note_beat(64'h1080, 64'h0000_0000_003F_FFFF, 1);
    mz_soft_map::note_beat(64'h2000, 64'h0000_0000_FFFF_FFFF, 1);
    expect_failures(0, "the rest of D, then both records");
    if (!mz_soft_map::record_written(a) || !mz_soft_map::record_written(b)) begin
      mismatches++;
      $error("records of C and D not seen");
    end

    $display("soft map: %0d sequences, %0d failures provoked, %0d mismatches", sequences, error_count,
             mismatches);
    if (mismatches == 0) $display("PASS soft_map");
    $finish;
  end

endmodule
