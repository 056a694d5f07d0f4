module mz_top_cover (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_llr_tvalid,
    input logic         s_axis_llr_tready,
    input logic [511:0] s_axis_llr_tdata,
    input logic [  7:0] s_axis_llr_tuser,
    input logic         s_axis_llr_tlast,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [  3:0] m_axi_awid,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [511:0] m_axi_wdata,
    input logic [ 63:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_arid,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  3:0] m_axi_rid,
    input logic [511:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [ 11:0] s_axil_awaddr,
    input logic [  2:0] s_axil_awprot,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic [ 31:0] s_axil_wdata,
    input logic [  3:0] s_axil_wstrb,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic [ 11:0] s_axil_araddr,
    input logic [  2:0] s_axil_arprot,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    input logic [  7:0] irq
);

  import mz_top_pkg::*;

  localparam int MAX_READS_OUT = MZ_MAX_RD_OUTSTANDING;
  localparam int MAX_WRITES_OUT = MZ_MAX_WR_OUTSTANDING;
  localparam int HARQ_WRITE_ID = 8;
  localparam int DESC_READ_ID = 0;
  localparam int HARQ_READ_ID = 1;
  localparam int INPUT_READ_ID = 2;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // POINTS
  // A point's name in the COVER lines is its enumeration name without P_, in lower case.
  typedef enum int {
    P_DECODE_QUEUE0,
    P_DECODE_QUEUE_LOW,
    P_ENCODE_QUEUE0,
    P_ENCODE_QUEUE_LOW,
    P_DECODE_QM1,
    P_DECODE_QM2,
    P_DECODE_QM4,
    P_DECODE_QM6,
    P_DECODE_QM8,
    P_ENCODE_QM1,
    P_ENCODE_QM2,
    P_ENCODE_QM4,
    P_ENCODE_QM6,
    P_ENCODE_QM8,
    P_DECODE_RV0,
    P_DECODE_RV1,
    P_DECODE_RV2,
    P_DECODE_RV3,
    P_ENCODE_RV0,
    P_ENCODE_RV1,
    P_ENCODE_RV2,
    P_ENCODE_RV3,
    P_DECODE_BG1,
    P_DECODE_BG2,
    P_ENCODE_BG1,
    P_ENCODE_BG2,
    P_DECODE_ZC2,
    P_DECODE_ZC384,
    P_ENCODE_ZC2,
    P_ENCODE_ZC384,
    P_DECODE_LIMITED_NCB,
    P_ENCODE_LIMITED_NCB,
    P_DECODE_ONE_CB,
    P_DECODE_MULTI_CB,
    P_ENCODE_ONE_CB,
    P_ENCODE_MULTI_CB,
    P_HARQ_COMBINE,
    P_HARQ_NEW_DATA,
    P_HARQ_READ_AFTER_WRITE,
    P_QUEUE0_DURING_DECODE,
    P_QUEUE0_DURING_ENCODE,
    P_ABORT_DECODE,
    P_ABORT_ENCODE,
    P_STATUS_OK,
    P_STATUS_DECODE_FAIL,
    P_STATUS_DESC_ERR,
    P_STATUS_ABORTED,
    P_STATUS_WRITE_ERR,
    P_STATUS_FETCH_ERR,
    P_STATUS_INPUT_ERR,
    P_SLVERR_DESC_READ,
    P_SLVERR_HARQ_READ,
    P_SLVERR_INPUT_READ,
    P_SLVERR_DATA_WRITE,
    P_SLVERR_STATUS_WRITE,
    P_SLVERR_OUTPUT_WRITE,
    P_SLVERR_RECORD_WRITE,
    P_SLVERR_HARQ_WRITE,
    P_SQ_WRAP,
    P_CQ_WRAP,
    P_CQ_FULL,
    P_EARLY_DECISION,
    P_READS_AT_MAX,
    P_WRITES_AT_MAX,
    P_IRQ_RAISED,
    P_IRQ_CLEARED,
    P_CBG_C_BELOW_N,
    P_CBG_ONE_CB,
    P_CBG_M1_ZERO,
    P_CBG_M1_ABOVE_ZERO,
    P_CBG_N2,
    P_CBG_N4,
    P_CBG_N6,
    P_CBG_N8,
    P_CBG_CTX_READ_SLVERR,
    P_CBG_CTX_MISMATCH,
    P_CBG_CTX_WRITE_SLVERR,
    P_CBG_DATA_SLVERR,
    P_CBG_DESC_ERR13,
    P_CBG_DESC_ERR14,
    P_CBG_DESC_ERR15,
    P_CBG_DESC_ERR16,
    P_CBG_CTX_REWRITE_SLVERR,
    P_CBG_ABORT_REFUSED,
    P_CBG_ABORT_BEFORE_CTX_READ,
    P_CBG_ABORT_COMPLETED,
    P_CBG_CTX_M_MISMATCH,
    P_ENC_CBG_WHOLE_BEATS,
    P_COUNT
  } point_t;

  int unsigned hits[P_COUNT];
  logic [P_COUNT-1:0] hit_now;  // points hit at the last edge

  function automatic void hit(point_t point);
    hits[point]++;
    hit_now[point] = 1'b1;
  endfunction

  // WRITE CLIENTS
  typedef enum int {
    KIND_HARQ,
    KIND_RECORD,
    KIND_DATA,
    KIND_STATUS,
    KIND_OUTPUT,
    KIND_CONTEXT,
    KIND_OTHER
  } write_kind_t;

  typedef struct {
    int id;
    longint unsigned addr;
    int beats;
    write_kind_t kind;
    int serial;  // HARQ write-backs only
    bit record_seen;
    logic [127:0] record;
    bit cbg;  // a write of a CBG decode job
  } write_burst_t;

  typedef struct {
    int id;
    longint unsigned addr;
    int beats;
    int beat;
  } read_burst_t;

  // JOBS
  // A job is live from its descriptor beat until its record beat.
  typedef struct {
    logic [511:0] desc;
    int queue;
    int index;
    int packets;
    bit started;
    bit ctx_read_error;
  } job_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int serial;
    bit answered;
  } harq_write_t;

  // A code block's HARQ prefetch is requested at its first ingress beat. The write-backs still
  // due their response at that beat are the ones its reads must wait for.
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int waits_for[$];
  } harq_request_t;

  // REGISTER SHADOWS
  longint unsigned sq_base[8];
  int sq_size[8];
  longint unsigned cq_base[8];
  int cq_size[8];
  int cq_head[8];
  int cq_tail[8];
  logic [1:0] queue_ctrl[8];
  int last_sq_index[8];
  int last_cq_index[8];

  logic [11:0] lite_addresses[$];
  logic [31:0] lite_data[$];
  logic [3:0] lite_strobes[$];

  job_t live[$];
  write_burst_t aw_bursts[$];  // accepted addresses still waiting for their data
  logic [127:0] w_words[$];  // first words of every accepted beat not yet matched
  bit w_lasts[$];
  int w_beat;
  write_burst_t b_due[16][$];
  read_burst_t r_due[16][$];
  harq_write_t harq_writes[$];
  harq_request_t harq_requests[$];
  int harq_serial;
  bit in_packet;
  int reads_out;
  int writes_out;
  int max_reads_out;
  int max_writes_out;
  logic [7:0] irq_last;

  // JOB FIELDS
  function automatic longint unsigned field(logic [511:0] desc, int position, int width);
    longint unsigned value = 0;
    for (int i = 0; i < width; i++) value[i] = desc[position+i];
    return value;
  endfunction

  function automatic int op_of(job_t job);
    return int'(field(job.desc, MZ_D_OP, 2));
  endfunction

  function automatic int blocks_of(job_t job);
    return int'(field(job.desc, MZ_D_C, 8));
  endfunction

  // Code-block groups: C' packets, and the context beat after the CB status records
  function automatic bit cbg_of(job_t job);
    return op_of(job) == 0 && field(job.desc, MZ_D_CBG_EN, 1) != 0;
  endfunction

  function automatic int packets_of(job_t job);
    int c = blocks_of(job);
    int n = int'(field(job.desc, MZ_D_CBG_MAX, 4));
    int cbgti = int'(field(job.desc, MZ_D_CBGTI, 8));
    int count = 0;
    if (!cbg_of(job)) return c;
    for (int r = 0; r < c; r++) begin
      int m = mz_dpi_cbg_group_of(c, n, r);
      if (m >= 0 && cbgti[m]) count++;
    end
    return count;
  endfunction

  function automatic longint unsigned context_of(job_t job);
    return field(job.desc, MZ_D_CBS_ADDR, 64) + 64 * ((blocks_of(job) + 3) / 4);
  endfunction

  function automatic longint unsigned rounded(longint unsigned bytes);
    return (bytes + 63) / 64 * 64;
  endfunction

  function automatic longint unsigned output_bytes(job_t job);
    longint unsigned c = blocks_of(job);
    longint unsigned ea_count = field(job.desc, MZ_D_EA_COUNT, 8);
    longint unsigned bits;
    if (op_of(job) == 0) return field(job.desc, MZ_D_TBS, 24) / 8;
    if (ea_count > c) ea_count = c;
    bits = ea_count * field(job.desc, MZ_D_EA, 16) + (c - ea_count) * field(job.desc, MZ_D_EB, 16);
    return (bits + 7) / 8;
  endfunction

  function automatic bit inside_area(longint unsigned addr, longint unsigned base,
                                     longint unsigned bytes);
    return addr >= base && addr < base + rounded(bytes);
  endfunction

  function automatic int sq_ring_of(longint unsigned addr);
    for (int q = 0; q < 8; q++)
    if (sq_size[q] > 1 && addr >= sq_base[q] && addr < sq_base[q] + 64 * sq_size[q]) return q;
    return -1;
  endfunction

  function automatic bit in_cq_ring(int q, longint unsigned addr);
    return cq_size[q] > 1 && addr >= cq_base[q] && addr < cq_base[q] + 64 * cq_size[q];
  endfunction

  function automatic bit queue_has_live(int q, int op);
    foreach (live[i]) if (live[i].queue == q && (op < 0 || op_of(live[i]) == op)) return 1;
    return 0;
  endfunction

  // REGISTER WRITES
  function automatic void apply_register(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe);
    int q;
    logic [11:0] offset;
    logic [31:0] mask;
    if (addr < MZ_R_QUEUE || addr >= MZ_R_QUEUE + 8 * MZ_R_QUEUE_STRIDE) return;
    q = (addr - MZ_R_QUEUE) / MZ_R_QUEUE_STRIDE;
    offset = (addr - MZ_R_QUEUE) % MZ_R_QUEUE_STRIDE;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strobe[b]}};
    case (offset)
      MZ_RQ_SQ_BASE_LO: sq_base[q][31:0] = (sq_base[q][31:0] & ~mask) | (data & mask);
      MZ_RQ_SQ_BASE_HI: sq_base[q][63:32] = (sq_base[q][63:32] & ~mask) | (data & mask);
      MZ_RQ_SQ_SIZE: sq_size[q] = int'(data[15:0]);
      MZ_RQ_SQ_HEAD: last_sq_index[q] = -1;
      MZ_RQ_CQ_BASE_LO: cq_base[q][31:0] = (cq_base[q][31:0] & ~mask) | (data & mask);
      MZ_RQ_CQ_BASE_HI: cq_base[q][63:32] = (cq_base[q][63:32] & ~mask) | (data & mask);
      MZ_RQ_CQ_SIZE: cq_size[q] = int'(data[15:0]);
      MZ_RQ_CQ_HEAD: cq_head[q] = int'(data[15:0]);
      MZ_RQ_CQ_TAIL: begin
        cq_tail[q] = int'(data[15:0]);
        last_cq_index[q] = -1;
      end
      MZ_RQ_CTRL: begin
        if (strobe[0] && data[MZ_QCTRL_ABORT] && !queue_ctrl[q][MZ_QCTRL_ABORT]) begin
          if (queue_has_live(q, 0)) hit(P_ABORT_DECODE);
          if (queue_has_live(q, 1)) hit(P_ABORT_ENCODE);
          note_abort(q);
        end
        if (strobe[0]) queue_ctrl[q] = data[1:0];
      end
      default: ;
    endcase
  endfunction

  // DESCRIPTOR BEATS
  function automatic void take_descriptor(longint unsigned addr, logic [511:0] data, bit error);
    job_t job;
    int q = sq_ring_of(addr);
    if (q < 0) return;
    job.desc = error ? '0 : data;
    job.queue = q;
    job.index = int'((addr - sq_base[q]) / 64);
    job.packets = 0;
    job.started = 0;
    job.ctx_read_error = 0;
    if (job.index == 0 && last_sq_index[q] == sq_size[q] - 1) hit(P_SQ_WRAP);
    note_descriptor(job);
    last_sq_index[q] = job.index;

    // Queue 0 arriving behind a running job of a lower queue
    if (q == 0 && !error) begin
      bit decode_running = 0;
      bit encode_running = 0;
      foreach (live[i]) begin
        if (live[i].queue != 0 && live[i].started) begin
          if (op_of(live[i]) == 0) decode_running = 1;
          else encode_running = 1;
        end
      end
      if (decode_running) hit(P_QUEUE0_DURING_DECODE);
      if (encode_running) hit(P_QUEUE0_DURING_ENCODE);
    end
    live.push_back(job);
  endfunction

  // JOB CROSSES
  covergroup job_cover with function sample (int op, int queue_class, int qm, int rv);
    operation: coverpoint op {bins decode = {0}; bins encode = {1};}
    class_of_queue: coverpoint queue_class {bins urgent = {0}; bins normal = {1};}
    modulation: coverpoint qm {bins order[] = {1, 2, 4, 6, 8};}
    redundancy: coverpoint rv {bins version[] = {[0 : 3]};}
    operation_queue: cross operation, class_of_queue;
    operation_modulation: cross operation, modulation;
    operation_redundancy: cross operation, redundancy;
  endgroup

  job_cover job_group = new();

  // JOB POINTS
  // Counted on the OKAY response of a record of status 0 or 1, so only jobs that ran in full
  function automatic void count_job(job_t job);
    int op = op_of(job);
    int bg = int'(field(job.desc, MZ_D_BG, 1));
    int zc = int'(field(job.desc, MZ_D_ZC, 9));
    int qm = int'(field(job.desc, MZ_D_QM, 4));
    int rv = int'(field(job.desc, MZ_D_RV, 2));
    int ncb = int'(field(job.desc, MZ_D_NCB, 16));
    int n = (bg ? 50 : 66) * zc;
    int c = blocks_of(job);
    bit encode = op == 1;
    hit(job.queue == 0 ? (encode ? P_ENCODE_QUEUE0 : P_DECODE_QUEUE0) :
        (encode ? P_ENCODE_QUEUE_LOW : P_DECODE_QUEUE_LOW));
    case (qm)
      1: hit(encode ? P_ENCODE_QM1 : P_DECODE_QM1);
      2: hit(encode ? P_ENCODE_QM2 : P_DECODE_QM2);
      4: hit(encode ? P_ENCODE_QM4 : P_DECODE_QM4);
      6: hit(encode ? P_ENCODE_QM6 : P_DECODE_QM6);
      8: hit(encode ? P_ENCODE_QM8 : P_DECODE_QM8);
      default: ;
    endcase
    hit(point_t'((encode ? P_ENCODE_RV0 : P_DECODE_RV0) + rv));
    hit(bg ? (encode ? P_ENCODE_BG2 : P_DECODE_BG2) : (encode ? P_ENCODE_BG1 : P_DECODE_BG1));
    if (zc == 2) hit(encode ? P_ENCODE_ZC2 : P_DECODE_ZC2);
    if (zc == 384) hit(encode ? P_ENCODE_ZC384 : P_DECODE_ZC384);
    if (ncb < n) hit(encode ? P_ENCODE_LIMITED_NCB : P_DECODE_LIMITED_NCB);
    if (c == 1) hit(encode ? P_ENCODE_ONE_CB : P_DECODE_ONE_CB);
    else hit(encode ? P_ENCODE_MULTI_CB : P_DECODE_MULTI_CB);
    if (!encode && field(job.desc, MZ_D_HARQ_EN, 1)) begin
      if (field(job.desc, MZ_D_NEW_DATA, 1)) hit(P_HARQ_NEW_DATA);
      else hit(P_HARQ_COMBINE);
    end
    if (!encode && field(job.desc, MZ_D_ED_EN, 1)) hit(P_EARLY_DECISION);
    job_group.sample(op, job.queue == 0 ? 0 : 1, qm, rv);
  endfunction

  // CBG POINTS
  function automatic void count_cbg(job_t job, logic [127:0] record);
    int c = blocks_of(job);
    int n = int'(field(job.desc, MZ_D_CBG_MAX, 4));
    int status = int'(record[MZ_C_STATUS+:8]);
    int m;
    case (status == 2 ? int'(record[MZ_C_DESC_ERR+:8]) : 0)
      13: hit(P_CBG_DESC_ERR13);
      14: hit(P_CBG_DESC_ERR14);
      15: hit(P_CBG_DESC_ERR15);
      16: hit(P_CBG_DESC_ERR16);
      default: ;
    endcase
    if (record[MZ_C_CBG_CTX_ERR] && !job.ctx_read_error) hit(P_CBG_CTX_MISMATCH);
    if (status != 0 && status != 1) return;
    m = n < c ? n : c;
    if (c < n) hit(P_CBG_C_BELOW_N);
    if (c == 1) hit(P_CBG_ONE_CB);
    if (c >= n && c % m == 0) hit(P_CBG_M1_ZERO);
    if (c % m != 0) hit(P_CBG_M1_ABOVE_ZERO);
    case (n)
      2: hit(P_CBG_N2);
      4: hit(P_CBG_N4);
      6: hit(P_CBG_N6);
      8: hit(P_CBG_N8);
      default: ;
    endcase
  endfunction

  // RECORDS
  function automatic void take_record(write_burst_t burst, bit okay);
    int q = burst.id;
    int status = int'(burst.record[MZ_C_STATUS+:8]);
    int index = int'(burst.record[MZ_C_SQ_INDEX+:16]);
    int slot = int'((burst.addr - cq_base[q]) / 64);
    job_t job;
    bit found = 0;
    foreach (live[i]) begin
      if (!found && live[i].queue == q && live[i].index == index) begin
        job = live[i];
        live.delete(i);
        found = 1;
      end
    end
    if (!okay) return;
    case (status)
      0: hit(P_STATUS_OK);
      1: hit(P_STATUS_DECODE_FAIL);
      2: hit(P_STATUS_DESC_ERR);
      3: hit(P_STATUS_ABORTED);
      4: hit(P_STATUS_WRITE_ERR);
      5: hit(P_STATUS_FETCH_ERR);
      6: hit(P_STATUS_INPUT_ERR);
      default: ;
    endcase
    if (found && (status == 0 || status == 1)) count_job(job);
    if (found && cbg_of(job)) count_cbg(job, burst.record);
    if (found) count_cbg_rules(job, burst.record);
    if (slot == 0 && last_cq_index[q] == cq_size[q] - 1) hit(P_CQ_WRAP);
    last_cq_index[q] = slot;
    if (cq_size[q] > 1) begin
      cq_tail[q] = (slot + 1) % cq_size[q];
      if ((cq_tail[q] + 1) % cq_size[q] == cq_head[q] && queue_has_live(q, -1)) hit(P_CQ_FULL);
    end
  endfunction

  // WRITE BURSTS
  function automatic write_kind_t kind_of(int id, longint unsigned addr);
    if (id == HARQ_WRITE_ID) return KIND_HARQ;
    if (id > 7) return KIND_OTHER;
    if (in_cq_ring(id, addr)) return KIND_RECORD;
    foreach (live[i]) begin
      if (live[i].queue == id) begin
        if (cbg_of(live[i]) && addr == context_of(live[i])) return KIND_CONTEXT;
        if (op_of(live[i]) == 0) begin
          if (inside_area(addr, field(live[i].desc, MZ_D_CBS_ADDR, 64), 16 * blocks_of(live[i])))
            return KIND_STATUS;
          if (inside_area(addr, field(live[i].desc, MZ_D_OUT_ADDR, 64), output_bytes(live[i])))
            return KIND_DATA;
        end else if (inside_area(addr, field(live[i].desc, MZ_D_OUT_ADDR, 64), output_bytes(live[i])))
          return KIND_OUTPUT;
      end
    end
    return KIND_OTHER;
  endfunction

  function automatic void accept_write_address();
    write_burst_t burst;
    burst.id = m_axi_awid;
    burst.addr = m_axi_awaddr;
    burst.beats = m_axi_awlen + 1;
    burst.kind = kind_of(burst.id, burst.addr);
    burst.cbg = 0;
    foreach (live[i]) if (live[i].queue == burst.id && cbg_of(live[i])) burst.cbg = 1;
    burst.serial = -1;
    burst.record_seen = 0;
    burst.record = '0;
    if (burst.kind == KIND_HARQ) begin
      harq_write_t write;
      write.lo = burst.addr;
      write.hi = burst.addr + 64 * burst.beats;
      write.serial = harq_serial++;
      write.answered = 0;
      harq_writes.push_back(write);
      burst.serial = write.serial;
    end
    aw_bursts.push_back(burst);
  endfunction

  // Beats may come before their address, so addresses and beats meet in order here
  function automatic void match_write_beats();
    while (aw_bursts.size() != 0 && w_words.size() != 0) begin
      logic [127:0] word = w_words.pop_front();
      bit last = w_lasts.pop_front();
      if (aw_bursts[0].kind == KIND_RECORD && w_beat == 0) begin
        aw_bursts[0].record = word;
        aw_bursts[0].record_seen = 1;
      end
      w_beat++;
      if (last) begin
        write_burst_t burst = aw_bursts.pop_front();
        b_due[burst.id].push_back(burst);
        w_beat = 0;
      end
    end
  endfunction

  function automatic void accept_write_response();
    write_burst_t burst;
    bit okay = m_axi_bresp == 2'b00;
    if (b_due[m_axi_bid].size() == 0) return;
    burst = b_due[m_axi_bid].pop_front();
    if (m_axi_bresp == RESP_SLVERR) begin
      case (burst.kind)
        KIND_HARQ: hit(P_SLVERR_HARQ_WRITE);
        KIND_RECORD: hit(P_SLVERR_RECORD_WRITE);
        KIND_DATA: hit(P_SLVERR_DATA_WRITE);
        KIND_STATUS: hit(P_SLVERR_STATUS_WRITE);
        KIND_OUTPUT: hit(P_SLVERR_OUTPUT_WRITE);
        KIND_CONTEXT: hit(P_CBG_CTX_WRITE_SLVERR);
        default: ;
      endcase
      if (burst.kind == KIND_DATA && burst.cbg) hit(P_CBG_DATA_SLVERR);
    end
    if (burst.kind == KIND_HARQ) begin
      foreach (harq_writes[i]) if (harq_writes[i].serial == burst.serial) harq_writes[i].answered = 1;
      while (harq_writes.size() != 0 && harq_writes[0].answered) void'(harq_writes.pop_front());
    end
    if (burst.kind == KIND_RECORD && burst.record_seen) take_record(burst, okay);
  endfunction

  // HARQ READS
  function automatic void request_harq_block();
    harq_request_t request;
    int found = -1;
    int r;
    longint unsigned stride;
    foreach (live[i]) begin
      if (found < 0 && op_of(live[i]) == 0 && field(live[i].desc, MZ_D_TAG, 8) == s_axis_llr_tuser &&
          live[i].packets < packets_of(live[i]))
        found = i;
    end
    if (found < 0) return;
    live[found].started = 1;
    r = live[found].packets;
    stride = rounded(field(live[found].desc, MZ_D_NCB, 16));
    request.lo = field(live[found].desc, MZ_D_HARQ_ADDR, 64) + r * stride;
    request.hi = request.lo + stride;
    foreach (harq_writes[i]) begin
      if (!harq_writes[i].answered && harq_writes[i].lo < request.hi && harq_writes[i].hi > request.lo)
        request.waits_for.push_back(harq_writes[i].serial);
    end
    if (request.waits_for.size() != 0) begin
      harq_requests.push_back(request);
      if (harq_requests.size() > 64) void'(harq_requests.pop_front());
    end
  endfunction

  function automatic void end_packet();
    foreach (live[i]) begin
      if (op_of(live[i]) == 0 && field(live[i].desc, MZ_D_TAG, 8) == s_axis_llr_tuser &&
          live[i].packets < packets_of(live[i])) begin
        live[i].packets++;
        return;
      end
    end
  endfunction

  function automatic bit write_answered(int serial);
    foreach (harq_writes[i]) if (harq_writes[i].serial == serial) return harq_writes[i].answered;
    return 1;
  endfunction

  function automatic void check_harq_read(longint unsigned lo, longint unsigned hi);
    for (int i = 0; i < harq_requests.size(); i++) begin
      if (harq_requests[i].lo < hi && harq_requests[i].hi > lo) begin
        bit all_answered = 1;
        foreach (harq_requests[i].waits_for[w])
        if (!write_answered(harq_requests[i].waits_for[w])) all_answered = 0;
        if (all_answered) hit(P_HARQ_READ_AFTER_WRITE);
        harq_requests.delete(i);
        return;
      end
    end
  endfunction

  // READ BURSTS
  function automatic void accept_read_address();
    read_burst_t burst;
    burst.id = m_axi_arid;
    burst.addr = m_axi_araddr;
    burst.beats = m_axi_arlen + 1;
    burst.beat = 0;
    r_due[burst.id].push_back(burst);
    if (burst.id == HARQ_READ_ID) check_harq_read(burst.addr, burst.addr + 64 * burst.beats);
    if (burst.id == INPUT_READ_ID) begin
      foreach (live[i]) begin
        if (op_of(live[i]) == 1 && inside_area(burst.addr, field(live[i].desc, MZ_D_IN_ADDR, 64),
                                              field(live[i].desc, MZ_D_TBS, 24) / 8))
          live[i].started = 1;
      end
    end
  endfunction

  function automatic void accept_read_beat();
    int id = m_axi_rid;
    bit error = m_axi_rresp[1];
    if (r_due[id].size() == 0) return;
    if (m_axi_rresp == RESP_SLVERR) begin
      if (id == DESC_READ_ID) hit(P_SLVERR_DESC_READ);
      if (id == HARQ_READ_ID) hit(P_SLVERR_HARQ_READ);
      if (id == INPUT_READ_ID) hit(P_SLVERR_INPUT_READ);
      foreach (live[i]) begin
        if (cbg_of(live[i]) && r_due[id][0].addr == context_of(live[i])) begin
          if (!live[i].ctx_read_error) hit(P_CBG_CTX_READ_SLVERR);
          live[i].ctx_read_error = 1;
        end
      end
    end
    if (id == DESC_READ_ID)
      take_descriptor(r_due[id][0].addr + 64 * r_due[id][0].beat, m_axi_rdata, error);
    r_due[id][0].beat++;
    if (m_axi_rlast) void'(r_due[id].pop_front());
  endfunction

  function automatic void clear_state();
    foreach (sq_base[q]) begin
      sq_base[q] = 0;
      sq_size[q] = 0;
      cq_base[q] = 0;
      cq_size[q] = 0;
      cq_head[q] = 0;
      cq_tail[q] = 0;
      queue_ctrl[q] = 0;
      last_sq_index[q] = -1;
      last_cq_index[q] = -1;
    end
    foreach (b_due[id]) b_due[id].delete();
    foreach (r_due[id]) r_due[id].delete();
    lite_addresses.delete();
    lite_data.delete();
    lite_strobes.delete();
    live.delete();
    aw_bursts.delete();
    w_words.delete();
    w_lasts.delete();
    harq_writes.delete();
    harq_requests.delete();
    clear_rule_state();
    w_beat = 0;
    in_packet = 0;
    reads_out = 0;
    writes_out = 0;
  endfunction

  // CBG CONTEXT RULES
  // Kept by queue and ring index, and the context writes by address, because a rewritten context
  // follows the first record's response, when the job is no longer live.
  bit rule_abort_first[int];  // ABORT written before the job's context read
  bit rule_ctx_read[int];
  bit rule_m_alone[int];  // the context read differs from the job in M alone
  bit rule_blocks_done[int];  // every scheduled block had its CB status issued at the ABORT write
  int rule_statuses[int];
  int rule_output_beats[int];
  int rule_ctx_key[longint unsigned];
  int rule_ctx_writes[int];
  int rule_ctx_write_of[16][$];  // context write number of each burst of an ID, 0 for others

  function automatic int key_of(job_t job);
    return job.queue * 65536 + job.index;
  endfunction

  function automatic void clear_rule_state();
    rule_abort_first.delete();
    rule_ctx_read.delete();
    rule_m_alone.delete();
    rule_blocks_done.delete();
    rule_statuses.delete();
    rule_output_beats.delete();
    rule_ctx_key.delete();
    rule_ctx_writes.delete();
    foreach (rule_ctx_write_of[id]) rule_ctx_write_of[id].delete();
  endfunction

  function automatic void note_descriptor(job_t job);
    int key = key_of(job);
    rule_abort_first[key] = queue_ctrl[job.queue][MZ_QCTRL_ABORT];
    rule_ctx_read[key] = 0;
    rule_m_alone[key] = 0;
    rule_blocks_done[key] = 0;
    rule_statuses[key] = 0;
    rule_output_beats[key] = 0;
    if (cbg_of(job)) begin
      rule_ctx_key[context_of(job)] = key;
      rule_ctx_writes[key] = 0;
    end
  endfunction

  function automatic void note_abort(int q);
    foreach (live[i]) begin
      int key = key_of(live[i]);
      if (live[i].queue != q || !cbg_of(live[i])) continue;
      if (!rule_ctx_read[key]) rule_abort_first[key] = 1;
      if (rule_statuses[key] >= packets_of(live[i])) rule_blocks_done[key] = 1;
    end
  endfunction

  function automatic void note_context_read();
    if (m_axi_arid != DESC_READ_ID) return;
    foreach (live[i]) begin
      int key = key_of(live[i]);
      if (!cbg_of(live[i]) || m_axi_araddr != context_of(live[i])) continue;
      if (rule_abort_first[key] && !rule_ctx_read[key]) hit(P_CBG_ABORT_BEFORE_CTX_READ);
      rule_ctx_read[key] = 1;
    end
  endfunction

  function automatic void note_context_beat();
    if (m_axi_rid != DESC_READ_ID || r_due[m_axi_rid].size() == 0 || m_axi_rresp != 2'b00) return;
    foreach (live[i]) begin
      if (cbg_of(live[i]) && r_due[m_axi_rid][0].addr == context_of(live[i]))
        rule_m_alone[key_of(live[i])] =
            field(m_axi_rdata, MZ_X_C, 8) == field(live[i].desc, MZ_D_C, 8) &&
            field(m_axi_rdata, MZ_X_TBS, 24) == field(live[i].desc, MZ_D_TBS, 24) &&
            field(m_axi_rdata, MZ_X_M, 4) != longint'(groups_of(live[i]));
    end
  endfunction

  function automatic int groups_of(job_t job);
    int n = int'(field(job.desc, MZ_D_CBG_MAX, 4));
    return n < blocks_of(job) ? n : blocks_of(job);
  endfunction

  // Scheduled blocks and G of an encode job, whose CBG fields apply to encode jobs too
  function automatic int scheduled_of(job_t job, int r);
    int m;
    if (field(job.desc, MZ_D_CBG_EN, 1) == 0) return 1;
    m = mz_dpi_cbg_group_of(blocks_of(job), int'(field(job.desc, MZ_D_CBG_MAX, 4)), r);
    return m >= 0 && field(job.desc, MZ_D_CBGTI, 8) >> m & 1;
  endfunction

  function automatic longint unsigned cbg_output_bits(job_t job);
    longint unsigned bits = 0;
    int j = 0;
    for (int r = 0; r < blocks_of(job); r++) begin
      if (!scheduled_of(job, r)) continue;
      bits += j < field(job.desc, MZ_D_EA_COUNT, 8) ? field(job.desc, MZ_D_EA, 16) : field(job.desc, MZ_D_EB, 16);
      j++;
    end
    return bits;
  endfunction

  function automatic void note_rule_write();
    int id = m_axi_awid;
    longint unsigned addr = m_axi_awaddr;
    int number = 0;
    if (id < 8 && rule_ctx_key.exists(addr)) number = ++rule_ctx_writes[rule_ctx_key[addr]];
    rule_ctx_write_of[id].push_back(number);
    foreach (live[i]) begin
      int key = key_of(live[i]);
      if (live[i].queue != id) continue;
      if (cbg_of(live[i]) && inside_area(addr, field(live[i].desc, MZ_D_CBS_ADDR, 64), 16 * blocks_of(live[i])))
        rule_statuses[key]++;
      // A tail beat would start right after the beats of G
      if (op_of(live[i]) == 1 && field(live[i].desc, MZ_D_CBG_EN, 1) != 0 &&
          inside_area(addr, field(live[i].desc, MZ_D_OUT_ADDR, 64), (cbg_output_bits(live[i]) + 7) / 8 + 64))
        rule_output_beats[key] += m_axi_awlen + 1;
    end
  endfunction

  function automatic void note_rule_response();
    int number;
    if (rule_ctx_write_of[m_axi_bid].size() == 0) return;
    number = rule_ctx_write_of[m_axi_bid].pop_front();
    if (number == 2 && m_axi_bresp == RESP_SLVERR) hit(P_CBG_CTX_REWRITE_SLVERR);
  endfunction

  // Taken at the record's response
  function automatic void count_cbg_rules(job_t job, logic [127:0] record);
    int key = key_of(job);
    int status = int'(record[MZ_C_STATUS+:8]);
    longint unsigned bits;
    if (cbg_of(job) && status == 3 && field(job.desc, MZ_D_CBS_ADDR, 6) != 0) hit(P_CBG_ABORT_REFUSED);
    if (cbg_of(job) && status == 3 && rule_blocks_done[key]) hit(P_CBG_ABORT_COMPLETED);
    if (cbg_of(job) && record[MZ_C_CBG_CTX_ERR] && rule_m_alone[key]) hit(P_CBG_CTX_M_MISMATCH);
    if (op_of(job) != 1 || field(job.desc, MZ_D_CBG_EN, 1) == 0 || status != 0) return;
    bits = cbg_output_bits(job);
    if (bits % 512 == 0 && !scheduled_of(job, blocks_of(job) - 1) && rule_output_beats[key] == bits / 512)
      hit(P_ENC_CBG_WHOLE_BEATS);
  endfunction

  // PORT ACTIVITY
  initial begin
    clear_state();
    harq_serial = 0;
    max_reads_out = 0;
    max_writes_out = 0;
    irq_last = 0;
    hit_now = '0;
  end

  always @(posedge clk) begin
    hit_now = '0;
    if (!rst_n) begin
      clear_state();
      irq_last = 0;
    end else begin
      // Register writes
      if (s_axil_awvalid && s_axil_awready) lite_addresses.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) begin
        lite_data.push_back(s_axil_wdata);
        lite_strobes.push_back(s_axil_wstrb);
      end
      while (lite_addresses.size() != 0 && lite_data.size() != 0)
        apply_register(lite_addresses.pop_front(), lite_data.pop_front(), lite_strobes.pop_front());

      // Reads
      if (m_axi_rvalid && m_axi_rready) begin
        note_context_beat();
        accept_read_beat();
        if (m_axi_rlast) reads_out--;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        note_context_read();
        accept_read_address();
        reads_out++;
        if (reads_out == MAX_READS_OUT) hit(P_READS_AT_MAX);
        if (reads_out > max_reads_out) max_reads_out = reads_out;
      end

      // Ingress
      if (s_axis_llr_tvalid && s_axis_llr_tready) begin
        if (!in_packet) request_harq_block();
        if (s_axis_llr_tlast) end_packet();
        in_packet = !s_axis_llr_tlast;
      end

      // Writes
      if (m_axi_awvalid && m_axi_awready) begin
        note_rule_write();
        accept_write_address();
        writes_out++;
        if (writes_out == MAX_WRITES_OUT) hit(P_WRITES_AT_MAX);
        if (writes_out > max_writes_out) max_writes_out = writes_out;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_words.push_back(m_axi_wdata[127:0]);
        w_lasts.push_back(m_axi_wlast);
      end
      match_write_beats();
      if (m_axi_bvalid && m_axi_bready) begin
        note_rule_response();
        accept_write_response();
        writes_out--;
      end

      // Interrupts
      if ((irq & ~irq_last) != 0) hit(P_IRQ_RAISED);
      if ((~irq & irq_last) != 0) hit(P_IRQ_CLEARED);
      irq_last = irq;
    end
  end

  // COVER PROPERTIES
  c_decode_queue0 : cover property (@(posedge clk) hit_now[P_DECODE_QUEUE0]);
  c_decode_queue_low : cover property (@(posedge clk) hit_now[P_DECODE_QUEUE_LOW]);
  c_encode_queue0 : cover property (@(posedge clk) hit_now[P_ENCODE_QUEUE0]);
  c_encode_queue_low : cover property (@(posedge clk) hit_now[P_ENCODE_QUEUE_LOW]);
  c_decode_qm1 : cover property (@(posedge clk) hit_now[P_DECODE_QM1]);
  c_decode_qm2 : cover property (@(posedge clk) hit_now[P_DECODE_QM2]);
  c_decode_qm4 : cover property (@(posedge clk) hit_now[P_DECODE_QM4]);
  c_decode_qm6 : cover property (@(posedge clk) hit_now[P_DECODE_QM6]);
  c_decode_qm8 : cover property (@(posedge clk) hit_now[P_DECODE_QM8]);
  c_encode_qm1 : cover property (@(posedge clk) hit_now[P_ENCODE_QM1]);
  c_encode_qm2 : cover property (@(posedge clk) hit_now[P_ENCODE_QM2]);
  c_encode_qm4 : cover property (@(posedge clk) hit_now[P_ENCODE_QM4]);
  c_encode_qm6 : cover property (@(posedge clk) hit_now[P_ENCODE_QM6]);
  c_encode_qm8 : cover property (@(posedge clk) hit_now[P_ENCODE_QM8]);
  c_decode_rv0 : cover property (@(posedge clk) hit_now[P_DECODE_RV0]);
  c_decode_rv1 : cover property (@(posedge clk) hit_now[P_DECODE_RV1]);
  c_decode_rv2 : cover property (@(posedge clk) hit_now[P_DECODE_RV2]);
  c_decode_rv3 : cover property (@(posedge clk) hit_now[P_DECODE_RV3]);
  c_encode_rv0 : cover property (@(posedge clk) hit_now[P_ENCODE_RV0]);
  c_encode_rv1 : cover property (@(posedge clk) hit_now[P_ENCODE_RV1]);
  c_encode_rv2 : cover property (@(posedge clk) hit_now[P_ENCODE_RV2]);
  c_encode_rv3 : cover property (@(posedge clk) hit_now[P_ENCODE_RV3]);
  c_decode_bg1 : cover property (@(posedge clk) hit_now[P_DECODE_BG1]);
  c_decode_bg2 : cover property (@(posedge clk) hit_now[P_DECODE_BG2]);
  c_encode_bg1 : cover property (@(posedge clk) hit_now[P_ENCODE_BG1]);
  c_encode_bg2 : cover property (@(posedge clk) hit_now[P_ENCODE_BG2]);
  c_decode_zc2 : cover property (@(posedge clk) hit_now[P_DECODE_ZC2]);
  c_decode_zc384 : cover property (@(posedge clk) hit_now[P_DECODE_ZC384]);
  c_encode_zc2 : cover property (@(posedge clk) hit_now[P_ENCODE_ZC2]);
  c_encode_zc384 : cover property (@(posedge clk) hit_now[P_ENCODE_ZC384]);
  c_decode_limited_ncb : cover property (@(posedge clk) hit_now[P_DECODE_LIMITED_NCB]);
  c_encode_limited_ncb : cover property (@(posedge clk) hit_now[P_ENCODE_LIMITED_NCB]);
  c_decode_one_cb : cover property (@(posedge clk) hit_now[P_DECODE_ONE_CB]);
  c_decode_multi_cb : cover property (@(posedge clk) hit_now[P_DECODE_MULTI_CB]);
  c_encode_one_cb : cover property (@(posedge clk) hit_now[P_ENCODE_ONE_CB]);
  c_encode_multi_cb : cover property (@(posedge clk) hit_now[P_ENCODE_MULTI_CB]);
  c_harq_combine : cover property (@(posedge clk) hit_now[P_HARQ_COMBINE]);
  c_harq_new_data : cover property (@(posedge clk) hit_now[P_HARQ_NEW_DATA]);
  c_harq_read_after_write : cover property (@(posedge clk) hit_now[P_HARQ_READ_AFTER_WRITE]);
  c_queue0_during_decode : cover property (@(posedge clk) hit_now[P_QUEUE0_DURING_DECODE]);
  c_queue0_during_encode : cover property (@(posedge clk) hit_now[P_QUEUE0_DURING_ENCODE]);
  c_abort_decode : cover property (@(posedge clk) hit_now[P_ABORT_DECODE]);
  c_abort_encode : cover property (@(posedge clk) hit_now[P_ABORT_ENCODE]);
  c_status_ok : cover property (@(posedge clk) hit_now[P_STATUS_OK]);
  c_status_decode_fail : cover property (@(posedge clk) hit_now[P_STATUS_DECODE_FAIL]);
  c_status_desc_err : cover property (@(posedge clk) hit_now[P_STATUS_DESC_ERR]);
  c_status_aborted : cover property (@(posedge clk) hit_now[P_STATUS_ABORTED]);
  c_status_write_err : cover property (@(posedge clk) hit_now[P_STATUS_WRITE_ERR]);
  c_status_fetch_err : cover property (@(posedge clk) hit_now[P_STATUS_FETCH_ERR]);
  c_status_input_err : cover property (@(posedge clk) hit_now[P_STATUS_INPUT_ERR]);
  c_slverr_desc_read : cover property (@(posedge clk) hit_now[P_SLVERR_DESC_READ]);
  c_slverr_harq_read : cover property (@(posedge clk) hit_now[P_SLVERR_HARQ_READ]);
  c_slverr_input_read : cover property (@(posedge clk) hit_now[P_SLVERR_INPUT_READ]);
  c_slverr_data_write : cover property (@(posedge clk) hit_now[P_SLVERR_DATA_WRITE]);
  c_slverr_status_write : cover property (@(posedge clk) hit_now[P_SLVERR_STATUS_WRITE]);
  c_slverr_output_write : cover property (@(posedge clk) hit_now[P_SLVERR_OUTPUT_WRITE]);
  c_slverr_record_write : cover property (@(posedge clk) hit_now[P_SLVERR_RECORD_WRITE]);
  c_slverr_harq_write : cover property (@(posedge clk) hit_now[P_SLVERR_HARQ_WRITE]);
  c_sq_wrap : cover property (@(posedge clk) hit_now[P_SQ_WRAP]);
  c_cq_wrap : cover property (@(posedge clk) hit_now[P_CQ_WRAP]);
  c_cq_full : cover property (@(posedge clk) hit_now[P_CQ_FULL]);
  c_early_decision : cover property (@(posedge clk) hit_now[P_EARLY_DECISION]);
  c_reads_at_max : cover property (@(posedge clk) hit_now[P_READS_AT_MAX]);
  c_writes_at_max : cover property (@(posedge clk) hit_now[P_WRITES_AT_MAX]);
  c_irq_raised : cover property (@(posedge clk) hit_now[P_IRQ_RAISED]);
  c_irq_cleared : cover property (@(posedge clk) hit_now[P_IRQ_CLEARED]);
  c_cbg_c_below_n : cover property (@(posedge clk) hit_now[P_CBG_C_BELOW_N]);
  c_cbg_one_cb : cover property (@(posedge clk) hit_now[P_CBG_ONE_CB]);
  c_cbg_m1_zero : cover property (@(posedge clk) hit_now[P_CBG_M1_ZERO]);
  c_cbg_m1_above_zero : cover property (@(posedge clk) hit_now[P_CBG_M1_ABOVE_ZERO]);
  c_cbg_n2 : cover property (@(posedge clk) hit_now[P_CBG_N2]);
  c_cbg_n4 : cover property (@(posedge clk) hit_now[P_CBG_N4]);
  c_cbg_n6 : cover property (@(posedge clk) hit_now[P_CBG_N6]);
  c_cbg_n8 : cover property (@(posedge clk) hit_now[P_CBG_N8]);
  c_cbg_ctx_read_slverr : cover property (@(posedge clk) hit_now[P_CBG_CTX_READ_SLVERR]);
  c_cbg_ctx_mismatch : cover property (@(posedge clk) hit_now[P_CBG_CTX_MISMATCH]);
  c_cbg_ctx_write_slverr : cover property (@(posedge clk) hit_now[P_CBG_CTX_WRITE_SLVERR]);
  c_cbg_data_slverr : cover property (@(posedge clk) hit_now[P_CBG_DATA_SLVERR]);
  c_cbg_desc_err13 : cover property (@(posedge clk) hit_now[P_CBG_DESC_ERR13]);
  c_cbg_desc_err14 : cover property (@(posedge clk) hit_now[P_CBG_DESC_ERR14]);
  c_cbg_desc_err15 : cover property (@(posedge clk) hit_now[P_CBG_DESC_ERR15]);
  c_cbg_desc_err16 : cover property (@(posedge clk) hit_now[P_CBG_DESC_ERR16]);
  c_cbg_ctx_rewrite_slverr : cover property (@(posedge clk) hit_now[P_CBG_CTX_REWRITE_SLVERR]);
  c_cbg_abort_refused : cover property (@(posedge clk) hit_now[P_CBG_ABORT_REFUSED]);
  c_cbg_abort_before_ctx_read : cover property (@(posedge clk) hit_now[P_CBG_ABORT_BEFORE_CTX_READ]);
  c_cbg_abort_completed : cover property (@(posedge clk) hit_now[P_CBG_ABORT_COMPLETED]);
  c_cbg_ctx_m_mismatch : cover property (@(posedge clk) hit_now[P_CBG_CTX_M_MISMATCH]);
  c_enc_cbg_whole_beats : cover property (@(posedge clk) hit_now[P_ENC_CBG_WHOLE_BEATS]);

  // REPORT
  final begin
    for (int p = 0; p < P_COUNT; p++) begin
      automatic point_t point = point_t'(p);
      $display("COVER %s %0d", point.name().substr(2, point.name().len() - 1).tolower(), hits[p]);
    end
    $display("cover: at most %0d reads and %0d writes outstanding", max_reads_out, max_writes_out);
    $display("cover: job crosses at %0.1f%%", job_group.get_coverage());
  end

endmodule

bind mz_ldpc_top mz_top_cover u_top_cover (.*);
