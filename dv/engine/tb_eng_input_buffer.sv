`timescale 1ns / 1ps

module tb_eng_input_buffer #(
    parameter integer LANES  = 384,
    parameter integer HARQ_W = 8
) (
    input  wire                    clk,
    input  wire                    open_i,     // a decode holds the buffer
    input  wire                    rd_en_i,
    input  wire [             8:0] rd_addr_i,
    output wire [LANES*HARQ_W-1:0] rd_data_o
);

  localparam integer WORD_W = LANES * HARQ_W;
  localparam integer WORDS = 68 * 4;

  reg [WORD_W-1:0] mem[0:WORDS-1];
  reg [WORD_W-1:0] stage1;
  reg [WORD_W-1:0] stage2;
  reg              stage1_valid;
  reg [      31:0] noise_state = 32'h1234_5678;
  integer          reads = 0;
  integer          fail_count = 0;

  function automatic [31:0] next_noise(input [31:0] state);
    reg [31:0] x;
    x = state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    next_noise = x;
  endfunction

  task automatic noise_word(output [WORD_W-1:0] word);
    integer i;
    for (i = 0; i < WORD_W; i = i + 32) begin
      noise_state = next_noise(noise_state);
      word[i+:32] = noise_state;
    end
  endtask

  task automatic seed(input [31:0] value);
    noise_state = (value == 0) ? 32'h9E37_79B9 : value;
  endtask

  task automatic write_word(input integer addr, input [WORD_W-1:0] word);
    mem[addr] = word;
  endtask

  // Read data is valid for exactly one cycle, two cycles after the read, and noise otherwise.
  always @(posedge clk) begin : read_pipe
    reg [WORD_W-1:0] word;
    stage1_valid <= rd_en_i;
    if (rd_en_i) begin
      reads = reads + 1;
      if (!open_i) begin
        fail_count = fail_count + 1;
        $error("input buffer: read of word %0d outside a decode", rd_addr_i);
      end
      if (rd_addr_i < WORDS) begin
        stage1 <= mem[rd_addr_i];
      end else begin
        noise_word(word);
        stage1 <= word;
      end
    end
    if (stage1_valid) begin
      stage2 <= stage1;
    end else begin
      noise_word(word);
      stage2 <= word;
    end
  end

  assign rd_data_o = stage2;

endmodule
