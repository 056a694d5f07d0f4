// Soft-output rate matcher: engine soft readouts back into ingress order, written over DMA.
/* verilator lint_off UNUSEDSIGNAL */
module mz_sor #(
    parameter NUM_ENGINES = 2,
    parameter CBP_W = 464  // MZ_CBP_W, never overridden
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // ENGINE READOUTS
    input  wire [       NUM_ENGINES-1:0] mz_sor_so_valid_i,
    output wire [       NUM_ENGINES-1:0] mz_sor_so_ready_o,
    input  wire [   NUM_ENGINES*512-1:0] mz_sor_so_data_i,
    input  wire [    NUM_ENGINES*16-1:0] mz_sor_so_k_i,
    input  wire [     NUM_ENGINES*7-1:0] mz_sor_so_count_i,
    input  wire [       NUM_ENGINES-1:0] mz_sor_so_last_i,
    input  wire [ NUM_ENGINES*CBP_W-1:0] mz_sor_eng_prm_i,   // parameters of the block on each engine
    output wire [       NUM_ENGINES-1:0] mz_sor_done_o,      // pulse: last soft write request of that engine's block issued
    output wire                          mz_sor_urgent_o,
    // DMA WRITE CLIENT
    output wire                          mz_sor_wrreq_valid_o,
    input  wire                          mz_sor_wrreq_ready_i,
    output wire [                  63:0] mz_sor_wrreq_addr_o,
    output wire [                  15:0] mz_sor_wrreq_beats_o,
    output wire [                   3:0] mz_sor_wrreq_id_o,
    output wire [                  15:0] mz_sor_wrreq_tag_o,
    output wire                          mz_sor_wr_valid_o,
    input  wire                          mz_sor_wr_ready_i,
    output wire [                 511:0] mz_sor_wr_data_o,
    output wire [                  63:0] mz_sor_wr_strb_o,
    input  wire                          mz_sor_wrreq_issued_i,  // pulse from the DMA: this client's request has its last burst in AW
    output wire                          mz_sor_idle_o
);

  // IDLE OUTPUTS
  assign mz_sor_so_ready_o    = {NUM_ENGINES{1'b0}};
  assign mz_sor_done_o        = {NUM_ENGINES{1'b0}};
  assign mz_sor_urgent_o      = 1'b0;
  assign mz_sor_wrreq_valid_o = 1'b0;
  assign mz_sor_wrreq_addr_o  = 64'd0;
  assign mz_sor_wrreq_beats_o = 16'd0;
  assign mz_sor_wrreq_id_o    = 4'd0;
  assign mz_sor_wrreq_tag_o   = 16'd0;
  assign mz_sor_wr_valid_o    = 1'b0;
  assign mz_sor_wr_data_o     = 512'd0;
  assign mz_sor_wr_strb_o     = 64'd0;
  assign mz_sor_idle_o        = 1'b1;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
