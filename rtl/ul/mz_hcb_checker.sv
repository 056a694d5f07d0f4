// Handshake, prefetch and write-back accounting assertions for mz_hcb.
module mz_hcb_checker (
    input logic        clk,
    input logic        rst_n,
    // DMA CLIENTS
    input logic        mz_hcb_rdreq_valid_o,
    input logic        mz_hcb_rdreq_ready_i,
    input logic [63:0] mz_hcb_rdreq_addr_o,
    input logic [15:0] mz_hcb_rdreq_beats_o,
    input logic        mz_hcb_rdreq_first_o,
    input logic [15:0] mz_hcb_rdreq_area_o,
    input logic        mz_hcb_rd_valid_i,
    input logic        mz_hcb_rd_ready_o,
    input logic        mz_hcb_wrreq_valid_o,
    input logic        mz_hcb_wrreq_ready_i,
    input logic [63:0] mz_hcb_wrreq_addr_o,
    input logic [15:0] mz_hcb_wrreq_beats_o,
    input logic [15:0] mz_hcb_wrreq_tag_o,
    input logic        mz_hcb_wrreq_last_o,
    input logic        mz_hcb_wr_valid_o,
    input logic        mz_hcb_wr_ready_i,
    input logic        mz_hcb_wrrsp_valid_i,
    input logic [15:0] mz_hcb_wrrsp_tag_i,
    input logic        mz_hcb_hz_valid_o,
    input logic        mz_hcb_hz_ready_i,
    input logic [63:0] mz_hcb_hz_addr_o,
    input logic [15:0] mz_hcb_hz_bytes_o,
    input logic [15:0] mz_hcb_hz_tag_o,
    // RATE RECOVERY SIDE
    input logic        mz_hcb_pf_valid_i,
    input logic        mz_hcb_pf_ready_o,
    input logic        mz_hcb_walk_valid_i,
    input logic        mz_hcb_walk_ready_o,
    input logic        walk_keep,
    input logic [15:0] walk_tag,
    input logic        mz_hcb_chk_valid_i,
    input logic        mz_hcb_chk_ready_o,
    input logic        mz_hcb_chk_read_i,
    input logic        mz_hcb_chk_stride_i,
    input logic        mz_hcb_dec_valid_o,
    input logic        mz_hcb_dec_ready_i,
    input logic        mz_hcb_verdict_valid_o,
    input logic        mz_hcb_wb_valid_o,
    input logic [15:0] wb_tag,
    input logic        mz_hcb_wb_wr_err_o,
    // INTERNALS
    input logic        st_valid,
    input logic        st_pop,
    input logic [ 8:0] pf_inflight,
    input logic [ 8:0] pf_count,
    input logic [ 2:0] wb_used,
    input logic        wb_head_done,
    input logic [15:0] wb_head_tag,
    input logic [15:0] wb_rsp_tag,
    input logic [ 6:0] wb_unreq,
    input logic [ 6:0] wb_staged,
    input logic        wb_settle
);

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !mz_hcb_rdreq_valid_o && !mz_hcb_wrreq_valid_o && !mz_hcb_hz_valid_o && !mz_hcb_wr_valid_o && !mz_hcb_dec_valid_o && !mz_hcb_wb_valid_o)
  else mz_check_pkg::fail("hcb: a_quiet_in_reset");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        mz_hcb_rdreq_valid_o,
        mz_hcb_rd_ready_o,
        mz_hcb_wrreq_valid_o,
        mz_hcb_wr_valid_o,
        mz_hcb_hz_valid_o,
        mz_hcb_pf_ready_o,
        mz_hcb_walk_ready_o,
        mz_hcb_chk_ready_o,
        mz_hcb_dec_valid_o,
        mz_hcb_verdict_valid_o,
        mz_hcb_wb_valid_o
      }
  ))
  else mz_check_pkg::fail("hcb: a_known_controls");

  // REQUEST HANDSHAKES
  a_rdreq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_hcb_rdreq_valid_o && !mz_hcb_rdreq_ready_i |=> mz_hcb_rdreq_valid_o && $stable(
      {mz_hcb_rdreq_addr_o, mz_hcb_rdreq_beats_o,
                                                                 mz_hcb_rdreq_first_o, mz_hcb_rdreq_area_o}))
  else mz_check_pkg::fail("hcb: a_rdreq_held");

  a_wrreq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_hcb_wrreq_valid_o && !mz_hcb_wrreq_ready_i |=> mz_hcb_wrreq_valid_o && $stable(
      {mz_hcb_wrreq_addr_o, mz_hcb_wrreq_beats_o, mz_hcb_wrreq_tag_o,
                                                                 mz_hcb_wrreq_last_o}))
  else mz_check_pkg::fail("hcb: a_wrreq_held");

  a_hz_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_hcb_hz_valid_o && !mz_hcb_hz_ready_i |=> mz_hcb_hz_valid_o && $stable(
      {mz_hcb_hz_addr_o, mz_hcb_hz_bytes_o, mz_hcb_hz_tag_o}
  ))
  else mz_check_pkg::fail("hcb: a_hz_held");

  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n) mz_hcb_wr_valid_o && !mz_hcb_wr_ready_i |=> mz_hcb_wr_valid_o)
  else mz_check_pkg::fail("hcb: a_wr_held");

  a_dec_held :
  assert property (@(posedge clk) disable iff (!rst_n) mz_hcb_dec_valid_o && !mz_hcb_dec_ready_i |=> mz_hcb_dec_valid_o)
  else mz_check_pkg::fail("hcb: a_dec_held");

  a_read_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_hcb_rdreq_valid_o |-> mz_hcb_rdreq_beats_o >= 16'd1 && mz_hcb_rdreq_beats_o <= 16'd32 && mz_hcb_rdreq_addr_o[5:0] == 6'd0)
  else mz_check_pkg::fail("hcb: a_read_shape");

  // The first request of a block gives the whole area, which its own beats never exceed
  a_read_area :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_hcb_rdreq_valid_o && mz_hcb_rdreq_first_o |-> mz_hcb_rdreq_area_o >= mz_hcb_rdreq_beats_o && mz_hcb_rdreq_area_o <= 16'd1024)
  else mz_check_pkg::fail("hcb: a_read_area");

  a_write_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_hcb_wrreq_valid_o |-> mz_hcb_wrreq_beats_o >= 16'd1 && mz_hcb_wrreq_beats_o <= 16'd32 && mz_hcb_wrreq_addr_o[5:0] == 6'd0)
  else mz_check_pkg::fail("hcb: a_write_shape");

  a_hazard_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_hcb_hz_valid_o |-> mz_hcb_hz_addr_o[5:0] == 6'd0 && mz_hcb_hz_bytes_o[5:0] == 6'd0 && mz_hcb_hz_bytes_o != 16'd0)
  else mz_check_pkg::fail("hcb: a_hazard_shape");

  // PREFETCH
  // Requests are made only into free FIFO space, so read data is never refused.
  a_prefetch_space :
  assert property (@(posedge clk) disable iff (!rst_n) pf_inflight + pf_count <= 10'd256)
  else mz_check_pkg::fail("hcb: a_prefetch_space");

  a_read_data_taken :
  assert property (@(posedge clk) disable iff (!rst_n) mz_hcb_rd_valid_i |-> mz_hcb_rd_ready_o)
  else mz_check_pkg::fail("hcb: a_read_data_taken");

  a_stored_when_popped :
  assert property (@(posedge clk) disable iff (!rst_n) st_pop |-> st_valid)
  else mz_check_pkg::fail("hcb: a_stored_when_popped");

  a_stored_only_when_combining :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_pop |-> mz_hcb_chk_valid_i && mz_hcb_chk_ready_o && mz_hcb_chk_read_i && mz_hcb_chk_stride_i)
  else mz_check_pkg::fail("hcb: a_stored_only_when_combining");

  // WRITE-BACK
  // Write-backs share ID 8, so responses return in request order and belong to the oldest block.
  a_response_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_hcb_wrrsp_valid_i && !wb_head_done |-> wb_used != 3'd0 && mz_hcb_wrrsp_tag_i == wb_head_tag)
  else mz_check_pkg::fail("hcb: a_response_in_order");

  a_response_owner :
  assert property (@(posedge clk) disable iff (!rst_n) mz_hcb_wrrsp_valid_i |-> mz_hcb_wrrsp_tag_i == wb_rsp_tag)
  else mz_check_pkg::fail("hcb: a_response_owner");

  // KEPT BLOCKS
  // A block with HARQ_KEEP opens no hazard entry, makes no write request and reports no write
  // error. Tags are unique among live blocks, so a set of the kept ones is enough.
  bit kept[bit [15:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept.delete();
    end else begin
      if (mz_hcb_walk_valid_i && mz_hcb_walk_ready_o && walk_keep) begin
        kept[walk_tag] = 1'b1;
      end
      if (mz_hcb_wb_valid_o && kept.exists(wb_tag)) begin
        kept.delete(wb_tag);
      end
    end
  end

  a_keep_no_entry :
  assert property (@(posedge clk) disable iff (!rst_n) mz_hcb_walk_valid_i && walk_keep |-> !mz_hcb_hz_valid_o)
  else mz_check_pkg::fail("hcb: a_keep_no_entry");

  a_keep_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) mz_hcb_wrreq_valid_o |-> !kept.exists(mz_hcb_wrreq_tag_o))
  else mz_check_pkg::fail($sformatf("hcb: a_keep_no_request, tag %h", mz_hcb_wrreq_tag_o));

  a_keep_no_write_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_hcb_wb_valid_o && kept.exists(wb_tag) |-> !mz_hcb_wb_wr_err_o)
  else mz_check_pkg::fail("hcb: a_keep_no_write_error");

  c_keep_event :
  cover property (@(posedge clk) disable iff (!rst_n) mz_hcb_wb_valid_o && kept.exists(wb_tag));

  a_block_queue_range :
  assert property (@(posedge clk) disable iff (!rst_n) wb_used <= 3'd4)
  else mz_check_pkg::fail("hcb: a_block_queue_range");

  a_unrequested_staged :
  assert property (@(posedge clk) disable iff (!rst_n) wb_unreq <= 7'd64 && wb_staged <= 7'd64)
  else mz_check_pkg::fail("hcb: a_unrequested_staged");

  // A walk's first beat is taken only once the previous walk is fully requested, so no request
  // waits on the address sum with more than that beat unrequested.
  a_settle_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) wb_settle |-> wb_unreq == 7'd1)
  else mz_check_pkg::fail("hcb: a_settle_after_first");

  a_walk_open_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      mz_hcb_hz_valid_o && mz_hcb_hz_ready_i |-> mz_hcb_walk_valid_i && mz_hcb_walk_ready_o && wb_used < 3'd4)
  else mz_check_pkg::fail("hcb: a_walk_open_needs_room");

  // COVER
  c_refill : cover property (@(posedge clk) disable iff (!rst_n)
      mz_hcb_rdreq_valid_o && mz_hcb_rdreq_ready_i && !mz_hcb_rdreq_first_o);
  c_staging_full : cover property (@(posedge clk) disable iff (!rst_n) wb_staged == 7'd64);
  c_verdict :
  cover property (@(posedge clk) disable iff (!rst_n) mz_hcb_verdict_valid_o);
  c_prefetch_start : cover property (@(posedge clk) disable iff (!rst_n) mz_hcb_pf_valid_i && mz_hcb_pf_ready_o);

endmodule

bind mz_hcb mz_hcb_checker u_hcb_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .mz_hcb_rdreq_valid_o  (mz_hcb_rdreq_valid_o),
    .mz_hcb_rdreq_ready_i  (mz_hcb_rdreq_ready_i),
    .mz_hcb_rdreq_addr_o   (mz_hcb_rdreq_addr_o),
    .mz_hcb_rdreq_beats_o  (mz_hcb_rdreq_beats_o),
    .mz_hcb_rdreq_first_o  (mz_hcb_rdreq_first_o),
    .mz_hcb_rdreq_area_o   (mz_hcb_rdreq_area_o),
    .mz_hcb_rd_valid_i     (mz_hcb_rd_valid_i),
    .mz_hcb_rd_ready_o     (mz_hcb_rd_ready_o),
    .mz_hcb_wrreq_valid_o  (mz_hcb_wrreq_valid_o),
    .mz_hcb_wrreq_ready_i  (mz_hcb_wrreq_ready_i),
    .mz_hcb_wrreq_addr_o   (mz_hcb_wrreq_addr_o),
    .mz_hcb_wrreq_beats_o  (mz_hcb_wrreq_beats_o),
    .mz_hcb_wrreq_tag_o    (mz_hcb_wrreq_tag_o),
    .mz_hcb_wrreq_last_o   (mz_hcb_wrreq_last_o),
    .mz_hcb_wr_valid_o     (mz_hcb_wr_valid_o),
    .mz_hcb_wr_ready_i     (mz_hcb_wr_ready_i),
    .mz_hcb_wrrsp_valid_i  (mz_hcb_wrrsp_valid_i),
    .mz_hcb_wrrsp_tag_i    (mz_hcb_wrrsp_tag_i),
    .mz_hcb_hz_valid_o     (mz_hcb_hz_valid_o),
    .mz_hcb_hz_ready_i     (mz_hcb_hz_ready_i),
    .mz_hcb_hz_addr_o      (mz_hcb_hz_addr_o),
    .mz_hcb_hz_bytes_o     (mz_hcb_hz_bytes_o),
    .mz_hcb_hz_tag_o       (mz_hcb_hz_tag_o),
    .mz_hcb_pf_valid_i     (mz_hcb_pf_valid_i),
    .mz_hcb_pf_ready_o     (mz_hcb_pf_ready_o),
    .mz_hcb_walk_valid_i   (mz_hcb_walk_valid_i),
    .mz_hcb_walk_ready_o   (mz_hcb_walk_ready_o),
    .walk_keep             (mz_hcb_walk_prm_i[MZ_P_HARQ_EN] && mz_hcb_walk_prm_i[MZ_P_HARQ_KEEP]),
    .walk_tag              ({2'b00, mz_hcb_walk_prm_i[MZ_P_JOB+:6], mz_hcb_walk_prm_i[MZ_P_CB+:8]}),
    .mz_hcb_chk_valid_i    (mz_hcb_chk_valid_i),
    .mz_hcb_chk_ready_o    (mz_hcb_chk_ready_o),
    .mz_hcb_chk_read_i     (mz_hcb_chk_read_i),
    .mz_hcb_chk_stride_i   (mz_hcb_chk_stride_i),
    .mz_hcb_dec_valid_o    (mz_hcb_dec_valid_o),
    .mz_hcb_dec_ready_i    (mz_hcb_dec_ready_i),
    .mz_hcb_verdict_valid_o(mz_hcb_verdict_valid_o),
    .mz_hcb_wb_valid_o     (mz_hcb_wb_valid_o),
    .wb_tag                ({2'b00, mz_hcb_wb_job_o, mz_hcb_wb_cb_o}),
    .mz_hcb_wb_wr_err_o    (mz_hcb_wb_wr_err_o),
    .st_valid              (st_valid),
    .st_pop                (st_pop),
    .pf_inflight           (u_pf.inflight_q),
    .pf_count              (u_pf.fifo_count),
    .wb_used               (u_wb.used_q),
    .wb_head_done          (u_wb.head_done),
    .wb_head_tag           ({2'b00, u_wb.job_q[u_wb.head_ptr_q], u_wb.cb_q[u_wb.head_ptr_q]}),
    .wb_rsp_tag            ({2'b00, u_wb.job_q[u_wb.rsp_ptr], u_wb.cb_q[u_wb.rsp_ptr]}),
    .wb_unreq              (u_wb.unreq_q),
    .wb_staged             (u_wb.stage_count),
    .wb_settle             (u_wb.settle_q)
);
