// Random traffic and scoreboard for one mz_ram_sp instance.
module ram_sp_agent #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int LANES = 1,
    parameter bit WHOLE_WORD = 0,  // any lane enable writes the whole word
    parameter int OPERATIONS = 20000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int LANE_WIDTH = WIDTH / LANES;
  localparam int HOT_ADDRESSES = 4;

  logic                  en;
  logic [     LANES-1:0] we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  wire  [     WIDTH-1:0] rdata;

  mz_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .LANES(LANES)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expect_known;
  bit read_last;  // rdata is defined only after a read
  int unsigned hot[HOT_ADDRESSES];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Compare the word read at the last edge, then drive the next access
  task automatic step(input logic access, input logic [LANES-1:0] lanes, input int unsigned address,
                      input logic [WIDTH-1:0] data);
    @(negedge clk);
    if (expect_known && read_last) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        $error("%m: rdata %h, expected %h", rdata, expected);
      end
    end
    en    = access;
    we    = lanes;
    addr  = ADDR_WIDTH'(address);
    wdata = data;
    read_last = access;
    if (access) begin
      expected = model[address];
      if (WHOLE_WORD && lanes != 0) begin
        model[address] = data;
      end else begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (lanes[lane]) begin
            model[address][lane*LANE_WIDTH+:LANE_WIDTH] = data[lane*LANE_WIDTH+:LANE_WIDTH];
          end
        end
      end
    end
  endtask

  initial begin
    done = 0;
    errors = 0;
    checks = 0;
    expect_known = 0;
    en = 0;
    we = '0;
    addr = '0;
    wdata = '0;
    foreach (hot[index]) hot[index] = $urandom_range(DEPTH - 1);

    // FILL
    for (int address = 0; address < DEPTH; address++) begin
      step(1'b1, '1, address, random_word());
    end
    step(1'b1, '0, 0, random_word());
    expect_known = 1;

    // RANDOM ACCESS
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      int unsigned address;
      logic access;
      logic [LANES-1:0] lanes;
      address = ($urandom_range(1) == 0) ? hot[$urandom_range(HOT_ADDRESSES-1)] :
          $urandom_range(DEPTH - 1);
      access = ($urandom_range(9) < 8);
      lanes = ($urandom_range(1) == 0) ? '0 : LANES'($urandom());
      // unwritten lanes carry random data to show that their enables are honoured
      step(access, lanes, address, random_word());
    end
    step(1'b0, '0, 0, '0);
    step(1'b0, '0, 0, '0);
    done = 1;
  end

endmodule
