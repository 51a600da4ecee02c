// ============================================================================
// tb_l2slice.sv
// Self-checking testbench of one L2 slice
// ============================================================================

`include "kd_assert.svh"

module tb_l2slice;

  import kd_pkg::*;
  import tb_l2slice_pkg::*;

  localparam time HalfPeriod = 938ps;
  localparam int unsigned InitBound = L2_SETS + 64;
  localparam int unsigned FlushRounds = 2 * L2_WAYS;
  localparam l2_tag_t FlushTagBase = l2_tag_t'(1) << (L2_TAG_W - 1);
  localparam l2_tag_t FreshTagBase = l2_tag_t'(1) << (L2_TAG_W - 2);
  localparam int unsigned SetStride = (L2_SETS > 8) ? 37 : 1;
  localparam int unsigned QuietCycles = 64;
  localparam int unsigned AtomicBatch = 8;
  localparam int unsigned AtomicGap = 4;

  // --------------------------------------------------------------------------
  // Clock, reset and knobs
  // --------------------------------------------------------------------------

  logic clk_i = 1'b0;
  logic rst_ni;

  always #(HalfPeriod) clk_i = ~clk_i;

  string       test_name;
  int unsigned seed;
  int unsigned max_cycles;
  int unsigned hang_cycles;
  int unsigned min_checks;
  int unsigned ops;
  int unsigned rounds;
  int unsigned pool_sets;
  int unsigned pool_tags;
  int unsigned store_pct;
  int unsigned refused_pct;
  int unsigned amo_pct;
  int unsigned far_pct;
  int unsigned cas_match_pct;
  int unsigned far_ready_pct;
  int unsigned far_lat_min;
  int unsigned far_lat_max;
  int unsigned far_err_pct;
  int unsigned zero_pct;
  int unsigned send_pct;
  int unsigned rsp_ready_pct;
  int unsigned max_outstanding;
  int unsigned resets;
  logic        reset_checks;
  int unsigned max_reads;
  int unsigned need_reads_out;
  int unsigned need_writes_out;
  int unsigned need_interleaved;
  int unsigned need_secondary;
  int unsigned need_partial;
  int unsigned need_one_beat;
  int unsigned need_rresp;
  int unsigned need_bresp;
  int unsigned need_refused;
  int unsigned need_atomics;
  int unsigned need_far;
  int unsigned need_far_behind_write;
  int unsigned need_atomic_joins;
  int unsigned slice_number;
  slice_id_t   slice_id;

  function automatic int unsigned knob(string name, int unsigned fallback);
    int unsigned value;
    if (!$value$plusargs({name, "=%d"}, value)) value = fallback;
    return value;
  endfunction

  function automatic logic chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Debug trace of one line, given as +trace_line=<hex line address>
  function automatic logic traced(line_addr_t line);
    line_addr_t wanted;
    return $value$plusargs("trace_line=%h", wanted) && wanted == line;
  endfunction

  // --------------------------------------------------------------------------
  // Slice and memory
  // --------------------------------------------------------------------------

  logic        req_valid;
  kd_xreq_t    req;
  logic        req_credit;
  logic        rsp_valid;
  logic        rsp_ready;
  kd_xrsp_t    rsp;
  logic        aw_valid;
  logic        aw_ready;
  kd_axi_aw_t  aw;
  logic        w_valid;
  logic        w_ready;
  kd_axi_w_t   w;
  logic        b_valid;
  logic        b_ready;
  kd_axi_b_t   b;
  logic        ar_valid;
  logic        ar_ready;
  kd_axi_ar_t  ar;
  logic        r_valid;
  logic        r_ready;
  kd_axi_r_t   r;
  logic        far_req_valid;
  logic        far_req_ready;
  kd_far_req_t far_req;
  logic        far_rsp_valid;
  logic        far_rsp_ready;
  kd_far_rsp_t far_rsp;
  logic        init_done;
  logic        walk_busy;
  logic        stat_hit;
  logic        stat_miss;
  logic        stat_wb;
  logic        stat_advance;
  logic        err_valid;
  kd_err_e     err_kind;
  paddr_t      err_addr;

  kd_l2slice dut (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .slice_id_i         (slice_id),
    .req_valid_i        (req_valid),
    .req_i              (req),
    .req_credit_o       (req_credit),
    .rsp_valid_o        (rsp_valid),
    .rsp_ready_i        (rsp_ready),
    .rsp_o              (rsp),
    .m_axi_aw_valid_o   (aw_valid),
    .m_axi_aw_ready_i   (aw_ready),
    .m_axi_aw_o         (aw),
    .m_axi_w_valid_o    (w_valid),
    .m_axi_w_ready_i    (w_ready),
    .m_axi_w_o          (w),
    .m_axi_b_valid_i    (b_valid),
    .m_axi_b_ready_o    (b_ready),
    .m_axi_b_i          (b),
    .m_axi_ar_valid_o   (ar_valid),
    .m_axi_ar_ready_i   (ar_ready),
    .m_axi_ar_o         (ar),
    .m_axi_r_valid_i    (r_valid),
    .m_axi_r_ready_o    (r_ready),
    .m_axi_r_i          (r),
    .far_req_valid_o    (far_req_valid),
    .far_req_ready_i    (far_req_ready),
    .far_req_o          (far_req),
    .far_rsp_valid_i    (far_rsp_valid),
    .far_rsp_ready_o    (far_rsp_ready),
    .far_rsp_i          (far_rsp),
    .init_done_o        (init_done),
    .journal_limit_i    (journal_count_t'(JOURNAL_DEPTH)),
    .journal_watermark_i('0),
    .flush_req_i        (1'b0),
    .inval_req_i        (1'b0),
    .walk_busy_o        (walk_busy),
    .stat_hit_o         (stat_hit),
    .stat_miss_o        (stat_miss),
    .stat_wb_o          (stat_wb),
    .stat_advance_o     (stat_advance),
    .err_valid_o        (err_valid),
    .err_kind_o         (err_kind),
    .err_addr_o         (err_addr)
  );

  tb_l2slice_memory memory (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .slice_id_i(slice_id),
    .aw_valid_i(aw_valid),
    .aw_ready_o(aw_ready),
    .aw_i      (aw),
    .w_valid_i (w_valid),
    .w_ready_o (w_ready),
    .w_i       (w),
    .b_valid_o (b_valid),
    .b_ready_i (b_ready),
    .b_o       (b),
    .ar_valid_i(ar_valid),
    .ar_ready_o(ar_ready),
    .ar_i      (ar),
    .r_valid_o (r_valid),
    .r_ready_i (r_ready),
    .r_o       (r)
  );

  // --------------------------------------------------------------------------
  // Response handshake rules
  // --------------------------------------------------------------------------

  `KD_ASSERT(RspHeld, rsp_valid && !rsp_ready |=> rsp_valid && $stable(rsp))
  `KD_ASSERT(FarReqHeld, far_req_valid && !far_req_ready |=> far_req_valid && $stable(far_req))

  // --------------------------------------------------------------------------
  // Bench state
  // --------------------------------------------------------------------------

  bench_request    send_queue         [          $];
  bench_request    outstanding        [  src_tag_t];

  longint unsigned serial;
  longint          last_progress;
  int              credits;
  l2_tag_t         fresh_tag;

  // Reset and initialization
  longint          reset_rise;
  longint          first_credit;
  longint          first_send;
  int unsigned     reset_count;
  logic            init_late_reported;

  // Counters since the last reset
  int unsigned     stat_hits;
  int unsigned     stat_misses;
  int unsigned     stat_wbs;
  int unsigned     b_at_reset;
  int unsigned     answered_ok;
  int unsigned     answered_err;
  int unsigned     zero_stores;
  int unsigned     rresp_events;
  int unsigned     bresp_events;
  int unsigned     request_events;

  // Case coverage
  int unsigned     secondary_loads;
  int unsigned     secondary_stores;
  int unsigned     refused_sent;
  int unsigned     refused_answered;
  int unsigned     atomics_answered;
  int unsigned     far_answered;
  int unsigned     far_behind_write;
  int unsigned     atomic_joins;
  int unsigned     far_events;
  int unsigned     atomic_gaps;
  int unsigned     load_errors;
  int unsigned     store_errors;
  int unsigned     forwards;
  int unsigned     held_reads;
  int unsigned     younger_entries;
  int unsigned     replay_cases;
  int unsigned     alias_lines;

  // Line state seen by the tests
  logic            sweep_offsets      [int];
  int unsigned     loads_out          [line_addr_t];
  longint          open_load          [line_addr_t];

  always @(negedge clk_i) begin
    if (model != null) model.cycle++;
  end

  function automatic longint now();
    return model.cycle;
  endfunction

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------

  function automatic line_addr_t pool_line(int unsigned set_index, int unsigned tag_index);
    l2_set_t set;
    set = l2_set_t'((set_index * SetStride + 3) % L2_SETS);
    return line_of(slice_id, set, l2_tag_t'(tag_index + 1));
  endfunction

  function automatic line_addr_t fresh_line(l2_set_t set);
    fresh_tag++;
    return line_of(slice_id, set, fresh_tag);
  endfunction

  function automatic l2_set_t random_set();
    return l2_set_t'((($urandom_range(pool_sets - 1)) * SetStride + 3) % L2_SETS);
  endfunction

  function automatic bench_request make_request(kd_xop_e op, core_id_t src, line_addr_t line,
                                                byte_mask_t be, kd_scope_e scope);
    kd_xreq_t     fields;
    bench_request request;
    serial++;
    fields         = '0;
    fields.op      = op;
    fields.scope   = scope;
    fields.src     = src;
    fields.tag     = src_tag_t'(serial);
    fields.addr    = line;
    fields.be      = be;
    fields.data    = random_line();
    fields.compare = {$urandom, $urandom};
    request        = new(serial, fields);
    return request;
  endfunction

  function automatic core_id_t random_src();
    return core_id_t'($urandom_range(CORES - 1));
  endfunction

  function automatic kd_scope_e random_scope();
    return chance(50) ? SCOPE_WG : SCOPE_DEV;
  endfunction

  function automatic bench_request load_of(line_addr_t line, core_id_t src);
    return make_request(XOP_READ, src, line, {$urandom, $urandom}, random_scope());
  endfunction

  function automatic bench_request store_of(line_addr_t line, core_id_t src, mask_shape_e shape);
    return make_request(XOP_WRITE, src, line, make_mask(shape), random_scope());
  endfunction

  // A well-formed atomic on a random word of the line. A CAS often compares
  // with the word as the model sees it now, so that some of them succeed.
  function automatic bench_request atomic_of(line_addr_t line, core_id_t src, kd_scope_e scope);
    bench_request request;
    kd_amo_size_e size;
    byte_mask_t   be;
    size = chance(50) ? AMO_SIZE_64 : AMO_SIZE_32;
    be = (size == AMO_SIZE_64) ? byte_mask_t'(8'hff) << (8 * $urandom_range(7)) :
        byte_mask_t'(4'hf) << (4 * $urandom_range(15));
    request = make_request(XOP_ATOMIC, src, line, be, scope);
    request.req.amo = kd_amo_e'($urandom_range(int'(AMO_CAS)));
    request.req.size = size;
    if (request.req.amo == AMO_CAS && chance(cas_match_pct)) begin
      request.req.compare = word_at(model.view_line(line), be);
    end
    return request;
  endfunction

  function automatic bench_request local_atomic_of(line_addr_t line, core_id_t src);
    return atomic_of(line, src, random_scope());
  endfunction

  function automatic bench_request far_atomic_of(line_addr_t line, core_id_t src);
    return atomic_of(line, src, SCOPE_SYS);
  endfunction

  // Malformed atomics are answered with err and change nothing. System
  // releases and acquires are performed and are not sent, because the model
  // has no system scope. The bring-up bench checks them.
  function automatic bench_request refused_of(line_addr_t line);
    bench_request request;
    int unsigned  kind;
    kind    = $urandom_range(1);
    request = atomic_of(line, random_src(), kd_scope_e'($urandom_range(int'(SCOPE_SYS))));
    if (kind == 0) begin
      request.req.amo = kd_amo_e'($urandom_range(15, 10));
    end else begin
      request.req.be = request.req.be ^ (byte_mask_t'(1) << $urandom_range(LINE_BYTES - 1));
    end
    return request;
  endfunction

  function automatic bench_request random_request(line_addr_t line);
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < refused_pct) return refused_of(line);
    roll -= refused_pct;
    if (roll < amo_pct) return local_atomic_of(line, random_src());
    roll -= amo_pct;
    if (roll < far_pct) return far_atomic_of(line, random_src());
    roll -= far_pct;
    if (roll < store_pct) return store_of(line, random_src(), random_shape(zero_pct));
    return load_of(line, random_src());
  endfunction

  function automatic logic refused(kd_xreq_t req);
    return req.op == XOP_ATOMIC && !atomic_ok(req);
  endfunction

  task automatic enqueue(bench_request request);
    send_queue.push_back(request);
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  task automatic wait_response(bench_request request);
    while (request.response < 0) @(posedge clk_i);
  endtask

  task automatic wait_idle();
    while (send_queue.size() != 0 || outstanding.num() != 0) @(posedge clk_i);
  endtask

  task automatic wait_backlog(int unsigned depth);
    while (send_queue.size() > depth) @(posedge clk_i);
  endtask

  // Every write-back has reached memory and been answered
  task automatic wait_quiet();
    int unsigned quiet;
    wait_idle();
    quiet = 0;
    while (quiet < QuietCycles) begin
      @(posedge clk_i);
      if (port.idle && !aw_valid && !w_valid && !ar_valid && !rsp_valid) quiet++;
      else quiet = 0;
    end
  endtask

  // --------------------------------------------------------------------------
  // Driver and response sink
  // --------------------------------------------------------------------------

  function automatic void send(bench_request request);
    line_addr_t line;
    line = request.req.addr;
    if (traced(line)) $display("%0d send %s data %h", now(), request.describe(), request.req.data);
    request.accept                          = now() + 1;
    outstanding[src_tag_t'(request.serial)] = request;
    model.note_sent(request);
    if (first_send < 0) first_send = now();
    if (refused(request.req)) refused_sent++;
    if (request.req.op inside {XOP_READ, XOP_WRITE} && fill_open(line)) begin
      if (request.req.op == XOP_READ) secondary_loads++;
      else secondary_stores++;
    end
    if (request.req.op == XOP_ATOMIC && !refused(request.req) && fill_open(line)) atomic_joins++;
    if (request.req.op == XOP_READ) begin
      if (!loads_out.exists(line)) begin
        loads_out[line] = 0;
        open_load[line] = request.accept;
      end
      loads_out[line]++;
    end
  endfunction

  // An earlier load of the line is still waiting, and memory has not yet
  // returned the line since that load was accepted
  function automatic logic fill_open(line_addr_t line);
    if (!open_load.exists(line)) return 1'b0;
    return !port.last_r_done.exists(line) || port.last_r_done[line] < open_load[line];
  endfunction

  function automatic void load_answered(line_addr_t line);
    if (!loads_out.exists(line)) return;
    loads_out[line]--;
    if (loads_out[line] == 0) begin
      loads_out.delete(line);
      open_load.delete(line);
    end
  endfunction

  function automatic void take_response(kd_xrsp_t message);
    bench_request request;
    line_addr_t   line;
    if (!outstanding.exists(message.tag)) begin
      model.fail($sformatf("response with unknown tag %h", message.tag));
      return;
    end
    request = outstanding[message.tag];
    outstanding.delete(message.tag);
    last_progress    = now();
    request.response = now();
    request.err      = message.err;
    request.kind     = message.kind;
    request.data     = message.data;
    line             = request.req.addr;
    if (traced(line))
      $display(
          "%0d answer %s err %0d data %h", now(), request.describe(), message.err, message.data
      );
    if (message.dst != request.req.src) begin
      model.fail($sformatf("%s answered to core %0d", request.describe(), message.dst));
    end
    if (message.src != slice_id) begin
      model.fail($sformatf("%s answered as slice %0d", request.describe(), message.src));
    end
    case (request.req.op)
      XOP_READ: begin
        load_answered(line);
        if (message.kind != XRSP_DATA)
          model.fail({request.describe(), " answered as ", message.kind.name()});
        if (message.err) begin
          load_errors++;
          answered_err++;
          if (!port.rresp_lines.exists(line)) begin
            model.fail({request.describe(), " answered with err, no read of the line failed"});
          end
        end else begin
          answered_ok++;
          model.check_load(request);
        end
      end
      XOP_WRITE: begin
        if (message.kind != XRSP_ACK)
          model.fail({request.describe(), " answered as ", message.kind.name()});
        if (message.err) begin
          store_errors++;
          answered_err++;
          model.drop_store(request);
          if (!port.rresp_lines.exists(line)) begin
            model.fail({request.describe(), " answered with err, no read of the line failed"});
          end
        end else begin
          answered_ok++;
          if (request.req.be == '0) zero_stores++;
          model.ack_store(request);
        end
      end
      XOP_ATOMIC: begin
        if (refused(request.req)) begin
          refused_answered++;
          if (message.kind != XRSP_DATA || !message.err) begin
            model.fail($sformatf(
                       "malformed %s answered as %s err %0d",
                       request.describe(),
                       message.kind.name(),
                       message.err
                       ));
          end
        end else begin
          if (message.kind != XRSP_DATA)
            model.fail({request.describe(), " answered as ", message.kind.name()});
          if (request.req.scope == SCOPE_SYS) far_answered++;
          if (message.err) begin
            answered_err++;
            model.drop_atomic(request);
            if (!port.rresp_lines.exists(line) && !far_err_lines.exists(line)) begin
              model.fail({request.describe(), " answered with err, no read or far atomic failed"});
            end
          end else begin
            answered_ok++;
            atomics_answered++;
            model.answer_atomic(request, message.data);
          end
        end
      end
      default: model.fail({request.describe(), " answered, but the bench sends no such request"});
    endcase
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      req_valid     <= 1'b0;
      req           <= '0;
      rsp_ready     <= 1'b0;
      far_req_ready <= 1'b0;
      credits = 0;
    end else begin
      if (req_credit) begin
        credits++;
        if (first_credit < 0) first_credit = now();
        if (credits > INGRESS_DEPTH) model.fail($sformatf("%0d ingress credits held", credits));
      end

      req_valid <= 1'b0;
      if (credits > 0 && send_queue.size() != 0 && outstanding.num() < max_outstanding && (chance(
              send_pct
          ) || first_send < 0)) begin
        bench_request request;
        request = send_queue.pop_front();
        send(request);
        req_valid <= 1'b1;
        req       <= request.req;
        credits--;
      end

      if (rsp_valid && rsp_ready) take_response(rsp);
      rsp_ready     <= chance(rsp_ready_pct);
      far_req_ready <= chance(far_ready_pct);
    end
  end

  // --------------------------------------------------------------------------
  // Far end
  // --------------------------------------------------------------------------

  // The far end performs each request on the memory model when it accepts it
  // and answers after a random latency, in any order. An injected error
  // leaves memory alone.
  typedef struct {
    kd_far_rsp_t rsp;
    longint      due;
  } far_job_t;

  far_job_t far_jobs     [          $];
  logic     far_busy     [  mshr_id_t];
  logic     far_err_lines[line_addr_t];
  int       far_pick;

  function automatic void far_accept(kd_far_req_t message);
    line_addr_t        line;
    byte_mask_t        be;
    logic       [63:0] old;
    far_job_t          job;
    line = message.addr[PADDR_W-1:OFFSET_W];
    be = (message.size == AMO_SIZE_64) ? byte_mask_t'(8'hff) << message.addr[OFFSET_W-1:0] :
        byte_mask_t'(4'hf) << message.addr[OFFSET_W-1:0];
    if (slice_of(line) != slice_id) model.fail($sformatf("far request for line %h", line));
    if (!amo_be_ok(be, message.size)) model.fail($sformatf("far address %h", message.addr));
    if (far_busy.exists(message.id)) model.fail($sformatf("far id %0d reused", message.id));
    if (message.size == AMO_SIZE_32 && (message.operand[63:32] != '0 ||
                                        message.compare[63:32] != '0)) begin
      model.fail($sformatf("far request id %0d has upper bits set", message.id));
    end
    if (port.write_pending(line)) begin
      model.fail($sformatf("far request for line %h while a write of it waits for B", line));
    end
    if (port.last_b.exists(line) && port.last_aw[line] > open_far_send(line)) far_behind_write++;
    old                  = word_at(model.memory_line(line), be);
    job.rsp.id           = message.id;
    job.rsp.err          = chance(far_err_pct);
    job.rsp.data         = job.rsp.err ? {$urandom, $urandom} : old;
    job.due              = now() + longint'($urandom_range(far_lat_max, far_lat_min));
    far_busy[message.id] = 1'b1;
    if (job.rsp.err) begin
      far_err_lines[line] = 1'b1;
    end else begin
      model.memory[line] = word_to_lanes(
          model.memory_line(
              line
          ),
          be,
          amo_result(
              message.amo, message.size, old, message.operand, message.compare)
      );
    end
    if (traced(line))
      $display("%0d far id %0d old %h err %0d", now(), message.id, old, job.rsp.err);
    far_jobs.push_back(job);
  endfunction

  // Oldest accept time of an unanswered system atomic of the line
  function automatic longint open_far_send(line_addr_t line);
    longint oldest;
    oldest = now();
    foreach (outstanding[tag]) begin
      if (outstanding[tag].req.addr == line && outstanding[tag].req.op == XOP_ATOMIC &&
          outstanding[tag].req.scope == SCOPE_SYS && outstanding[tag].accept < oldest) begin
        oldest = outstanding[tag].accept;
      end
    end
    return oldest;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      far_rsp_valid <= 1'b0;
      far_rsp       <= '0;
      far_jobs.delete();
      far_busy.delete();
      far_pick = -1;
    end else begin
      if (far_rsp_valid && far_rsp_ready) begin
        far_busy.delete(far_rsp.id);
        far_jobs.delete(far_pick);
        far_pick = -1;
        far_rsp_valid <= 1'b0;
      end
      if (far_req_valid && far_req_ready) far_accept(far_req);
      if (far_pick < 0 && !(far_rsp_valid && !far_rsp_ready)) begin
        int due[$];
        due.delete();
        foreach (far_jobs[i]) if (far_jobs[i].due <= now()) due.push_back(i);
        if (due.size() != 0) begin
          far_pick = due[$urandom_range(due.size()-1)];
          far_rsp_valid <= 1'b1;
          far_rsp       <= far_jobs[far_pick].rsp;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Port monitors
  // --------------------------------------------------------------------------

  always @(posedge clk_i) begin
    if (model != null && reset_checks && !rst_ni && now() > 1) begin
      if (rsp_valid || req_credit || aw_valid || w_valid || ar_valid || b_ready || r_ready ||
          far_req_valid || far_rsp_ready || init_done) begin
        model.fail($sformatf(
                   "output high in reset: rsp %0d credit %0d aw %0d w %0d ar %0d b_ready %0d r_ready %0d far %0d far_rsp_ready %0d init %0d",
                   rsp_valid,
                   req_credit,
                   aw_valid,
                   w_valid,
                   ar_valid,
                   b_ready,
                   r_ready,
                   far_req_valid,
                   far_rsp_ready,
                   init_done
                   ));
      end
    end
    if (model != null && rst_ni) begin
      if (!init_done && !init_late_reported && now() - reset_rise > longint'(InitBound)) begin
        init_late_reported = 1'b1;
        model.fail($sformatf("init_done_o still low %0d cycles after reset", InitBound));
      end
      if (stat_hit) stat_hits++;
      if (stat_miss) stat_misses++;
      if (stat_wb) stat_wbs++;
      // No system acquire is sent, so the epoch never advances
      if (stat_advance) model.fail("epoch advance without a system acquire");
      if (err_valid) begin
        line_addr_t line;
        line = err_addr[PADDR_W-1:OFFSET_W];
        if (err_addr[OFFSET_W-1:0] != '0) model.fail($sformatf("error address %h", err_addr));
        case (err_kind)
          ERR_RRESP: begin
            rresp_events++;
            if (!port.rresp_lines.exists(line))
              model.fail($sformatf("RRESP error for line %h", line));
          end
          ERR_BRESP: begin
            bresp_events++;
            if (!port.bresp_lines.exists(line))
              model.fail($sformatf("BRESP error for line %h", line));
          end
          ERR_REQUEST: begin
            request_events++;
            if (refused_sent == 0) model.fail("request error with no refused op sent");
          end
          ERR_FAR: begin
            far_events++;
            if (!far_err_lines.exists(line)) model.fail($sformatf("far error for line %h", line));
          end
          default: model.fail($sformatf("error kind %s", err_kind.name()));
        endcase
      end
    end
  end

  // Watchdogs
  always @(posedge clk_i) begin
    if (model != null) begin
      if (now() > longint'(max_cycles)) begin
        $fatal(1, "%s: watchdog, %0d cycles", test_name, max_cycles);
      end
      if (outstanding.num() == 0) last_progress = now();
      if (now() - last_progress > longint'(hang_cycles)) begin
        foreach (outstanding[tag]) begin
          $display("waiting: %s", outstanding[tag].describe());
        end
        $fatal(1, "%s: no response for %0d cycles", test_name, hang_cycles);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  function automatic void restart_counters();
    stat_hits          = 0;
    stat_misses        = 0;
    stat_wbs           = 0;
    answered_ok        = 0;
    answered_err       = 0;
    zero_stores        = 0;
    b_at_reset         = port.b_handshakes;
    first_credit       = -1;
    first_send         = -1;
    init_late_reported = 1'b0;
  endfunction

  // Reset falls in the middle of a cycle, as an asynchronous reset can
  task automatic pulse_reset(int unsigned length);
    #(HalfPeriod / 2);
    rst_ni = 1'b0;
    repeat (length) @(posedge clk_i);
    @(negedge clk_i);
    send_queue.delete();
    outstanding.delete();
    loads_out.delete();
    open_load.delete();
    model.rebase();
    restart_counters();
    reset_count++;
    rst_ni     = 1'b1;
    reset_rise = now();
  endtask

  // --------------------------------------------------------------------------
  // Random traffic
  // --------------------------------------------------------------------------

  task automatic run_random(int unsigned count);
    int unsigned reset_every;
    reset_every = (resets != 0) ? count / (resets + 1) : 0;
    for (int unsigned i = 0; i < count; i++) begin
      line_addr_t line;
      line = pool_line($urandom_range(pool_sets - 1), $urandom_range(pool_tags - 1));
      enqueue(random_request(line));
      wait_backlog(2);
      if (reset_every != 0 && i % reset_every == reset_every - 1 && reset_count < resets) begin
        wait_cycles($urandom_range(12));
        reset_in_traffic();
      end
    end
  endtask

  // The first requests after reset go out on the first credit, and the load
  // must see memory only, because the dirty bytes before the reset are lost.
  task automatic reset_in_traffic();
    line_addr_t   line;
    bench_request load;
    line = pool_line($urandom_range(pool_sets - 1), $urandom_range(pool_tags - 1));
    pulse_reset($urandom_range(8, 1));
    load = load_of(line, random_src());
    enqueue(load);
    enqueue(store_of(line, random_src(), random_shape(0)));
    enqueue(load_of(line, random_src()));
    wait_response(load);
    if (first_send != first_credit) begin
      model.fail(
          $sformatf(
          "first request after reset sent at %0d, first credit at %0d", first_send, first_credit));
    end
  endtask

  `include "tb_l2slice_cases.svh"

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    seed                  = knob("seed", 1);
    max_cycles            = knob("max_cycles", 200000);
    hang_cycles           = knob("hang_cycles", 5000);
    min_checks            = knob("min_checks", 1000);
    ops                   = knob("ops", 2000);
    rounds                = knob("rounds", 20);
    pool_sets             = knob("sets", 4);
    pool_tags             = knob("tags", 2 * L2_WAYS);
    store_pct             = knob("store_pct", 45);
    refused_pct           = knob("refused_pct", 0);
    amo_pct               = knob("amo_pct", 0);
    far_pct               = knob("far_pct", 0);
    cas_match_pct         = knob("cas_match_pct", 50);
    far_ready_pct         = knob("far_ready_pct", 50);
    far_lat_min           = knob("far_lat_min", 2);
    far_lat_max           = knob("far_lat_max", 40);
    far_err_pct           = knob("far_err_pct", 0);
    zero_pct              = knob("zero_pct", 0);
    send_pct              = knob("send_pct", 80);
    rsp_ready_pct         = knob("rsp_ready_pct", 80);
    max_outstanding       = knob("max_outstanding", 64);
    resets                = knob("resets", 0);
    reset_checks          = knob("reset_checks", 0) != 0;
    max_reads             = knob("max_reads", 0);
    need_reads_out        = knob("need_reads_out", 0);
    need_writes_out       = knob("need_writes_out", 0);
    need_interleaved      = knob("need_interleaved", 0);
    need_secondary        = knob("need_secondary", 0);
    need_partial          = knob("need_partial", 0);
    need_one_beat         = knob("need_one_beat", 0);
    need_rresp            = knob("need_rresp", 0);
    need_bresp            = knob("need_bresp", 0);
    need_refused          = knob("need_refused", 0);
    need_atomics          = knob("need_atomics", 0);
    need_far              = knob("need_far", 0);
    need_far_behind_write = knob("need_far_behind_write", 0);
    need_atomic_joins     = knob("need_atomic_joins", 0);
    slice_number          = knob("slice", 0);
    slice_id              = slice_id_t'(slice_number);
    void'($urandom(seed));

    model               = new();
    port                = new();
    model.relaxed_order = knob("relaxed_order", 0) != 0;
    port.b_lat_min      = knob("b_lat_min", 2);
    port.b_lat_max      = knob("b_lat_max", 40);
    serial              = 0;
    fresh_tag           = FreshTagBase;
    reset_count         = 0;
    forwards            = 0;
    held_reads          = 0;
    younger_entries     = 0;
    replay_cases        = 0;
    alias_lines         = 0;
    secondary_loads     = 0;
    secondary_stores    = 0;
    refused_sent        = 0;
    refused_answered    = 0;
    atomics_answered    = 0;
    far_answered        = 0;
    far_behind_write    = 0;
    atomic_joins        = 0;
    far_events          = 0;
    atomic_gaps         = 0;
    load_errors         = 0;
    store_errors        = 0;
    rresp_events        = 0;
    bresp_events        = 0;
    request_events      = 0;
    last_progress       = 0;
    restart_counters();

    // Power-up reset, then the first requests wait on the first credit. The
    // falling edge is needed for the asynchronous reset to act before the
    // first clock edge.
    rst_ni = 1'b1;
    #(HalfPeriod / 2);
    rst_ni = 1'b0;
    wait_cycles(4);
    @(negedge clk_i);
    rst_ni     = 1'b1;
    reset_rise = now();

    case (test_name)
      "random", "hits", "misses", "evictions", "errors": run_random(ops);
      "secondary_lists":                                 secondary_lists();
      "store_no_fetch":                                  store_no_fetch();
      "write_combining":                                 write_combining();
      "writeback_hold":                                  writeback_hold();
      "mshr_pressure":                                   mshr_pressure();
      "target_pressure":                                 target_pressure();
      "ways_locked":                                     ways_locked();
      "fill_store_sweep":                                fill_store_sweep();
      "alias_low_bits":                                  alias_low_bits();
      "refused_ops":                                     refused_ops();
      "atomic_lists":                                    atomic_lists();
      "far_writeback":                                   far_writeback();
      "atomic_rate":                                     atomic_rate();
      default:                                           $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule
