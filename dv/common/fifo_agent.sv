// Random traffic, resets and scoreboard for one mz_fifo instance.
module fifo_agent #(
    parameter int DEPTH  = 8,
    parameter int WIDTH  = 32,
    parameter int ROUNDS = 6
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int PHASE_CYCLES = 8 * DEPTH + 200;

  logic                   rst_n;
  logic                   push_valid;
  wire                    push_ready;
  logic [      WIDTH-1:0] push_data;
  wire                    pop_valid;
  logic                   pop_ready;
  wire  [      WIDTH-1:0] pop_data;
  wire  [COUNT_WIDTH-1:0] count;

  mz_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  logic [WIDTH-1:0] contents[$];
  int unsigned push_percent;
  int unsigned pop_percent;
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned empty_after_traffic;
  int unsigned mid_traffic_resets;
  bit push_taken;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("%m: %s", message);
  endtask

  // SCOREBOARD
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      contents.delete();
      push_taken <= 1'b0;
    end else begin
      checks++;
      if (count != contents.size()) begin
        fail($sformatf("count %0d, expected %0d", count, contents.size()));
      end
      if (pop_valid && contents.size() == 0) fail("pop_valid with nothing stored");
      if (count == DEPTH) full_cycles++;
      if (pop_valid && pop_ready) begin
        pops++;
        if (contents.size() != 0) begin
          if (pop_data !== contents[0]) begin
            fail($sformatf("pop_data %h, expected %h", pop_data, contents[0]));
          end
          void'(contents.pop_front());
          if (contents.size() == 0 && !(push_valid && push_ready)) empty_after_traffic++;
        end
      end
      push_taken <= push_valid && push_ready;
      if (push_valid && push_ready) begin
        pushes++;
        contents.push_back(push_data);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n && (push_ready || pop_valid || count != 0))
      fail("port open or count nonzero in reset");
  end

  // STIMULUS
  // The source holds its word until it is taken, the sink stalls at random.
  always @(negedge clk) begin
    if (!push_valid || push_taken) begin
      push_valid <= ($urandom_range(99) < push_percent);
      push_data  <= random_word();
    end
    pop_ready <= ($urandom_range(99) < pop_percent);
  end

  task automatic run_phase(input int unsigned push_rate, input int unsigned pop_rate,
                           input int unsigned cycles);
    push_percent = push_rate;
    pop_percent  = pop_rate;
    repeat (cycles) @(posedge clk);
  endtask

  // Assert reset away from the clock edge and release it at a falling edge with traffic running
  task automatic reset_cycle(input int unsigned cycles);
    #($urandom_range(4) + 1);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Full rate with no stall must move one word per cycle each way
  task automatic check_throughput();
    int unsigned start_pops;
    int unsigned start_pushes;
    run_phase(100, 100, 2 * DEPTH + 8);
    start_pops   = pops;
    start_pushes = pushes;
    run_phase(100, 100, 4 * DEPTH);
    if (pops - start_pops != 4 * DEPTH || pushes - start_pushes != 4 * DEPTH) begin
      fail($sformatf(
           "%0d pops and %0d pushes in %0d cycles at full rate",
           pops - start_pops,
           pushes - start_pushes,
           4 * DEPTH
           ));
    end
  endtask

  initial begin
    done = 0;
    errors = 0;
    checks = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    empty_after_traffic = 0;
    mid_traffic_resets = 0;
    push_percent = 100;
    pop_percent = 100;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    // a real falling edge, so that reset acts before the first clock from a random start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;

    // The first access comes in the first cycle after reset
    repeat (3) @(posedge clk);
    @(negedge clk);
    push_valid = 1'b1;
    push_data  = random_word();
    pop_ready  = 1'b1;
    rst_n      = 1'b1;

    for (int round = 0; round < ROUNDS; round++) begin
      run_phase(90, 25, PHASE_CYCLES);
      run_phase(25, 90, PHASE_CYCLES);
      run_phase(60, 60, PHASE_CYCLES);
      check_throughput();
      run_phase(70, 50, $urandom_range(4 * DEPTH, 1));
      if (contents.size() != 0) mid_traffic_resets++;
      push_percent = 100;
      pop_percent  = 100;
      reset_cycle($urandom_range(3, 1));
    end
    run_phase(0, 100, PHASE_CYCLES);

    if (full_cycles == 0) fail("never full");
    if (empty_after_traffic == 0) fail("never drained");
    if (mid_traffic_resets == 0) fail("no reset with words stored");
    $display("%m: %0d pushes, %0d pops, %0d full cycles, %0d resets with words stored", pushes,
             pops, full_cycles, mid_traffic_resets);
    done = 1;
  end

endmodule
