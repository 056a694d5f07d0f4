// Synchronous valid/ready FIFO, in flops or behind a 1R1W RAM when large.
module mz_fifo #(
    parameter DEPTH = 8,  // power of two, at least 2
    parameter WIDTH = 32,
    parameter COUNT_WIDTH = $clog2(DEPTH + 1)  // derived, never overridden
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   push_valid,
    output wire                   push_ready,
    input  wire [      WIDTH-1:0] push_data,
    output wire                   pop_valid,
    input  wire                   pop_ready,
    output wire [      WIDTH-1:0] pop_data,
    output wire [COUNT_WIDTH-1:0] count
);

  localparam PTR_WIDTH = $clog2(DEPTH);
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_RAM = (DEPTH * WIDTH > FLOP_MAX_BITS);
  localparam [31:0] DEPTH_WORD = $unsigned(DEPTH);
  localparam [COUNT_WIDTH-1:0] FULL = DEPTH_WORD[COUNT_WIDTH-1:0];

  wire push_fire = push_valid && push_ready;
  wire pop_fire = pop_valid && pop_ready;

  // OCCUPANCY
  // push_ready is a register, so it is low in reset and in the first cycle after, and pop_ready
  // has no path to it.
  reg [COUNT_WIDTH-1:0] count_q;
  reg push_ready_q;
  wire [COUNT_WIDTH-1:0] count_d = count_q + {{(COUNT_WIDTH - 1) {1'b0}}, push_fire} -
      {{(COUNT_WIDTH - 1) {1'b0}}, pop_fire};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= {COUNT_WIDTH{1'b0}};
      push_ready_q <= 1'b0;
    end else begin
      count_q      <= count_d;
      push_ready_q <= (count_d != FULL);
    end
  end

  assign push_ready = push_ready_q;
  assign count = count_q;

  // WRITE POINTER
  reg [PTR_WIDTH-1:0] wr_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_WIDTH{1'b0}};
    end else if (push_fire) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  generate
    if (USE_RAM) begin : g_ram
      // The RAM read takes a cycle and its output is not held, so a two-entry output stage keeps
      // one word in hand while the next read is in flight. A read issues only when its word is
      // sure to find a free entry.
      reg [PTR_WIDTH-1:0] rd_ptr_q;
      reg [COUNT_WIDTH-1:0] stored_q;  // written and not yet read
      reg inflight_q;
      reg head_valid_q;
      reg [WIDTH-1:0] head_data_q;
      reg spare_valid_q;
      reg [WIDTH-1:0] spare_data_q;
      wire [WIDTH-1:0] ram_rdata;
      wire [            1:0] held = {1'b0, head_valid_q} + {1'b0, spare_valid_q} +
          {1'b0, inflight_q} - {1'b0, pop_fire};
      wire read_issue = (stored_q != {COUNT_WIDTH{1'b0}}) && (held < 2'd2);
      wire head_free = !head_valid_q || pop_fire;

      mz_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH),
          .LANES(1)
      ) u_ram (
          .clk  (clk),
          .re   (read_issue),
          .raddr(rd_ptr_q),
          .rdata(ram_rdata),
          .we   (push_fire),
          .waddr(wr_ptr_q),
          .wdata(push_data)
      );

      // READ SIDE
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_ptr_q   <= {PTR_WIDTH{1'b0}};
          stored_q   <= {COUNT_WIDTH{1'b0}};
          inflight_q <= 1'b0;
        end else begin
          if (read_issue) begin
            rd_ptr_q <= rd_ptr_q + 1'b1;
          end
          stored_q <= stored_q + {{(COUNT_WIDTH - 1) {1'b0}}, push_fire} -
              {{(COUNT_WIDTH - 1) {1'b0}}, read_issue};
          inflight_q <= read_issue;
        end
      end

      // OUTPUT STAGE
      // A word arriving while the head is held goes to the spare, which is then empty.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_valid_q  <= 1'b0;
          spare_valid_q <= 1'b0;
        end else if (head_free) begin
          head_valid_q  <= spare_valid_q || inflight_q;
          spare_valid_q <= 1'b0;
        end else if (inflight_q) begin
          spare_valid_q <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (head_free && spare_valid_q) begin
          head_data_q <= spare_data_q;
        end else if (head_free && inflight_q) begin
          head_data_q <= ram_rdata;
        end
        if (!head_free && inflight_q) begin
          spare_data_q <= ram_rdata;
        end
      end

      assign pop_valid = head_valid_q;
      assign pop_data  = head_data_q;
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [PTR_WIDTH-1:0] rd_ptr_q;

      always @(posedge clk) begin
        if (push_fire) begin
          mem[wr_ptr_q] <= push_data;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_ptr_q <= {PTR_WIDTH{1'b0}};
        end else if (pop_fire) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
      end

      assign pop_valid = (count_q != {COUNT_WIDTH{1'b0}});
      assign pop_data  = mem[rd_ptr_q];
    end
  endgenerate

endmodule
