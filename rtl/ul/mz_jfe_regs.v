// AXI4-Lite register file of the job front end, with the ring pointers and interrupts.
module mz_jfe_regs #(
    parameter NUM_ENGINES = 2,
    parameter LANES = 384,
    parameter LLR_W = 8,
    parameter HARQ_W = 8,
    parameter JOBS_PER_QUEUE = 4
) (
    input  wire          clk,
    input  wire          rst_n,

    // AXI4-LITE SLAVE
    input  wire          s_axil_awvalid,
    output wire          s_axil_awready,
    input  wire [  11:0] s_axil_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   2:0] s_axil_awprot,  // every access is served alike
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          s_axil_wvalid,
    output wire          s_axil_wready,
    input  wire [  31:0] s_axil_wdata,
    input  wire [   3:0] s_axil_wstrb,
    output reg           s_axil_bvalid,
    input  wire          s_axil_bready,
    output reg  [   1:0] s_axil_bresp,
    input  wire          s_axil_arvalid,
    output wire          s_axil_arready,
    input  wire [  11:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg           s_axil_rvalid,
    input  wire          s_axil_rready,
    output reg  [  31:0] s_axil_rdata,
    output wire [   1:0] s_axil_rresp,
    output reg  [   7:0] irq,

    // QUEUE REGISTERS
    output wire [ 511:0] mz_jfe_regs_sq_base_o,
    output wire [ 127:0] mz_jfe_regs_sq_size_o,
    output wire [ 127:0] mz_jfe_regs_sq_head_o,
    output wire [ 127:0] mz_jfe_regs_sq_tail_o,
    output wire [ 511:0] mz_jfe_regs_cq_base_o,
    output wire [ 127:0] mz_jfe_regs_cq_size_o,
    output wire [ 127:0] mz_jfe_regs_cq_head_o,
    output wire [ 127:0] mz_jfe_regs_cq_tail_o,
    output wire [ 127:0] mz_jfe_regs_sq_fetch_o,  // next entry to fetch
    output wire [ 511:0] mz_jfe_regs_sq_addr_o,   // SQ_BASE + 64 x next entry to fetch
    output wire [ 511:0] mz_jfe_regs_cq_addr_o,   // CQ_BASE + 64 x CQ_TAIL
    output wire [   7:0] mz_jfe_regs_cq_room_o,   // the entry after CQ_TAIL is not CQ_HEAD
    output wire [   7:0] mz_jfe_regs_enable_o,
    output wire [   7:0] mz_jfe_regs_abort_o,
    output wire [   7:0] mz_jfe_regs_halted_o,
    output wire [   7:0] mz_jfe_regs_cpl_halt_o,  // halted by a completion write error
    output wire [   7:0] mz_jfe_regs_cq_write_o,  // CQ_TAIL or CQ_SIZE write that would be taken
    output reg           mz_jfe_regs_stop_o,
    output reg           mz_jfe_regs_discard_o,
    output reg           mz_jfe_regs_drain_clear_o,
    output reg  [   2:0] mz_jfe_regs_drain_index_o,

    // HARDWARE UPDATES
    input  wire [   7:0] mz_jfe_regs_sq_advance_i,  // a fetch was requested
    input  wire [   7:0] mz_jfe_regs_sq_taken_i,    // a descriptor beat was taken
    input  wire [   7:0] mz_jfe_regs_cq_advance_i,
    input  wire [   7:0] mz_jfe_regs_halt_i,
    input  wire [  63:0] mz_jfe_regs_halt_code_i,
    input  wire [   7:0] mz_jfe_regs_busy_i,
    input  wire [   7:0] mz_jfe_regs_cpl_out_i,   // a record chosen and not yet answered
    input  wire          mz_jfe_regs_idle_i,

    // STATUS AND EVENTS
    input  wire          mz_jfe_regs_held_i,
    input  wire [   7:0] mz_jfe_regs_held_tag_i,
    input  wire          mz_jfe_regs_closed_i,
    input  wire [   7:0] mz_jfe_regs_drain_valid_i,
    input  wire [  63:0] mz_jfe_regs_drain_tag_i,
    input  wire [ 127:0] mz_jfe_regs_drain_count_i,
    input  wire          mz_jfe_regs_job_written_i,
    input  wire          mz_jfe_regs_cb_decoded_i,
    input  wire          mz_jfe_regs_cb_failed_i,
    input  wire [   1:0] mz_jfe_regs_axi_err_i,
    input  wire          mz_jfe_regs_harq_rd_err_i,
    input  wire          mz_jfe_regs_harq_wr_err_i,
    input  wire          mz_jfe_regs_data_err_i,
    input  wire          mz_jfe_regs_in_rd_err_i
);

`include "mz_defs.vh"

  localparam NQ = MZ_NUM_QUEUES;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam integer LANE_UNITS = LANES / 96;
  localparam [31:0] CAPS_VALUE = {
    11'd0,
    1'b1,  // encoder present
    JOBS_PER_QUEUE[3:0],
    HARQ_W[3:0],
    LLR_W[3:0],
    LANE_UNITS[3:0],
    NUM_ENGINES[3:0]
  };

  // LIVE AFTER RESET
  // Every ready output is held low until the first edge after reset, as the reset rules ask.
  reg live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // WRITE CHANNEL
  reg         aw_held_q;
  reg  [11:0] aw_addr_q;
  reg         w_held_q;
  reg  [31:0] w_data_q;
  reg  [ 3:0] w_strb_q;

  assign s_axil_awready = live_q && !aw_held_q && !s_axil_bvalid;
  assign s_axil_wready  = live_q && !w_held_q && !s_axil_bvalid;

  wire        aw_fire = s_axil_awvalid && s_axil_awready;
  wire        w_fire = s_axil_wvalid && s_axil_wready;
  wire        write_now = aw_held_q && w_held_q;
  wire        write_refused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q     <= 1'b0;
      aw_addr_q     <= 12'd0;
      w_held_q      <= 1'b0;
      w_data_q      <= 32'd0;
      w_strb_q      <= 4'd0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
    end else begin
      if (aw_fire) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr;
      end
      if (w_fire) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end
      if (write_now) begin
        aw_held_q     <= 1'b0;
        w_held_q      <= 1'b0;
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= write_refused ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bvalid && s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  // WRITE DECODE
  wire [31:0] strb_mask = {{8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}};
  wire        write_global = write_now && (aw_addr_q[11:8] == 4'h0);
  wire        write_queue = write_now && ((aw_addr_q[11:8] == 4'h1) || (aw_addr_q[11:8] == 4'h2));
  wire [ 2:0] write_queue_index = aw_addr_q[8:6] - 3'd4;
  wire [ 5:0] write_offset = aw_addr_q[5:0];

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // The upper bits of base + 64 x index are taken from base_up = base[63:22] + 1 on a carry, so that the
  // sum needs only a 16-bit adder.
  function [63:0] ring_addr;
    input [63:0] base;
    input [41:0] base_up;
    input [15:0] index;
    reg [16:0] low;
    begin
      low       = {1'b0, base[21:6]} + {1'b0, index};
      ring_addr = {low[16] ? base_up : base[63:22], low[15:0], base[5:0]};
    end
  endfunction

  // The write data and strobes are arguments, so that a continuous assignment that calls this
  // follows them in simulation as the netlist does.
  function [15:0] merge16;
    input [15:0] old_value;
    input [15:0] new_value;
    input [15:0] mask;
    begin
      merge16 = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  wire [15:0] low_data = w_data_q[15:0];
  wire [15:0] low_mask = strb_mask[15:0];

  // READ CHANNEL
  // A read waits while a write is in progress, so a write and read of one cycle take the write first.
  wire ar_block = aw_held_q || w_held_q || s_axil_awvalid || s_axil_wvalid || s_axil_bvalid;

  assign s_axil_arready = live_q && !s_axil_rvalid && !ar_block;
  assign s_axil_rresp   = 2'b00;

  wire ar_fire = s_axil_arvalid && s_axil_arready;

  // GLOBAL REGISTERS
  reg  [31:0] count_jobs_q;
  reg  [31:0] count_cbs_q;
  reg  [31:0] count_cb_fail_q;
  reg  [31:0] count_axi_err_q;
  reg  [ 3:0] error_seen_q;

  wire [ 1:0] axi_err_sum = {1'b0, mz_jfe_regs_axi_err_i[0]} + {1'b0, mz_jfe_regs_axi_err_i[1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mz_jfe_regs_stop_o        <= 1'b0;
      mz_jfe_regs_discard_o     <= 1'b0;
      mz_jfe_regs_drain_clear_o <= 1'b0;
      mz_jfe_regs_drain_index_o <= 3'd0;
      count_jobs_q              <= 32'd0;
      count_cbs_q               <= 32'd0;
      count_cb_fail_q           <= 32'd0;
      count_axi_err_q           <= 32'd0;
      error_seen_q              <= 4'd0;
    end else begin
      mz_jfe_regs_discard_o     <= 1'b0;
      mz_jfe_regs_drain_clear_o <= 1'b0;

      // counters
      if (write_global && (aw_addr_q[7:0] == MZ_R_CNT_JOBS[7:0])) begin
        count_jobs_q <= 32'd0;
      end else if (mz_jfe_regs_job_written_i) begin
        count_jobs_q <= count_jobs_q + 32'd1;
      end
      if (write_global && (aw_addr_q[7:0] == MZ_R_CNT_CBS[7:0])) begin
        count_cbs_q <= 32'd0;
      end else if (mz_jfe_regs_cb_decoded_i) begin
        count_cbs_q <= count_cbs_q + 32'd1;
      end
      if (write_global && (aw_addr_q[7:0] == MZ_R_CNT_CB_FAIL[7:0])) begin
        count_cb_fail_q <= 32'd0;
      end else if (mz_jfe_regs_cb_failed_i) begin
        count_cb_fail_q <= count_cb_fail_q + 32'd1;
      end
      if (write_global && (aw_addr_q[7:0] == MZ_R_CNT_AXI_ERR[7:0])) begin
        count_axi_err_q <= 32'd0;
      end else begin
        count_axi_err_q <= count_axi_err_q + {30'd0, axi_err_sum};
      end

      // control, command and error bits
      if (write_global && (aw_addr_q[7:0] == MZ_R_CTRL[7:0]) && w_strb_q[0]) begin
        mz_jfe_regs_stop_o <= w_data_q[MZ_CTRL_STOP];
      end
      if (write_global && (aw_addr_q[7:0] == MZ_R_CMD[7:0])) begin
        mz_jfe_regs_discard_o     <= w_strb_q[0] && w_data_q[MZ_CMD_DISCARD];
        mz_jfe_regs_drain_clear_o <= w_strb_q[0] && w_data_q[MZ_CMD_DRAIN_CLEAR];
        mz_jfe_regs_drain_index_o <= w_data_q[MZ_CMD_DRAIN_INDEX+:3];
      end
      error_seen_q <= error_seen_q | {
        mz_jfe_regs_in_rd_err_i,
        mz_jfe_regs_data_err_i,
        mz_jfe_regs_harq_wr_err_i,
        mz_jfe_regs_harq_rd_err_i
      };
      if (write_global && (aw_addr_q[7:0] == MZ_R_ERR[7:0]) && w_strb_q[1]) begin
        error_seen_q <= (error_seen_q & ~w_data_q[11:8]) | {
          mz_jfe_regs_in_rd_err_i,
          mz_jfe_regs_data_err_i,
          mz_jfe_regs_harq_wr_err_i,
          mz_jfe_regs_harq_rd_err_i
        };
      end
    end
  end

  // QUEUE REGISTERS
  wire [NQ*32-1:0] queue_read_sq_base_lo;
  wire [NQ*32-1:0] queue_read_sq_base_hi;
  wire [NQ*32-1:0] queue_read_cq_base_lo;
  wire [NQ*32-1:0] queue_read_cq_base_hi;
  wire [NQ*32-1:0] queue_read_ctrl;
  wire [NQ*32-1:0] queue_read_status;
  wire [NQ-1:0] queue_irq_en;
  wire [NQ-1:0] queue_base_refused;
  wire [NQ-1:0] queue_cq_refused;
  wire [NQ-1:0] queue_sq_refused;

  genvar queue;

  generate
    for (queue = 0; queue < NQ; queue = queue + 1) begin : g_queue
      reg  [63:0] sq_base_q;
      reg  [15:0] sq_size_q;
      reg  [15:0] sq_head_q;
      reg  [15:0] sq_fetch_q;  // runs ahead of SQ_HEAD by the fetches in flight
      reg  [15:0] sq_tail_q;
      reg  [63:0] cq_base_q;
      reg  [15:0] cq_size_q;
      reg  [15:0] cq_head_q;
      reg  [15:0] cq_tail_q;
      reg  [41:0] sq_base_up_q;
      reg  [41:0] cq_base_up_q;
      reg  [63:0] cq_ring_base_q;  // CQ_BASE a cycle late, paired with cq_base_up_q
      reg  [63:0] sq_addr_q;
      reg  [15:0] sq_fetch_step_q;  // fetch index + 1
      reg         sq_fetch_wrap_q;  // fetch index + 1 equals SQ_SIZE
      reg         cq_room_q;
      reg  [15:0] cq_tail_step_q;  // CQ_TAIL + 1
      reg         cq_tail_wrap_q;  // CQ_TAIL + 1 equals CQ_SIZE
      reg         enable_q;
      reg         abort_q;
      reg         halted_q;
      reg  [ 7:0] err_code_q;
      reg         irq_en_q;

      wire        hit = write_queue && (write_queue_index == queue);
      wire        ring_open = !enable_q && (!mz_jfe_regs_busy_i[queue] || halted_q);
      wire        base_open = !enable_q && !mz_jfe_regs_busy_i[queue];
      // SQ_HEAD and SQ_SIZE are refused while a fetch is in flight, because its beat advances SQ_HEAD.
      wire        sq_settled = (sq_fetch_q == sq_head_q);
      wire        sq_open = ring_open && sq_settled;
      // CQ_TAIL and CQ_SIZE are refused while a record is out, because its response advances the tail.
      wire        cq_open = ring_open && !mz_jfe_regs_cpl_out_i[queue];
      wire        base_offset = (write_offset == MZ_RQ_SQ_BASE_LO[5:0]) ||
          (write_offset == MZ_RQ_SQ_BASE_HI[5:0]) || (write_offset == MZ_RQ_CQ_BASE_LO[5:0]) ||
          (write_offset == MZ_RQ_CQ_BASE_HI[5:0]);
      wire        cq_offset = (write_offset == MZ_RQ_CQ_SIZE[5:0]) ||
          (write_offset == MZ_RQ_CQ_TAIL[5:0]);
      wire        sq_offset = (write_offset == MZ_RQ_SQ_SIZE[5:0]) ||
          (write_offset == MZ_RQ_SQ_HEAD[5:0]);
      wire [31:0] ctrl_value = merge({30'd0, abort_q, enable_q}, w_data_q, strb_mask);
      wire        enabling = hit && (write_offset == MZ_RQ_CTRL[5:0]) && ctrl_value[MZ_QCTRL_ENABLE] &&
          !enable_q;
      wire [15:0] sq_fetch_next = sq_fetch_wrap_q ? 16'd0 : sq_fetch_step_q;
      wire [15:0] sq_head_step = sq_head_q + 16'd1;
      wire [15:0] sq_head_next = (sq_head_step == sq_size_q) ? 16'd0 : sq_head_step;
      wire [15:0] sq_head_written = merge16(sq_head_q, low_data, low_mask);
      wire [15:0] cq_tail_next = cq_tail_wrap_q ? 16'd0 : cq_tail_step_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sq_base_q  <= 64'd0;
          sq_size_q  <= 16'd0;
          sq_head_q  <= 16'd0;
          sq_fetch_q <= 16'd0;
          sq_tail_q  <= 16'd0;
          cq_base_q  <= 64'd0;
          cq_size_q  <= 16'd0;
          cq_head_q  <= 16'd0;
          cq_tail_q  <= 16'd0;
          enable_q   <= 1'b0;
          abort_q    <= 1'b0;
          halted_q   <= 1'b0;
          err_code_q <= 8'd0;
          irq_en_q   <= 1'b0;
        end else begin
          // software writes
          if (hit) begin
            case (write_offset)
              MZ_RQ_SQ_BASE_LO[5:0]:
              if (base_open) sq_base_q[31:0] <= merge(sq_base_q[31:0], w_data_q, strb_mask);
              MZ_RQ_SQ_BASE_HI[5:0]:
              if (base_open) sq_base_q[63:32] <= merge(sq_base_q[63:32], w_data_q, strb_mask);
              MZ_RQ_SQ_SIZE[5:0]:
              if (sq_open) sq_size_q <= merge16(sq_size_q, low_data, low_mask);
              MZ_RQ_SQ_HEAD[5:0]:
              if (sq_open) begin
                sq_head_q  <= sq_head_written;
                sq_fetch_q <= sq_head_written;
              end
              MZ_RQ_SQ_TAIL[5:0]: sq_tail_q <= merge16(sq_tail_q, low_data, low_mask);
              MZ_RQ_CQ_BASE_LO[5:0]:
              if (base_open) cq_base_q[31:0] <= merge(cq_base_q[31:0], w_data_q, strb_mask);
              MZ_RQ_CQ_BASE_HI[5:0]:
              if (base_open) cq_base_q[63:32] <= merge(cq_base_q[63:32], w_data_q, strb_mask);
              MZ_RQ_CQ_SIZE[5:0]:
              if (cq_open) cq_size_q <= merge16(cq_size_q, low_data, low_mask);
              MZ_RQ_CQ_HEAD[5:0]: cq_head_q <= merge16(cq_head_q, low_data, low_mask);
              MZ_RQ_CQ_TAIL[5:0]:
              if (cq_open) cq_tail_q <= merge16(cq_tail_q, low_data, low_mask);
              MZ_RQ_CTRL[5:0]: begin
                enable_q <= ctrl_value[MZ_QCTRL_ENABLE];
                abort_q  <= ctrl_value[MZ_QCTRL_ABORT];
              end
              MZ_RQ_IRQ_EN[5:0]: if (w_strb_q[0]) irq_en_q <= w_data_q[0];
              default: ;
            endcase
          end

          // enable: a new start clears a halt, a ring below two entries halts
          if (enabling) begin
            if (sq_size_q < 16'd2 || cq_size_q < 16'd2) begin
              halted_q   <= 1'b1;
              err_code_q <= 8'd3;
            end else begin
              halted_q   <= 1'b0;
              err_code_q <= 8'd0;
            end
          end

          // hardware updates
          if (mz_jfe_regs_sq_advance_i[queue]) begin
            sq_fetch_q <= sq_fetch_next;
          end
          if (mz_jfe_regs_sq_taken_i[queue]) begin
            sq_head_q <= sq_head_next;
          end
          if (mz_jfe_regs_cq_advance_i[queue]) begin
            cq_tail_q <= cq_tail_next;
          end
          if (mz_jfe_regs_halt_i[queue]) begin
            halted_q   <= 1'b1;
            err_code_q <= mz_jfe_regs_halt_code_i[queue*8+:8];
          end
        end
      end

      // NEXT FETCH
      // The step and wrap flag of the fetch index are loaded from its next value, with the advance
      // applied last.
      wire [15:0] sq_size_d = (hit && sq_open && write_offset == MZ_RQ_SQ_SIZE[5:0]) ?
          merge16(sq_size_q, low_data, low_mask) : sq_size_q;
      wire [15:0] sq_fetch_held = (hit && sq_open && write_offset == MZ_RQ_SQ_HEAD[5:0]) ?
          sq_head_written : sq_fetch_q;
      wire [15:0] sq_fetch_held_step = sq_fetch_held + 16'd1;
      wire [15:0] sq_fetch_next_step = sq_fetch_wrap_q ? 16'd1 : sq_fetch_step_q + 16'd1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sq_fetch_step_q <= 16'd1;
          sq_fetch_wrap_q <= 1'b0;
        end else if (mz_jfe_regs_sq_advance_i[queue]) begin
          sq_fetch_step_q <= sq_fetch_next_step;
          sq_fetch_wrap_q <= (sq_fetch_next_step == sq_size_d);
        end else begin
          sq_fetch_step_q <= sq_fetch_held_step;
          sq_fetch_wrap_q <= (sq_fetch_held_step == sq_size_d);
        end
      end

      // RING ADDRESSES
      // The base_up registers follow a base write one cycle late, and sq_addr_q follows SQ_BASE two
      // cycles late and the fetch index one. A base write is taken only while the queue is disabled and
      // holds no job, and enabling takes another write at least three cycles later, so neither a fetch
      // nor a completion address is formed from a stale pair. The completion address takes its base
      // from cq_ring_base_q, of the same cycle as cq_base_up_q, which then always equals CQ_BASE.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sq_base_up_q   <= 42'd1;
          cq_base_up_q   <= 42'd1;
          cq_ring_base_q <= 64'd0;
          sq_addr_q      <= 64'd0;
        end else begin
          sq_base_up_q   <= sq_base_q[63:22] + 42'd1;
          cq_base_up_q   <= cq_base_q[63:22] + 42'd1;
          cq_ring_base_q <= cq_base_q;
          if (mz_jfe_regs_sq_advance_i[queue]) begin
            sq_addr_q <= ring_addr(sq_base_q, sq_base_up_q, sq_fetch_next);
          end else begin
            sq_addr_q <= ring_addr(sq_base_q, sq_base_up_q, sq_fetch_q);
          end
        end
      end

      // CQ ROOM
      // The room flag is computed from the pointers' next values, so that it holds in every cycle. The
      // flag and the tail's step and wrap registers are worked out for an advance and for a held tail
      // in parallel, and the advance selects between them last, because it arrives late.
      wire        cq_write = hit && cq_open;
      wire [15:0] cq_size_d = (cq_write && write_offset == MZ_RQ_CQ_SIZE[5:0]) ?
          merge16(cq_size_q, low_data, low_mask) : cq_size_q;
      wire [15:0] cq_head_d = (hit && write_offset == MZ_RQ_CQ_HEAD[5:0]) ?
          merge16(cq_head_q, low_data, low_mask) : cq_head_q;
      wire [15:0] cq_tail_held = (cq_write && write_offset == MZ_RQ_CQ_TAIL[5:0]) ?
          merge16(cq_tail_q, low_data, low_mask) : cq_tail_q;
      wire [15:0] cq_tail_held_step = cq_tail_held + 16'd1;
      wire [15:0] cq_tail_next_step = cq_tail_wrap_q ? 16'd1 : cq_tail_step_q + 16'd1;
      wire        cq_room_held = (((cq_tail_held_step == cq_size_d) ? 16'd0 : cq_tail_held_step) !=
          cq_head_d);
      wire        cq_room_advanced = (((cq_tail_next_step == cq_size_d) ? 16'd0 : cq_tail_next_step) !=
          cq_head_d);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cq_room_q      <= 1'b1;
          cq_tail_step_q <= 16'd1;
          cq_tail_wrap_q <= 1'b0;
        end else if (mz_jfe_regs_cq_advance_i[queue]) begin
          cq_room_q      <= cq_room_advanced;
          cq_tail_step_q <= cq_tail_next_step;
          cq_tail_wrap_q <= (cq_tail_next_step == cq_size_d);
        end else begin
          cq_room_q      <= cq_room_held;
          cq_tail_step_q <= cq_tail_held_step;
          cq_tail_wrap_q <= (cq_tail_held_step == cq_size_d);
        end
      end

      assign mz_jfe_regs_sq_base_o[queue*64+:64] = sq_base_q;
      assign mz_jfe_regs_sq_size_o[queue*16+:16] = sq_size_q;
      assign mz_jfe_regs_sq_head_o[queue*16+:16] = sq_head_q;
      assign mz_jfe_regs_sq_fetch_o[queue*16+:16] = sq_fetch_q;
      assign mz_jfe_regs_sq_tail_o[queue*16+:16] = sq_tail_q;
      assign mz_jfe_regs_cq_base_o[queue*64+:64] = cq_base_q;
      assign mz_jfe_regs_cq_size_o[queue*16+:16] = cq_size_q;
      assign mz_jfe_regs_cq_head_o[queue*16+:16] = cq_head_q;
      assign mz_jfe_regs_cq_tail_o[queue*16+:16] = cq_tail_q;
      assign mz_jfe_regs_sq_addr_o[queue*64+:64] = sq_addr_q;
      assign mz_jfe_regs_cq_addr_o[queue*64+:64] = ring_addr(cq_ring_base_q, cq_base_up_q, cq_tail_q);
      assign mz_jfe_regs_cq_room_o[queue] = cq_room_q;
      assign mz_jfe_regs_enable_o[queue] = enable_q;
      assign mz_jfe_regs_abort_o[queue] = abort_q;
      assign mz_jfe_regs_halted_o[queue] = halted_q;
      assign mz_jfe_regs_cpl_halt_o[queue] = halted_q && (err_code_q == 8'd2);
      assign queue_irq_en[queue] = irq_en_q;
      assign queue_base_refused[queue] = hit && base_offset && !base_open;
      assign queue_cq_refused[queue] = hit && cq_offset && ring_open && mz_jfe_regs_cpl_out_i[queue];
      assign queue_sq_refused[queue] = hit && sq_offset && ring_open && !sq_settled;
      assign mz_jfe_regs_cq_write_o[queue] = hit && cq_offset && ring_open;
      assign queue_read_sq_base_lo[queue*32+:32] = sq_base_q[31:0];
      assign queue_read_sq_base_hi[queue*32+:32] = sq_base_q[63:32];
      assign queue_read_cq_base_lo[queue*32+:32] = cq_base_q[31:0];
      assign queue_read_cq_base_hi[queue*32+:32] = cq_base_q[63:32];
      assign queue_read_ctrl[queue*32+:32] = {30'd0, abort_q, enable_q};
      assign queue_read_status[queue*32+:32] = {
        16'd0,
        err_code_q,
        4'd0,
        mz_jfe_regs_cpl_out_i[queue],
        mz_jfe_regs_busy_i[queue],
        abort_q && !mz_jfe_regs_busy_i[queue],
        halted_q
      };
    end
  endgenerate

  assign write_refused = (|queue_base_refused) || (|queue_cq_refused) || (|queue_sq_refused);

  // INTERRUPTS
  integer irq_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 8'd0;
    end else begin
      for (irq_index = 0; irq_index < NQ; irq_index = irq_index + 1) begin
        irq[irq_index] <= queue_irq_en[irq_index] && (mz_jfe_regs_halted_o[irq_index] ||
            (mz_jfe_regs_cq_tail_o[irq_index*16+:16] != mz_jfe_regs_cq_head_o[irq_index*16+:16]));
      end
    end
  end

  // READ DATA
  wire [ 2:0] read_queue = s_axil_araddr[8:6] - 3'd4;
  wire        read_is_queue = (s_axil_araddr[11:8] == 4'h1) || (s_axil_araddr[11:8] == 4'h2);
  reg  [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    if (s_axil_araddr[11:8] == 4'h0) begin
      case (s_axil_araddr[7:0])
        MZ_R_ID[7:0]: read_value = MZ_ID_VALUE;
        MZ_R_CAPS[7:0]: read_value = CAPS_VALUE;
        MZ_R_CTRL[7:0]: read_value = {31'd0, mz_jfe_regs_stop_o};
        MZ_R_STATUS[7:0]:
        read_value = {
          16'd0,
          mz_jfe_regs_held_tag_i,
          5'd0,
          mz_jfe_regs_closed_i,
          mz_jfe_regs_held_i,
          mz_jfe_regs_idle_i
        };
        MZ_R_ERR[7:0]: read_value = {20'd0, error_seen_q, mz_jfe_regs_halted_o};
        MZ_R_DRAIN[7:0]: read_value = {24'd0, mz_jfe_regs_drain_valid_i};
        MZ_R_CNT_JOBS[7:0]: read_value = count_jobs_q;
        MZ_R_CNT_CBS[7:0]: read_value = count_cbs_q;
        MZ_R_CNT_CB_FAIL[7:0]: read_value = count_cb_fail_q;
        MZ_R_CNT_AXI_ERR[7:0]: read_value = count_axi_err_q;
        default: begin
          if (s_axil_araddr[7:5] == 3'b010 && s_axil_araddr[1:0] == 2'b00) begin
            read_value = {
              mz_jfe_regs_drain_count_i[s_axil_araddr[4:2]*16+:16],
              8'd0,
              mz_jfe_regs_drain_tag_i[s_axil_araddr[4:2]*8+:8]
            };
          end
        end
      endcase
    end else if (read_is_queue) begin
      case (s_axil_araddr[5:0])
        MZ_RQ_SQ_BASE_LO[5:0]: read_value = queue_read_sq_base_lo[read_queue*32+:32];
        MZ_RQ_SQ_BASE_HI[5:0]: read_value = queue_read_sq_base_hi[read_queue*32+:32];
        MZ_RQ_SQ_SIZE[5:0]: read_value = {16'd0, mz_jfe_regs_sq_size_o[read_queue*16+:16]};
        MZ_RQ_SQ_HEAD[5:0]: read_value = {16'd0, mz_jfe_regs_sq_head_o[read_queue*16+:16]};
        MZ_RQ_SQ_TAIL[5:0]: read_value = {16'd0, mz_jfe_regs_sq_tail_o[read_queue*16+:16]};
        MZ_RQ_CQ_BASE_LO[5:0]: read_value = queue_read_cq_base_lo[read_queue*32+:32];
        MZ_RQ_CQ_BASE_HI[5:0]: read_value = queue_read_cq_base_hi[read_queue*32+:32];
        MZ_RQ_CQ_SIZE[5:0]: read_value = {16'd0, mz_jfe_regs_cq_size_o[read_queue*16+:16]};
        MZ_RQ_CQ_HEAD[5:0]: read_value = {16'd0, mz_jfe_regs_cq_head_o[read_queue*16+:16]};
        MZ_RQ_CQ_TAIL[5:0]: read_value = {16'd0, mz_jfe_regs_cq_tail_o[read_queue*16+:16]};
        MZ_RQ_CTRL[5:0]: read_value = queue_read_ctrl[read_queue*32+:32];
        MZ_RQ_STATUS[5:0]: read_value = queue_read_status[read_queue*32+:32];
        MZ_RQ_IRQ_EN[5:0]: read_value = {31'd0, queue_irq_en[read_queue]};
        default: read_value = 32'd0;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= 32'd0;
    end else if (ar_fire) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rdata  <= read_value;
    end else if (s_axil_rvalid && s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

endmodule
