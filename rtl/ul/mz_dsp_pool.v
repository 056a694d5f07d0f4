// Input buffer pool: 2 NUM_ENGINES single-port buffers shared by rate recovery and the engines.
module mz_dsp_pool #(
    parameter NUM_ENGINES = 2,
    parameter LANES = 384,
    parameter HARQ_W = 8
) (
    input  wire                                clk,
    // RATE RECOVERY WRITES
    input  wire                                mz_dsp_pool_wr_en_i,
    input  wire [                         2:0] mz_dsp_pool_wr_buf_i,
    input  wire [                         8:0] mz_dsp_pool_wr_addr_i,
    input  wire [            LANES*HARQ_W-1:0] mz_dsp_pool_wr_data_i,
    // OWNERSHIP
    input  wire [           2*NUM_ENGINES-1:0] mz_dsp_pool_buf_run_i,
    input  wire [         2*NUM_ENGINES*2-1:0] mz_dsp_pool_buf_eng_i,
    input  wire [           NUM_ENGINES*3-1:0] mz_dsp_pool_eng_buf_i,
    // ENGINE READS, DATA TWO CYCLES AFTER THE READ
    input  wire [             NUM_ENGINES-1:0] mz_dsp_pool_rd_en_i,
    input  wire [           NUM_ENGINES*9-1:0] mz_dsp_pool_rd_addr_i,
    output wire [NUM_ENGINES*LANES*HARQ_W-1:0] mz_dsp_pool_rd_data_o
);

  localparam ENGINES = NUM_ENGINES;
  localparam BUFFERS = 2 * NUM_ENGINES;
  localparam WORD_W = LANES * HARQ_W;
  localparam MAX_P = (384 + LANES - 1) / LANES;
  localparam DEPTH = 68 * MAX_P;
  localparam ADDR_W = $clog2(DEPTH);
  localparam BUF_W = $clog2(BUFFERS);
  localparam ENG_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;

  localparam ENG_SLOTS = 1 << ENG_W;
  localparam BUF_SLOTS = 1 << BUF_W;

  // Engine and buffer numbers index power-of-two views, zero past the last engine or buffer.
  wire [  ENG_SLOTS-1:0] rd_en_wide;
  wire [ENG_SLOTS*9-1:0] rd_addr_wide;
  wire [     WORD_W-1:0] buf_rdata    [0:BUF_SLOTS-1];

  assign rd_en_wide[ENGINES-1:0]     = mz_dsp_pool_rd_en_i;
  assign rd_addr_wide[ENGINES*9-1:0] = mz_dsp_pool_rd_addr_i;

  generate
    if (ENG_SLOTS > ENGINES) begin : g_pad
      assign rd_en_wide[ENG_SLOTS-1:ENGINES]       = {(ENG_SLOTS - ENGINES) {1'b0}};
      assign rd_addr_wide[ENG_SLOTS*9-1:ENGINES*9] = {((ENG_SLOTS - ENGINES) * 9) {1'b0}};
    end
  endgenerate

  genvar buffer;
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buf
      wire [ENG_W-1:0] owner = mz_dsp_pool_buf_eng_i[buffer*2+:ENG_W];
      wire       write = mz_dsp_pool_wr_en_i && (mz_dsp_pool_wr_buf_i == buffer);
      wire       read = mz_dsp_pool_buf_run_i[buffer] && rd_en_wide[owner];
      wire [8:0] read_addr = rd_addr_wide[owner*9+:9];
      wire [8:0] addr = write ? mz_dsp_pool_wr_addr_i : read_addr;

      mz_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_W),
          .LANES(1)
      ) u_ram (
          .clk  (clk),
          .en   (write || read),
          .we   (write),
          .addr (addr[ADDR_W-1:0]),
          .wdata(mz_dsp_pool_wr_data_i),
          .rdata(buf_rdata[buffer])
      );

      if (ADDR_W < 9) begin : g_unused
        wire unused_addr = |addr[8:ADDR_W];
      end
    end
  endgenerate

  generate
    for (buffer = BUFFERS; buffer < BUF_SLOTS; buffer = buffer + 1) begin : g_none
      assign buf_rdata[buffer] = {WORD_W{1'b0}};
    end
  endgenerate

  // READ RETURN
  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_eng
      reg  [WORD_W-1:0] data_q;
      wire [ BUF_W-1:0] source = mz_dsp_pool_eng_buf_i[engine*3+:BUF_W];

      always @(posedge clk) begin
        data_q <= buf_rdata[source];
      end

      assign mz_dsp_pool_rd_data_o[engine*WORD_W+:WORD_W] = data_q;
    end
  endgenerate

  wire unused = (|mz_dsp_pool_buf_eng_i) | (|mz_dsp_pool_eng_buf_i);

endmodule
