// Testbench of mz_crc against a bit-serial CRC and known answers from the reference library.
module tb_mz_crc;

  localparam int BEAT = 128;
  localparam int RANDOM_MESSAGES = 3000;
  localparam int MAX_LENGTH = 2000;
  localparam int WATCHDOG_CYCLES = 2000000;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   clear;
  logic                   valid;
  logic        [     1:0] poly_sel;
  logic        [BEAT-1:0] data;
  logic        [     7:0] nbits;
  wire         [    23:0] crc;

  int unsigned            errors = 0;
  int unsigned            checks = 0;
  int unsigned            known_answers = 0;
  int unsigned            resets = 0;

  always #5 clk = ~clk;

  mz_crc u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .valid   (valid),
      .poly_sel(poly_sel),
      .data    (data),
      .nbits   (nbits),
      .crc     (crc)
  );

  // BIT-SERIAL REFERENCE
  function automatic logic [23:0] serial_step(input logic [1:0] sel, input logic [23:0] remainder,
                                              input logic message_bit);
    logic [23:0] generator;
    int width;
    logic feedback;
    case (sel)
      2'd0: begin
        generator = 24'h864CFB;
        width = 24;
      end
      2'd1: begin
        generator = 24'h800063;
        width = 24;
      end
      default: begin
        generator = 24'h001021;
        width = 16;
      end
    endcase
    feedback  = remainder[width-1] ^ message_bit;
    remainder = remainder << 1;
    if (feedback) remainder ^= generator;
    if (width < 24) remainder &= (24'h1 << width) - 1;
    return remainder;
  endfunction

  function automatic logic [23:0] serial_beat(input logic [1:0] sel, input logic [23:0] remainder,
                                              input logic [BEAT-1:0] beat, input int length);
    for (int position = 0; position < length; position++) begin
      remainder = serial_step(sel, remainder, beat[position]);
    end
    return remainder;
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // One beat at the falling edge, its result checked at the next one
  task automatic send_beat(input logic [1:0] sel, input logic start, input logic [BEAT-1:0] beat,
                           input int length);
    @(negedge clk);
    clear    = start;
    valid    = 1'b1;
    poly_sel = sel;
    data     = beat;
    nbits    = length[7:0];
    @(negedge clk);
    clear = 1'b0;
    valid = 1'b0;
    data  = {BEAT{1'bx}};
    nbits = 8'bx;
  endtask

  task automatic expect_crc(input logic [23:0] expected, input string what);
    checks++;
    if (crc !== expected) fail($sformatf("%s: crc %06h, expected %06h", what, crc, expected));
  endtask

  function automatic logic [BEAT-1:0] random_beat();
    logic [BEAT-1:0] beat;
    for (int word = 0; word < BEAT / 32; word++) beat[word*32+:32] = $urandom();
    return beat;
  endfunction

  // KNOWN ANSWERS
  task automatic run_known_answers(input string path);
    int file;
    int sel;
    int length;
    int expected;
    logic [BEAT-1:0] beat;
    logic [23:0] model;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open known-answer file %s", path);
    while ($fscanf(
        file, "%d %d %h", sel, length, expected
    ) == 3) begin
      model = '0;
      for (int start = 0; start < length; start += BEAT) begin
        int beat_length = (length - start < BEAT) ? length - start : BEAT;
        if ($fscanf(file, "%h", beat) != 1) $fatal(1, "short known-answer file %s", path);
        // bits past the beat length carry noise that must be ignored
        beat |= random_beat() & ~({BEAT{1'b1}} >> (BEAT - beat_length));
        send_beat(sel[1:0], start == 0, beat, beat_length);
        model = serial_beat(sel[1:0], model, beat, beat_length);
      end
      expect_crc(expected[23:0], $sformatf(
                 "known answer %0d (generator %0d, %0d bits)", known_answers, sel, length));
      if (model !== expected[23:0]) begin
        fail($sformatf("serial reference %06h disagrees with known answer %06h", model, expected));
      end
      known_answers++;
    end
    $fclose(file);
    if (known_answers == 0) $fatal(1, "no known answers read from %s", path);
  endtask

  // RANDOM MESSAGES
  // Random generator, length and beat split, idle cycles, clear alone or with the first beat, and
  // now and then a reset in mid-message followed by a beat in the first cycle after it.
  task automatic run_random_messages();
    for (int message = 0; message < RANDOM_MESSAGES; message++) begin
      logic [1:0] sel = 2'($urandom_range(2));
      int length = ($urandom_range(
          3
      ) == 0) ? BEAT * $urandom_range(
          16, 1
      ) : $urandom_range(
          MAX_LENGTH, 1
      );
      logic [23:0] model = '0;
      bit separate_clear = ($urandom_range(1) == 0);
      bit first = 1;

      if (separate_clear) begin
        @(negedge clk);
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
        expect_crc(24'd0, "clear alone");
      end
      while (length > 0) begin
        int beat_length = ($urandom_range(1) == 0) ? BEAT : $urandom_range(BEAT, 1);
        logic [BEAT-1:0] beat = random_beat();
        if (beat_length > length) beat_length = length;
        repeat ($urandom_range(3) == 0 ? $urandom_range(3, 1) : 0) @(negedge clk);
        send_beat(sel, first && !separate_clear, beat, beat_length);
        model = serial_beat(sel, model, beat, beat_length);
        expect_crc(model, $sformatf("message %0d (generator %0d)", message, sel));
        first = 0;
        length -= beat_length;

        if (length > 0 && $urandom_range(199) == 0) begin
          #($urandom_range(3) + 1);
          rst_n = 1'b0;
          resets++;
          @(posedge clk);
          #1;
          expect_crc(24'd0, "in reset");
          @(negedge clk);
          rst_n    = 1'b1;
          model    = '0;
          beat     = random_beat();
          clear    = 1'b0;
          valid    = 1'b1;
          poly_sel = sel;
          data     = beat;
          nbits    = BEAT;
          @(negedge clk);
          valid = 1'b0;
          model = serial_beat(sel, model, beat, BEAT);
          expect_crc(model, "first beat after reset");
          length = 0;
        end
      end
    end
  endtask

  initial begin
    string path;
    rst_n    = 1'b1;
    clear    = 1'b0;
    valid    = 1'b0;
    poly_sel = 2'd0;
    data     = '0;
    nbits    = 8'd0;
    if (!$value$plusargs("crc_kat=%s", path)) $fatal(1, "no +crc_kat=FILE given");
    // a real falling edge, so that reset acts before the first clock from a random start state
    #1 rst_n = 1'b0;
    @(posedge clk);
    #1;
    expect_crc(24'd0, "first reset");
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    fork
      begin
        run_known_answers(path);
        run_random_messages();
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "tb_mz_crc: watchdog after %0d cycles", WATCHDOG_CYCLES);
      end
    join_any
    disable fork;

    if (resets == 0) fail("no reset in mid-message");
    if (errors != 0 || mz_check_pkg::failures != 0)
      $fatal(1, "FAIL tb_mz_crc: %0d errors in %0d checks, %0d failed assertions", errors, checks,
             mz_check_pkg::failures);
    $display("PASS tb_mz_crc: %0d known answers, %0d checks, %0d resets in mid-message",
             known_answers, checks, resets);
    $finish;
  end

endmodule
