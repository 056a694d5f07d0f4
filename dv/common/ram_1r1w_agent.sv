// Random traffic and scoreboard for one mz_ram_1r1w instance.
module ram_1r1w_agent #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int LANES = 1,
    parameter int OPERATIONS = 20000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int LANE_WIDTH = WIDTH / LANES;

  logic                  re;
  logic [ADDR_WIDTH-1:0] raddr;
  wire  [     WIDTH-1:0] rdata;
  logic [     LANES-1:0] we;
  logic [ADDR_WIDTH-1:0] waddr;
  logic [     WIDTH-1:0] wdata;

  mz_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .LANES(LANES)
  ) u_dut (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expect_known;
  bit read_last;  // rdata is defined only after a read

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Compare the word read at the last edge, then drive the next accesses
  task automatic step(input logic read, input int unsigned read_address,
                      input logic [LANES-1:0] lanes, input int unsigned write_address,
                      input logic [WIDTH-1:0] data);
    @(negedge clk);
    if (expect_known && read_last) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        $error("%m: rdata %h, expected %h", rdata, expected);
      end
    end
    re    = read;
    raddr = ADDR_WIDTH'(read_address);
    we    = lanes;
    waddr = ADDR_WIDTH'(write_address);
    wdata = data;
    read_last = read;
    if (read) begin
      expected = model[read_address];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (lanes[lane]) begin
        model[write_address][lane*LANE_WIDTH+:LANE_WIDTH] = data[lane*LANE_WIDTH+:LANE_WIDTH];
      end
    end
  endtask

  initial begin
    done = 0;
    errors = 0;
    checks = 0;
    expect_known = 0;
    re = 0;
    raddr = '0;
    we = '0;
    waddr = '0;
    wdata = '0;

    // FILL
    for (int address = 0; address < DEPTH; address++) begin
      step(1'b0, 0, '1, address, random_word());
    end
    step(1'b1, 0, '0, 0, '0);
    expect_known = 1;

    // RANDOM ACCESS
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      int unsigned read_address;
      int unsigned write_address;
      write_address = $urandom_range(DEPTH - 1);
      read_address  = ($urandom_range(3) == 0) ? write_address : $urandom_range(DEPTH - 1);
      step($urandom_range(9) < 7, read_address, ($urandom_range(2) == 0) ? '0 : LANES'($urandom()),
           write_address, random_word());
    end
    step(1'b0, 0, '0, 0, '0);
    step(1'b0, 0, '0, 0, '0);
    done = 1;
  end

endmodule
