// Two-entry register slice with a registered input ready and flopped outputs.
module mz_dma_skid #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             mz_dma_skid_in_valid_i,
    output wire             mz_dma_skid_in_ready_o,
    input  wire [WIDTH-1:0] mz_dma_skid_in_data_i,
    output wire             mz_dma_skid_out_valid_o,
    input  wire             mz_dma_skid_out_ready_i,
    output wire [WIDTH-1:0] mz_dma_skid_out_data_o
);

  reg              main_valid_q;
  reg  [WIDTH-1:0] main_data_q;
  reg              spare_valid_q;
  reg  [WIDTH-1:0] spare_data_q;

  wire             in_fire = mz_dma_skid_in_valid_i && !spare_valid_q;
  wire             main_free = !main_valid_q || mz_dma_skid_out_ready_i;

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (main_free) begin
      main_valid_q  <= spare_valid_q || in_fire;
      spare_valid_q <= 1'b0;
    end else if (in_fire) begin
      spare_valid_q <= 1'b1;
    end
  end

  // DATA
  always @(posedge clk) begin
    if (main_free && spare_valid_q) begin
      main_data_q <= spare_data_q;
    end else if (main_free && in_fire) begin
      main_data_q <= mz_dma_skid_in_data_i;
    end
    if (!main_free && in_fire) begin
      spare_data_q <= mz_dma_skid_in_data_i;
    end
  end

  assign mz_dma_skid_in_ready_o  = !spare_valid_q;
  assign mz_dma_skid_out_valid_o = main_valid_q;
  assign mz_dma_skid_out_data_o  = main_data_q;

endmodule
