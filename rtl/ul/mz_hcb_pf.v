// Stored-buffer prefetch through DMA read client 1 into a 256-beat FIFO.
module mz_hcb_pf (
    input  wire         clk,
    input  wire         rst_n,
    // BLOCK
    input  wire         mz_hcb_pf_start_valid_i,
    output wire         mz_hcb_pf_start_ready_o,
    input  wire [ 63:0] mz_hcb_pf_start_addr_i,
    input  wire [  9:0] mz_hcb_pf_start_beats_i,
    // DMA READ CLIENT
    output reg          mz_hcb_pf_rdreq_valid_o,
    input  wire         mz_hcb_pf_rdreq_ready_i,
    output reg  [ 63:0] mz_hcb_pf_rdreq_addr_o,
    output reg  [ 15:0] mz_hcb_pf_rdreq_beats_o,
    output reg          mz_hcb_pf_rdreq_first_o,
    output reg  [ 15:0] mz_hcb_pf_rdreq_area_o,
    input  wire         mz_hcb_pf_rd_valid_i,
    output wire         mz_hcb_pf_rd_ready_o,
    input  wire [511:0] mz_hcb_pf_rd_data_i,
    input  wire         mz_hcb_pf_rd_err_i,
    // STORED BEATS
    output wire         mz_hcb_pf_pop_valid_o,
    input  wire         mz_hcb_pf_pop_ready_i,
    output wire [511:0] mz_hcb_pf_pop_data_o,
    output wire         mz_hcb_pf_pop_err_o,
    output wire         mz_hcb_pf_idle_o
);

  localparam DEPTH = 256;
  localparam [9:0] REFILL = 10'd32;

  // REQUESTS
  // Space counts beats already asked for, so the FIFO can never overflow and rd_ready stays high
  // in normal operation.
  reg         active_q;
  reg         armed_q;
  reg         ready_q;  // base_next_q and req_addr_q hold this block's values
  reg  [63:0] base_q;
  reg  [47:0] base_next_q;  // base_q[63:16] + 1, for a carry out of the offset sum
  reg  [15:0] offset_q;
  reg  [63:0] req_addr_q;
  reg  [ 9:0] left_q;
  reg         first_q;
  reg  [ 9:0] area_q;  // beats of the whole block, for the DMA hazard snapshot
  reg  [ 8:0] inflight_q;
  wire [ 8:0] fifo_count;

  wire [ 9:0] used = {1'b0, fifo_count} + {1'b0, inflight_q};
  wire [ 9:0] space = 10'd256 - used;
  wire [ 9:0] ask = (left_q < REFILL) ? left_q : REFILL;
  // A request issues only while none is pending, so it never issues in two cycles running and the
  // address sum can be registered ahead of it. Requests are 32 beats long, so this is ample.
  wire        issue = active_q && ready_q && !mz_hcb_pf_rdreq_valid_o && (space >= ask);
  wire        start_fire = mz_hcb_pf_start_valid_i && mz_hcb_pf_start_ready_o;
  wire        rd_fire = mz_hcb_pf_rd_valid_i && mz_hcb_pf_rd_ready_o;
  wire [16:0] low_sum = {1'b0, base_q[15:0]} + {1'b0, offset_q};

  assign mz_hcb_pf_start_ready_o = !active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q                <= 1'b0;
      armed_q                 <= 1'b0;
      ready_q                 <= 1'b0;
      base_q                  <= 64'd0;
      base_next_q             <= 48'd0;
      offset_q                <= 16'd0;
      req_addr_q              <= 64'd0;
      left_q                  <= 10'd0;
      first_q                 <= 1'b0;
      area_q                  <= 10'd0;
      inflight_q              <= 9'd0;
      mz_hcb_pf_rdreq_valid_o <= 1'b0;
      mz_hcb_pf_rdreq_addr_o  <= 64'd0;
      mz_hcb_pf_rdreq_beats_o <= 16'd0;
      mz_hcb_pf_rdreq_first_o <= 1'b0;
      mz_hcb_pf_rdreq_area_o  <= 16'd0;
    end else begin
      // Offsets stay below 2^15, so the upper bits only take a carry, prepared at the start.
      req_addr_q <= {low_sum[16] ? base_next_q : base_q[63:16], low_sum[15:0]};
      armed_q     <= active_q && !start_fire;
      ready_q     <= armed_q && !start_fire;
      base_next_q <= base_q[63:16] + 48'd1;
      if (start_fire) begin
        active_q <= (mz_hcb_pf_start_beats_i != 10'd0);
        base_q   <= mz_hcb_pf_start_addr_i;
        offset_q <= 16'd0;
        left_q   <= mz_hcb_pf_start_beats_i;
        first_q  <= 1'b1;
        area_q   <= mz_hcb_pf_start_beats_i;
      end else if (issue) begin
        active_q <= (left_q != ask);
        offset_q <= offset_q + {ask, 6'd0};
        left_q   <= left_q - ask;
        first_q  <= 1'b0;
      end

      if (issue) begin
        mz_hcb_pf_rdreq_valid_o <= 1'b1;
        mz_hcb_pf_rdreq_addr_o  <= req_addr_q;
        mz_hcb_pf_rdreq_beats_o <= {6'd0, ask};
        mz_hcb_pf_rdreq_first_o <= first_q;
        mz_hcb_pf_rdreq_area_o  <= {6'd0, area_q};
      end else if (mz_hcb_pf_rdreq_ready_i) begin
        mz_hcb_pf_rdreq_valid_o <= 1'b0;
      end

      inflight_q <= inflight_q + (issue ? ask[8:0] : 9'd0) - {8'd0, rd_fire};
    end
  end

  // PREFETCH FIFO
  wire [512:0] pop_word;
  wire         push_ready;

  mz_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(513)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mz_hcb_pf_rd_valid_i),
      .push_ready(push_ready),
      .push_data ({mz_hcb_pf_rd_err_i, mz_hcb_pf_rd_data_i}),
      .pop_valid (mz_hcb_pf_pop_valid_o),
      .pop_ready (mz_hcb_pf_pop_ready_i),
      .pop_data  (pop_word),
      .count     (fifo_count)
  );

  assign mz_hcb_pf_rd_ready_o = push_ready;
  assign mz_hcb_pf_pop_data_o = pop_word[511:0];
  assign mz_hcb_pf_pop_err_o = pop_word[512];
  assign mz_hcb_pf_idle_o = !active_q && !mz_hcb_pf_rdreq_valid_o && (inflight_q == 9'd0) &&
      (fifo_count == 9'd0);

endmodule
