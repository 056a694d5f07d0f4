// Formal harness of mz_fifo: one tracked element, occupancy and output progress.
module mz_fifo_formal #(
    parameter DEPTH = 4,
    parameter WIDTH = 8,
    parameter MARKER = 0  // nonzero: only the tracked element carries a one in bit 0
) (
    input wire             clk,
    input wire             rst_n,
    input wire             push_valid,
    input wire [WIDTH-1:0] push_data,
    input wire             pop_ready,
    input wire             pick
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam STARVE_MAX = 2;  // cycles a stored word may wait for pop_valid

  wire                   push_ready;
  wire                   pop_valid;
  wire [      WIDTH-1:0] pop_data;
  wire [COUNT_WIDTH-1:0] count;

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

  wire push_fire = push_valid && push_ready;
  wire pop_fire = pop_valid && pop_ready;

  // RESET
  // Reset is held in the first cycle and released for good after it.
  reg started = 1'b0;
  reg settled = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    settled <= started;
  end

  always @(*) begin
    assume(rst_n == started);
  end

  // SHADOW OCCUPANCY
  reg [COUNT_WIDTH:0] stored_q;
  reg [          3:0] starve_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= 0;
      starve_q <= 0;
    end else begin
      stored_q <= stored_q + push_fire - pop_fire;
      if (stored_q != 0 && !pop_valid && starve_q != 4'hf) begin
        starve_q <= starve_q + 1'b1;
      end else begin
        starve_q <= 0;
      end
    end
  end

  // TRACKED ELEMENT
  // One push, chosen freely, is followed through the FIFO. It must leave after exactly the words
  // that were ahead of it, carrying its own data.
  reg                   track_q;
  reg                   track_done_q;
  reg [      WIDTH-1:0] track_data_q;
  reg [COUNT_WIDTH:0]   ahead_q;
  wire                  track_now = push_fire && pick && !track_q && !track_done_q;
  wire                  track_out = track_q && (ahead_q == 0) && pop_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q      <= 1'b0;
      track_done_q <= 1'b0;
      track_data_q <= {WIDTH{1'b0}};
      ahead_q      <= 0;
    end else if (track_now) begin
      track_q      <= 1'b1;
      track_data_q <= push_data;
      ahead_q      <= stored_q - pop_fire;
    end else if (track_out) begin
      track_q      <= 1'b0;
      track_done_q <= 1'b1;
    end else if (track_q && pop_fire) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  generate
    if (MARKER != 0) begin : g_marker
      always @(*) begin
        assume(push_data[0] == track_now);
      end
    end
  endgenerate

  // PROPERTIES
  always @(*) begin
    if (rst_n) begin
      assert(count == stored_q);
      assert(count <= DEPTH);
      assert(!pop_valid || count != 0);
      assert(!push_fire || count != DEPTH);
      assert(starve_q <= STARVE_MAX);
      if (settled) begin
        assert(push_ready == (count != DEPTH));
      end
      if (track_q) begin
        assert(ahead_q < stored_q);
      end
      if (track_out) begin
        if (MARKER != 0) begin
          assert(pop_data[0]);
        end else begin
          assert(pop_data == track_data_q);
        end
      end
      if (MARKER != 0 && pop_fire && !track_out) begin
        assert(!pop_data[0]);
      end
    end
  end

endmodule
