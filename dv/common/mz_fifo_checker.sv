// Handshake and occupancy assertions for mz_fifo.
module mz_fifo_checker #(
    parameter int DEPTH = 8,
    parameter int WIDTH = 32,
    parameter int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic                   push_ready,
    input logic [      WIDTH-1:0] push_data,
    input logic                   pop_valid,
    input logic                   pop_ready,
    input logic [      WIDTH-1:0] pop_data,
    input logic [COUNT_WIDTH-1:0] count
);

  wire push_fire = push_valid && push_ready;
  wire pop_fire = pop_valid && pop_ready;

  initial begin
    if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin
      $fatal(1, "%m: DEPTH %0d is not a power of two of at least 2", DEPTH);
    end
  end

  // RESET
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !push_ready && !pop_valid && count == 0)
  else mz_check_pkg::fail("fifo: a_closed_in_reset");

  // HANDSHAKES
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_fire |-> count < DEPTH)
  else mz_check_pkg::fail("fifo: a_no_push_when_full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> count != 0)
  else mz_check_pkg::fail("fifo: a_no_pop_when_empty");

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_data
  ))
  else mz_check_pkg::fail("fifo: a_pop_held");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_ready, pop_valid, count}))
  else mz_check_pkg::fail("fifo: a_known_controls");

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
  else mz_check_pkg::fail("fifo: a_count_range");

  a_full_means_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) count == DEPTH |-> !push_ready)
  else mz_check_pkg::fail("fifo: a_full_means_not_ready");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> count == $past(
      count
  ) + $past(
      push_fire
  ) - $past(
      pop_fire
  ))
  else mz_check_pkg::fail("fifo: a_count_step");

  a_ready_tracks_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> push_ready == (count != DEPTH))
  else mz_check_pkg::fail("fifo: a_ready_tracks_count");

  // OUTPUT PROGRESS
  // A stored word reaches the output within two cycles, which covers the RAM read and the output
  // stage of the large build.
  a_output_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count != 0 && !pop_valid) [* 2] |=> pop_valid)
  else mz_check_pkg::fail("fifo: a_output_progress");

  // ORDER
  // A model queue of the words taken. Every word popped must be the oldest one, so none is lost,
  // duplicated or reordered.
  logic [WIDTH-1:0] model[$];
  logic order_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      order_bad <= 1'b0;
    end else begin
      order_bad <= pop_fire && (model.size() == 0 || pop_data !== model[0]);
      if (pop_fire && model.size() != 0) begin
        void'(model.pop_front());
      end
      if (push_fire) begin
        model.push_back(push_data);
      end
    end
  end

  a_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_bad)
  else mz_check_pkg::fail("fifo: a_pop_in_order");

endmodule
