// ============================================================================
// tb_l1d.sv
// Self-checking testbench of kd_scope and kd_l1d
// ============================================================================

module tb_l1d;
  import kd_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int unsigned CoreId = (CORES > 1) ? 1 : 0;
  localparam longint WatchdogCycles = 400_000;
  localparam longint HangCycles = 20_000;
  localparam int unsigned MinChecks = 2_000;
  localparam int unsigned IdCount = 1 << REQ_ID_W;
  localparam int unsigned EpochCount = 1 << L1_EPOCH_W;

  // --------------------------------------------------------------------------
  // Clock, reset and ports
  // --------------------------------------------------------------------------

  logic                clk_i = 1'b0;
  logic                rst_ni;
  logic                enable;
  logic                inval_all;

  logic                core_req_valid;
  logic                core_req_ready;
  kd_core_req_t        core_req;
  logic                core_rsp_valid;
  kd_core_rsp_t        core_rsp;

  logic                xreq_valid;
  logic                xreq_ready;
  kd_xreq_t            xreq;
  logic                xrsp_valid;
  kd_xrsp_t            xrsp;
  logic                xrsp_credit;

  logic                rel_done;
  logic         [31:0] rel_cycles;

  logic                l1_req_valid;
  logic                l1_req_ready;
  kd_core_req_t        l1_req;
  logic                inval_valid;
  logic                inval_ready;
  logic                msg_valid;
  logic                msg_ready;
  kd_xreq_t            msg;
  logic                ack_valid;
  logic                ack_err;
  logic                fence_rsp_valid;
  logic                fence_rsp_ready;
  req_id_t             fence_rsp_id;
  logic                fence_rsp_err;
  slice_id_t           rsp_slice;

  // The clock starts late so that reset falls before the first edge, as an
  // asynchronous reset at time zero may otherwise not be seen.
  initial begin
    #4;
    forever #1 clk_i = ~clk_i;
  end

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  kd_scope #(
    .CORE_ID(CoreId)
  ) u_scope (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .enable_i         (enable),
    .inval_all_i      (inval_all),
    .core_req_valid_i (core_req_valid),
    .core_req_ready_o (core_req_ready),
    .core_req_i       (core_req),
    .l1_req_valid_o   (l1_req_valid),
    .l1_req_ready_i   (l1_req_ready),
    .l1_req_o         (l1_req),
    .inval_valid_o    (inval_valid),
    .inval_ready_i    (inval_ready),
    .msg_valid_o      (msg_valid),
    .msg_ready_i      (msg_ready),
    .msg_o            (msg),
    .ack_valid_i      (ack_valid),
    .ack_err_i        (ack_err),
    .fence_rsp_valid_o(fence_rsp_valid),
    .fence_rsp_ready_i(fence_rsp_ready),
    .fence_rsp_id_o   (fence_rsp_id),
    .fence_rsp_err_o  (fence_rsp_err),
    .rsp_valid_i      (core_rsp_valid),
    .rsp_kind_i       (core_rsp.kind),
    .rsp_slice_i      (rsp_slice),
    .rel_done_o       (rel_done),
    .rel_cycles_o     (rel_cycles)
  );

  kd_l1d #(
    .CORE_ID(CoreId)
  ) u_l1d (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .req_valid_i      (l1_req_valid),
    .req_ready_o      (l1_req_ready),
    .req_i            (l1_req),
    .inval_valid_i    (inval_valid),
    .inval_ready_o    (inval_ready),
    .msg_valid_i      (msg_valid),
    .msg_ready_o      (msg_ready),
    .msg_i            (msg),
    .ack_valid_o      (ack_valid),
    .ack_err_o        (ack_err),
    .fence_rsp_valid_i(fence_rsp_valid),
    .fence_rsp_ready_o(fence_rsp_ready),
    .fence_rsp_id_i   (fence_rsp_id),
    .fence_rsp_err_i  (fence_rsp_err),
    .core_rsp_valid_o (core_rsp_valid),
    .core_rsp_o       (core_rsp),
    .rsp_slice_o      (rsp_slice),
    .xreq_valid_o     (xreq_valid),
    .xreq_ready_i     (xreq_ready),
    .xreq_o           (xreq),
    .xrsp_valid_i     (xrsp_valid),
    .xrsp_i           (xrsp),
    .xrsp_credit_o    (xrsp_credit)
  );

  // A second kd_scope sees the same inputs, except that its request payload
  // is replaced by random values whenever valid is low. Both copies stay in
  // step because nothing is accepted then, so their ready outputs must agree.
  kd_core_req_t shadow_junk;
  kd_core_req_t shadow_req;
  logic         shadow_ready;

  assign shadow_req = core_req_valid ? core_req : shadow_junk;

  // The junk comes from its own generator, so the stimulus of the test is
  // the same with and without the shadow copy.
  logic [63:0] junk_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic logic [63:0] next_junk();
    junk_state ^= junk_state << 13;
    junk_state ^= junk_state >> 7;
    junk_state ^= junk_state << 17;
    return junk_state;
  endfunction

  always @(negedge clk_i) begin
    shadow_junk = '0;
    for (int unsigned word = 0; word < $bits(kd_core_req_t) / 64 + 1; word++) begin
      shadow_junk = {shadow_junk, next_junk()};
    end
  end

  kd_scope #(
    .CORE_ID(CoreId)
  ) u_scope_shadow (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .enable_i         (enable),
    .inval_all_i      (inval_all),
    .core_req_valid_i (core_req_valid),
    .core_req_ready_o (shadow_ready),
    .core_req_i       (shadow_req),
    .l1_req_valid_o   (),
    .l1_req_ready_i   (l1_req_ready),
    .l1_req_o         (),
    .inval_valid_o    (),
    .inval_ready_i    (inval_ready),
    .msg_valid_o      (),
    .msg_ready_i      (msg_ready),
    .msg_o            (),
    .ack_valid_i      (ack_valid),
    .ack_err_i        (ack_err),
    .fence_rsp_valid_o(),
    .fence_rsp_ready_i(fence_rsp_ready),
    .fence_rsp_id_o   (),
    .fence_rsp_err_o  (),
    .rsp_valid_i      (core_rsp_valid),
    .rsp_kind_i       (core_rsp.kind),
    .rsp_slice_i      (rsp_slice),
    .rel_done_o       (),
    .rel_cycles_o     ()
  );

  // --------------------------------------------------------------------------
  // Bookkeeping
  // --------------------------------------------------------------------------

  longint      cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned load_checks;
  string       test_name;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) begin
      fail(text);
    end
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int unsigned word = 0; word < LINE_W / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic byte_mask_t random_mask();
    return {$urandom, $urandom};
  endfunction

  // --------------------------------------------------------------------------
  // Memory model
  // --------------------------------------------------------------------------

  // Every value a line has held at the L2, with the cycle it became current.
  // A load may return a version that was current at some point between its
  // floor and its response.
  typedef struct {
    line_data_t data;
    longint     start;
  } version_t;

  version_t versions[line_addr_t][$];

  function automatic void touch(line_addr_t line);
    version_t first;
    if (!versions.exists(line)) begin
      first.data  = random_line();
      first.start = 0;
      versions[line].push_back(first);
    end
  endfunction

  function automatic line_data_t mem_read(line_addr_t line);
    touch(line);
    return versions[line][versions[line].size()-1].data;
  endfunction

  function automatic void mem_write(line_addr_t line, line_data_t data, byte_mask_t be,
                                    longint when);
    version_t next;
    touch(line);
    next.data = versions[line][versions[line].size()-1].data;
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      if (be[b]) begin
        next.data[b*8+:8] = data[b*8+:8];
      end
    end
    next.start = when;
    versions[line].push_back(next);
  endfunction

  function automatic bit load_legal(line_addr_t line, line_data_t data, longint floor,
                                    longint seen);
    int unsigned count;
    longint      finish;
    if (!versions.exists(line)) begin
      return 1'b0;
    end
    count = versions[line].size();
    for (int unsigned k = 0; k < count; k++) begin
      finish = (k + 1 < count) ? versions[line][k+1].start : seen + 1;
      if (versions[line][k].data == data && versions[line][k].start <= seen && finish > floor) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Atomic model
  // --------------------------------------------------------------------------

  function automatic int unsigned first_lane(byte_mask_t be);
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      if (be[b]) begin
        return b;
      end
    end
    return 0;
  endfunction

  function automatic amo_data_t amo_result(kd_amo_e amo, kd_amo_size_e size, amo_data_t old,
                                           amo_data_t operand, amo_data_t compare);
    amo_data_t result;
    longint    old_signed;
    longint    operand_signed;
    bit        wide;
    amo_data_t mask;
    wide = (size == AMO_SIZE_64);
    mask = wide ? '1 : amo_data_t'(32'hffff_ffff);
    old &= mask;
    operand &= mask;
    compare &= mask;
    old_signed     = wide ? longint'(old) : longint'(int'(old[31:0]));
    operand_signed = wide ? longint'(operand) : longint'(int'(operand[31:0]));
    unique case (amo)
      AMO_ADD:  result = old + operand;
      AMO_AND:  result = old & operand;
      AMO_OR:   result = old | operand;
      AMO_XOR:  result = old ^ operand;
      AMO_SMIN: result = (operand_signed < old_signed) ? operand : old;
      AMO_SMAX: result = (operand_signed > old_signed) ? operand : old;
      AMO_UMIN: result = (operand < old) ? operand : old;
      AMO_UMAX: result = (operand > old) ? operand : old;
      AMO_XCHG: result = operand;
      AMO_CAS:  result = (old == compare) ? operand : old;
      default:  result = old;
    endcase
    return result & mask;
  endfunction

  function automatic bit request_malformed(kd_core_req_t req);
    if (req.scope == SCOPE_RSVD) begin
      return 1'b1;
    end
    if (req.op == OP_ATOMIC) begin
      return !amo_be_ok(req.be, req.size) || !amo_op_ok(req.amo);
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Outstanding requests
  // --------------------------------------------------------------------------

  typedef struct {
    kd_core_req_t req;
    longint       accepted;
    longint       floor;
    longint       write_uid;
    bit           malformed;
    bit           has_result;
    bit           result_err;
    line_data_t   result;
  } pending_t;

  typedef struct {
    kd_core_req_t req;
    req_id_t      id;
  } own_write_t;

  typedef struct {
    kd_xrsp_t   rsp;
    longint     ready_at;
    line_addr_t line;
    bit         read;
  } xrsp_entry_t;

  pending_t     pending             [   req_id_t];
  bit           id_used             [    IdCount];
  kd_core_req_t req_queue           [          $];
  own_write_t   own_writes          [longint];
  longint       write_queue         [line_addr_t] [$];
  longint       write_done          [longint];
  longint       last_write          [line_addr_t];
  int unsigned  loads_out           [line_addr_t];
  longint       error_reads         [line_addr_t] [$];
  int unsigned  reads_seen          [line_addr_t];
  longint       last_response       [line_addr_t];
  xrsp_entry_t  xrsp_queue          [          $];
  longint       next_uid;
  longint       acquire_floor;
  longint       accept_count;
  longint       first_accept;
  longint       last_accept;
  int unsigned  store_accepts;
  int unsigned  read_accepts;

  // Crossbar and L2 behaviour, set by the running test
  int unsigned  ready_percent;
  int unsigned  latency_min;
  int unsigned  latency_max;
  int unsigned  read_error_permille;
  int unsigned  ack_error_permille;
  int unsigned  host_write_permille;
  int unsigned  inval_permille;
  int unsigned  starve_permille;
  bit           hold_all;
  bit           hold_line           [line_addr_t];
  bit           error_line          [line_addr_t];
  line_addr_t   host_pool           [          $];
  int unsigned  credits;
  int unsigned  starve_left;

  // Fence in progress
  bit           fence_open;
  req_id_t      fence_id;
  kd_core_req_t fence_req;
  longint       fence_accepted;
  bit           fence_err_expected;
  int unsigned  rel_messages;
  int unsigned  acq_messages;
  int unsigned  rel_acks;
  int unsigned  acq_acks;
  bit           rel_slice_seen      [     SLICES];
  bit           acq_slice_seen      [     SLICES];
  bit           rel_done_expected;
  longint       rel_cycles_expected;

  kd_xreq_t     xreq_last;
  bit           xreq_stalled;
  bit           inval_request;
  bit           in_reset;
  bit           presented;
  kd_core_req_t presented_req;

  function automatic int unsigned pending_reads();
    int unsigned count;
    count = 0;
    foreach (pending[id]) begin
      if (!pending[id].malformed
          && (pending[id].req.op == OP_LOAD || pending[id].req.op == OP_ATOMIC)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic void clear_model();
    pending.delete();
    foreach (id_used[id]) begin
      id_used[id] = 1'b0;
    end
    own_writes.delete();
    write_queue.delete();
    last_write.delete();
    loads_out.delete();
    xrsp_queue.delete();
    credits           = 0;
    starve_left       = 0;
    fence_open        = 1'b0;
    xreq_stalled      = 1'b0;
    rel_done_expected = 1'b0;
    if (presented) begin
      id_used[presented_req.id] = 1'b1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Core response checks
  // --------------------------------------------------------------------------

  function automatic void check_fence_response();
    bit acquire;
    bit is_release;
    bit system;
    bit reserved;
    acquire    = (fence_req.fence == FENCE_ACQ) || (fence_req.fence == FENCE_ACQREL);
    is_release = (fence_req.fence == FENCE_REL) || (fence_req.fence == FENCE_ACQREL);
    system     = (fence_req.scope == SCOPE_SYS);
    reserved   = (fence_req.fence == FENCE_RSVD) || (fence_req.scope == SCOPE_RSVD);
    check(
        core_rsp.err == (reserved || fence_err_expected), $sformatf(
        "fence id %0d err %0d, expected %0d", fence_id, core_rsp.err, reserved || fence_err_expected
        ));
    check(core_rsp.data == '0, "fence response data not zero");
    if (!reserved && fence_req.scope != SCOPE_WG) begin
      if (is_release) begin
        check(pending.size() == 1, "release completed before earlier accesses");
      end else begin
        check(pending_reads() == 0, "acquire completed before earlier reads");
      end
    end
    if (!reserved && system) begin
      check(!is_release || (rel_messages == SLICES && rel_acks == SLICES),
            "system release completed without every slice");
      check(!acquire || (acq_messages == SLICES && acq_acks == SLICES),
            "system acquire completed without every slice");
    end else begin
      check(rel_messages == 0 && acq_messages == 0, "fence sent unexpected slice messages");
    end
    if (!reserved && system && is_release) begin
      rel_done_expected   = 1'b1;
      rel_cycles_expected = cycle - fence_accepted;
    end
    if (!reserved && fence_req.scope != SCOPE_WG && acquire) begin
      acquire_floor = fence_accepted;
    end
    fence_open = 1'b0;
  endfunction

  function automatic void check_core_response();
    pending_t   entry;
    line_addr_t line;
    longint     floor;
    if (!pending.exists(core_rsp.id)) begin
      fail($sformatf("response for id %0d with no request", core_rsp.id));
      return;
    end
    entry = pending[core_rsp.id];
    line  = entry.req.addr;
    if (entry.req.op == OP_FENCE) begin
      check(core_rsp.kind == RSP_FENCE, "fence answered with another kind");
      check_fence_response();
    end else if (entry.malformed) begin
      check(core_rsp.err && core_rsp.data == '0, $sformatf(
            "malformed request id %0d not answered with err", core_rsp.id));
      check(core_rsp.kind == kd_rsp_kind_e'(entry.req.op), "malformed request kind");
    end else begin
      unique case (entry.req.op)
        OP_LOAD: begin
          check(core_rsp.kind == RSP_LOAD, "load answered with another kind");
          loads_out[line]--;
          last_response[line] = cycle;
          floor               = entry.floor;
          if (entry.write_uid >= 0) begin
            if (!write_done.exists(entry.write_uid)) begin
              fail($sformatf(
                   "load id %0d of line %h answered before an earlier store", core_rsp.id, line));
            end else if (write_done[entry.write_uid] > floor) begin
              floor = write_done[entry.write_uid];
            end
          end
          if (core_rsp.err) begin
            bit excused;
            excused = 1'b0;
            if (error_reads.exists(line)) begin
              foreach (error_reads[line][k]) begin
                excused |= error_reads[line][k] <= cycle && error_reads[line][k] >= floor;
              end
            end
            check(excused, $sformatf(
                  "load id %0d of line %h has err without a read error", core_rsp.id, line));
          end else begin
            load_checks++;
            check(load_legal(line, core_rsp.data, floor, cycle), $sformatf(
                  "load id %0d of line %h returned an illegal value (floor %0d)",
                  core_rsp.id,
                  line,
                  floor
                  ));
          end
        end
        OP_STORE: begin
          check(core_rsp.kind == RSP_STORE, "store answered with another kind");
          check(core_rsp.data == '0, "store response data not zero");
          check(entry.has_result && core_rsp.err == entry.result_err,
                "store answered before it reached the L2, or wrong err");
        end
        default: begin
          check(core_rsp.kind == RSP_ATOMIC, "atomic answered with another kind");
          check(entry.has_result, "atomic answered before it reached the L2");
          check(core_rsp.err == entry.result_err && core_rsp.data == entry.result, $sformatf(
                "atomic id %0d returned the wrong old value", core_rsp.id));
        end
      endcase
    end
    pending.delete(core_rsp.id);
    id_used[core_rsp.id] = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Crossbar request checks and the L2 responder
  // --------------------------------------------------------------------------

  function automatic void schedule(kd_xrsp_t rsp, line_addr_t line, bit read);
    xrsp_entry_t entry;
    entry.rsp      = rsp;
    entry.ready_at = cycle + latency_min + longint'($urandom_range(latency_max - latency_min));
    entry.line     = line;
    entry.read     = read;
    xrsp_queue.push_back(entry);
  endfunction

  function automatic void handle_fence_message();
    bit          acquire;
    int unsigned slice;
    kd_xrsp_t    rsp;
    acquire = (xreq.op == XOP_SYS_ACQ);
    slice   = int'(slice_id_t'(xreq.addr));
    check(fence_open && fence_req.scope == SCOPE_SYS, "slice message without a system fence");
    check(slice < SLICES, "slice message to a slice that does not exist");
    slice = slice % SLICES;
    if (acquire) begin
      check(fence_req.fence == FENCE_ACQ || fence_req.fence == FENCE_ACQREL,
            "acquire message for a release fence");
      check(!acq_slice_seen[slice], "second acquire message to one slice");
      check(fence_req.fence != FENCE_ACQREL || rel_acks == SLICES,
            "acquire message before the release part finished");
      check(pending_reads() == 0, "acquire message before earlier reads completed");
      acq_slice_seen[slice] = 1'b1;
      acq_messages++;
    end else begin
      check(fence_req.fence == FENCE_REL || fence_req.fence == FENCE_ACQREL,
            "release message for an acquire fence");
      check(!rel_slice_seen[slice], "second release message to one slice");
      check(pending.size() == 1, "release message before earlier accesses completed");
      rel_slice_seen[slice] = 1'b1;
      rel_messages++;
    end
    rsp      = '0;
    rsp.kind = XRSP_FENCE;
    rsp.dst  = core_id_t'(CoreId);
    rsp.src  = slice_id_t'(slice);
    rsp.tag  = xreq.tag;
    rsp.err  = ($urandom_range(999) < ack_error_permille);
    if (rsp.err) begin
      fence_err_expected = 1'b1;
    end
    if (acquire) begin
      acq_acks++;
    end else begin
      rel_acks++;
    end
    schedule(rsp, '0, 1'b0);
  endfunction

  function automatic void handle_write(bit atomic);
    longint      uid;
    own_write_t  write;
    line_addr_t  line;
    kd_xrsp_t    rsp;
    int unsigned lane;
    amo_data_t   old;
    amo_data_t   operand;
    amo_data_t   result;
    line_data_t  merged;
    line = xreq.addr;
    if (!write_queue.exists(line) || write_queue[line].size() == 0) begin
      fail($sformatf("crossbar write to line %h with no store outstanding", line));
      return;
    end
    uid   = write_queue[line].pop_front();
    write = own_writes[uid];
    check(
        write.req.op == (atomic ? OP_ATOMIC : OP_STORE) && write.req.be == xreq.be
          && write.req.data == xreq.data && write.req.scope == xreq.scope,
        $sformatf("crossbar write to line %h out of order or altered", line));
    if (atomic) begin
      check(
          write.req.amo == xreq.amo && write.req.size == xreq.size
            && write.req.compare == xreq.compare,
          "atomic fields altered");
    end
    write_done[uid] = cycle;
    rsp             = '0;
    rsp.dst         = core_id_t'(CoreId);
    rsp.src         = slice_of(line);
    rsp.tag         = xreq.tag;
    if (atomic) begin
      lane    = first_lane(xreq.be);
      old     = amo_data_t'(mem_read(line) >> (lane * 8));
      operand = amo_data_t'(xreq.data >> (lane * 8));
      result  = amo_result(xreq.amo, xreq.size, old, operand, xreq.compare);
      merged  = line_data_t'(result) << (lane * 8);
      mem_write(line, merged, xreq.be, cycle);
      if (xreq.size == AMO_SIZE_32) begin
        old[AMO_W-1:32] = '0;
      end
      rsp.kind = XRSP_DATA;
      rsp.data = line_data_t'(old) << (lane * 8);
    end else begin
      mem_write(line, xreq.data, xreq.be, cycle);
      rsp.kind = XRSP_ACK;
      rsp.data = random_line();
    end
    if (pending.exists(write.id) && pending[write.id].req == write.req) begin
      pending[write.id].has_result = 1'b1;
      pending[write.id].result_err = 1'b0;
      pending[write.id].result     = atomic ? rsp.data : '0;
    end
    schedule(rsp, line, 1'b0);
  endfunction

  function automatic void handle_read();
    line_addr_t line;
    kd_xrsp_t   rsp;
    line = xreq.addr;
    check(loads_out.exists(line) && loads_out[line] != 0, $sformatf(
          "crossbar read of line %h with no load outstanding", line));
    if (!reads_seen.exists(line)) begin
      reads_seen[line] = 0;
    end
    reads_seen[line]++;
    rsp = '0;
    rsp.kind = XRSP_DATA;
    rsp.dst = core_id_t'(CoreId);
    rsp.src = slice_of(line);
    rsp.tag = xreq.tag;
    rsp.err = (error_line.exists(line) && error_line[line]) ||
        ($urandom_range(999) < read_error_permille);
    if (rsp.err) begin
      rsp.data = random_line();
      error_reads[line].push_back(cycle);
    end else begin
      rsp.data = mem_read(line);
    end
    schedule(rsp, line, 1'b1);
  endfunction

  function automatic void monitor_xreq();
    if (xreq_stalled) begin
      check(xreq_valid && xreq == xreq_last, "crossbar request changed while stalled");
    end
    xreq_stalled = xreq_valid && !xreq_ready;
    xreq_last    = xreq;
    if (!(xreq_valid && xreq_ready)) begin
      return;
    end
    check(xreq.src == core_id_t'(CoreId), "crossbar request with the wrong source");
    unique case (xreq.op)
      XOP_READ:                 handle_read();
      XOP_WRITE:                handle_write(1'b0);
      XOP_ATOMIC:               handle_write(1'b1);
      XOP_SYS_REL, XOP_SYS_ACQ: handle_fence_message();
      default:                  fail("crossbar request with an unknown op");
    endcase
  endfunction

  function automatic void send_xrsp();
    int unsigned eligible[$];
    int unsigned pick;
    xrsp_valid <= 1'b0;
    if (starve_left != 0) begin
      starve_left--;
      return;
    end
    if (starve_permille != 0 && $urandom_range(999) < starve_permille) begin
      starve_left = $urandom_range(60, 5);
      return;
    end
    if (credits == 0 || hold_all) begin
      return;
    end
    foreach (xrsp_queue[k]) begin
      if (xrsp_queue[k].ready_at <= cycle && !(xrsp_queue[k].read && hold_line.exists(
              xrsp_queue[k].line
          ) && hold_line[xrsp_queue[k].line])) begin
        eligible.push_back(k);
      end
    end
    if (eligible.size() == 0) begin
      return;
    end
    pick = eligible[$urandom_range(eligible.size()-1)];
    xrsp_valid <= 1'b1;
    xrsp       <= xrsp_queue[pick].rsp;
    xrsp_queue.delete(pick);
    credits--;
  endfunction

  // --------------------------------------------------------------------------
  // Core request acceptance
  // --------------------------------------------------------------------------

  function automatic void accept_core_request();
    pending_t   entry;
    own_write_t write;
    line_addr_t line;
    check(!fence_open, "request accepted while a fence was in progress");
    entry.req        = core_req;
    entry.accepted   = cycle;
    entry.floor      = acquire_floor;
    entry.write_uid  = -1;
    entry.malformed  = (core_req.op != OP_FENCE) && request_malformed(core_req);
    entry.has_result = 1'b0;
    entry.result_err = 1'b0;
    entry.result     = '0;
    line             = core_req.addr;
    accept_count++;
    if (accept_count == 1) begin
      first_accept = cycle;
    end
    last_accept = cycle;
    if (core_req.op == OP_FENCE) begin
      fence_open         = 1'b1;
      fence_id           = core_req.id;
      fence_req          = core_req;
      fence_accepted     = cycle;
      fence_err_expected = 1'b0;
      rel_messages       = 0;
      acq_messages       = 0;
      rel_acks           = 0;
      acq_acks           = 0;
      foreach (rel_slice_seen[s]) begin
        rel_slice_seen[s] = 1'b0;
        acq_slice_seen[s] = 1'b0;
      end
    end else if (!entry.malformed) begin
      if (core_req.op == OP_LOAD) begin
        if (core_req.scope != SCOPE_WG) begin
          entry.floor = cycle;
        end
        if (last_write.exists(line)) begin
          entry.write_uid = last_write[line];
        end
        if (!loads_out.exists(line)) begin
          loads_out[line] = 0;
        end
        loads_out[line]++;
        read_accepts++;
      end else begin
        write.req            = core_req;
        write.id             = core_req.id;
        own_writes[next_uid] = write;
        write_queue[line].push_back(next_uid);
        last_write[line] = next_uid;
        next_uid++;
        store_accepts++;
        if (core_req.op == OP_ATOMIC) begin
          read_accepts++;
        end
      end
    end
    pending[core_req.id] = entry;
  endfunction

  function automatic bit next_free_id(output req_id_t id);
    for (int unsigned k = 0; k < IdCount; k++) begin
      if (!id_used[k]) begin
        id = req_id_t'(k);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void present_next();
    req_id_t id;
    if (req_queue.size() == 0 || !next_free_id(id)) begin
      return;
    end
    presented_req    = req_queue.pop_front();
    presented_req.id = id;
    presented        = 1'b1;
    id_used[id]      = 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle engine
  // --------------------------------------------------------------------------

  // All checks and all driving of the ports happen here at the rising edge.
  // Test sequences run at the falling edge and only queue work or change
  // settings, so the two never race.
  always @(posedge clk_i) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      fail("watchdog expired");
      $display("TEST FAILED");
      $finish;
    end
    if (!rst_ni) begin
      // Whatever was offered before reset is dropped
      if (!in_reset) begin
        presented = 1'b0;
      end
      in_reset = 1'b1;
      clear_model();
      acquire_floor = cycle;
      check(!core_req_ready, "core ready while in reset");
      check(!xreq_valid && !core_rsp_valid && !xrsp_credit, "output asserted while in reset");
      xrsp_valid <= 1'b0;
      xreq_ready <= 1'b0;
      inval_all  <= 1'b0;
      if (!presented) begin
        present_next();
      end
    end else begin
      in_reset = 1'b0;
      if (!enable) begin
        check(!core_req_ready, "core ready while enable is low");
      end
      if (!core_req_valid) begin
        check(core_req_ready == shadow_ready, "core ready follows the request while valid is low");
      end

      // Credits returned by the L1
      if (xrsp_credit) begin
        credits++;
        check(credits <= L1_RSP_DEPTH, "more credits than response buffer entries");
      end

      // Core responses, with rel_done beside a system release
      if (core_rsp_valid) begin
        check_core_response();
      end
      if (rel_done_expected) begin
        check(rel_done && rel_cycles == 32'(rel_cycles_expected), $sformatf(
              "release latency %0d reported as %0d (done %0d)",
              rel_cycles_expected,
              rel_cycles,
              rel_done
              ));
        rel_done_expected = 1'b0;
      end else begin
        check(!rel_done, "release done without a system release");
      end

      // Crossbar requests, executed at once by the L2 model
      monitor_xreq();
      xreq_ready <= ($urandom_range(99) < ready_percent);

      // Host writes
      if (host_pool.size() != 0 && $urandom_range(999) < host_write_permille) begin
        mem_write(host_pool[$urandom_range(host_pool.size()-1)], random_line(), random_mask(),
                  cycle);
      end

      // Invalidate-all pulses
      inval_all <= inval_request || ($urandom_range(999) < inval_permille);
      inval_request = 1'b0;

      // Crossbar responses
      send_xrsp();

      // Core requests
      if (core_req_valid && core_req_ready) begin
        accept_core_request();
        presented = 1'b0;
      end
      if (!presented) begin
        present_next();
      end

      // Hang check
      foreach (pending[id]) begin
        if (cycle - pending[id].accepted > HangCycles) begin
          fail($sformatf("request id %0d has no response after %0d cycles", id, HangCycles));
          pending[id].accepted = cycle;
        end
      end
    end
    core_req_valid <= presented;
    core_req       <= presented_req;
  end

  // --------------------------------------------------------------------------
  // Request builders
  // --------------------------------------------------------------------------

  function automatic line_addr_t line_at(int unsigned set, int unsigned tag);
    return line_addr_t'((longint'(tag) << L1_SET_W) | longint'(set % L1_SETS));
  endfunction

  function automatic kd_core_req_t make_load(line_addr_t line, kd_scope_e scope = SCOPE_WG);
    kd_core_req_t req;
    req       = '0;
    req.op    = OP_LOAD;
    req.scope = scope;
    req.addr  = line;
    req.be    = random_mask();
    req.data  = random_line();
    return req;
  endfunction

  function automatic kd_core_req_t make_store(line_addr_t line, kd_scope_e scope = SCOPE_WG);
    kd_core_req_t req;
    req       = '0;
    req.op    = OP_STORE;
    req.scope = scope;
    req.addr  = line;
    req.be    = ($urandom_range(9) == 0) ? '0 : random_mask();
    req.data  = random_line();
    return req;
  endfunction

  function automatic kd_core_req_t make_atomic(line_addr_t line, kd_scope_e scope = SCOPE_DEV);
    kd_core_req_t req;
    int unsigned  lane;
    req         = '0;
    req.op      = OP_ATOMIC;
    req.scope   = scope;
    req.addr    = line;
    req.amo     = kd_amo_e'($urandom_range(9));
    req.size    = kd_amo_size_e'($urandom_range(1));
    lane        = (req.size == AMO_SIZE_64) ? $urandom_range(7) * 8 : $urandom_range(15) * 4;
    req.be      = ((req.size == AMO_SIZE_64) ? byte_mask_t'(8'hff) : byte_mask_t'(8'h0f)) << lane;
    req.data    = random_line();
    req.compare = {$urandom, $urandom};
    // Half of the compare-and-swaps compare equal, taken from the current line
    if (req.amo == AMO_CAS && $urandom_range(1) == 0) begin
      req.compare = amo_data_t'(mem_read(line) >> (lane * 8));
    end
    return req;
  endfunction

  function automatic kd_core_req_t make_fence(kd_fence_e kind, kd_scope_e scope);
    kd_core_req_t req;
    req       = '0;
    req.op    = OP_FENCE;
    req.fence = kind;
    req.scope = scope;
    return req;
  endfunction

  // --------------------------------------------------------------------------
  // Sequence helpers
  // --------------------------------------------------------------------------

  task automatic step(int unsigned count = 1);
    repeat (count) @(negedge clk_i);
  endtask

  task automatic push(kd_core_req_t req);
    req_queue.push_back(req);
  endtask

  task automatic drain();
    longint started;
    started = cycle;
    step();
    while (req_queue.size() != 0 || presented || pending.size() != 0) begin
      if (cycle - started > HangCycles) begin
        fail($sformatf("drain did not finish, %0d requests open", pending.size()));
        return;
      end
      step();
    end
  endtask

  function automatic int unsigned reads_of(line_addr_t line);
    return reads_seen.exists(line) ? reads_seen[line] : 0;
  endfunction

  task automatic expect_hit(line_addr_t line, string what);
    int unsigned reads_before;
    reads_before = reads_of(line);
    push(make_load(line));
    drain();
    check(reads_of(line) == reads_before, $sformatf("%s: load of line %h missed", what, line));
  endtask

  task automatic expect_miss(line_addr_t line, string what);
    int unsigned reads_before;
    reads_before = reads_of(line);
    push(make_load(line));
    drain();
    check(reads_of(line) == reads_before + 1, $sformatf(
          "%s: load of line %h did not miss once", what, line));
  endtask

  task automatic flash_clear();
    push(make_fence(FENCE_ACQ, SCOPE_DEV));
    drain();
  endtask

  task automatic pulse_inval();
    inval_request = 1'b1;
    step(8);
  endtask

  task automatic wait_reads(line_addr_t line, int unsigned count);
    int unsigned waited;
    waited = 0;
    while (reads_of(
        line
    ) < count && waited < 1000) begin
      step();
      waited++;
    end
    check(reads_of(line) >= count, $sformatf("line %h was never read", line));
  endtask

  task automatic quiet_settings();
    ready_percent       = 100;
    latency_min         = 1;
    latency_max         = 4;
    read_error_permille = 0;
    ack_error_permille  = 0;
    host_write_permille = 0;
    inval_permille      = 0;
    starve_permille     = 0;
    hold_all            = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------

  task automatic case_hit_miss();
    line_addr_t line;
    flash_clear();
    for (int unsigned k = 0; k < 8; k++) begin
      line = line_at(k, 40 + k);
      expect_miss(line, "first load");
      expect_hit(line, "second load");
    end
  endtask

  task automatic case_secondary_miss();
    line_addr_t  line;
    int unsigned reads_before;
    flash_clear();
    line            = line_at(3, 50);
    reads_before    = reads_of(line);
    hold_line[line] = 1'b1;
    for (int unsigned k = 0; k <= L1_TARGETS; k++) begin
      push(make_load(line));
    end
    step(40);
    check(reads_of(line) == reads_before + 2, $sformatf(
          "%0d loads to one line sent %0d reads, expected 2",
          L1_TARGETS + 1,
          reads_of(
              line
          ) - reads_before
          ));
    hold_line[line] = 1'b0;
    drain();
    expect_hit(line, "after joined fill");
  endtask

  task automatic case_mshr_exhaustion();
    int unsigned count;
    line_addr_t  lines [$];
    flash_clear();
    count = (L1_SETS < L1_MSHRS + 4) ? L1_SETS : L1_MSHRS + 4;
    for (int unsigned k = 0; k < count; k++) begin
      lines.push_back(line_at(k, 60));
      hold_line[lines[k]] = 1'b1;
      push(make_load(lines[k]));
    end
    step(60);
    foreach (lines[k]) begin
      check(reads_of(lines[k]) == 1, "each missing line read once");
      hold_line[lines[k]] = 1'b0;
    end
    drain();
    foreach (lines[k]) begin
      if (k < L1_MSHRS) begin
        expect_hit(lines[k], "allocated miss");
      end else begin
        expect_miss(lines[k], "non-allocating read");
      end
    end
  endtask

  task automatic case_store_closes_mshr();
    line_addr_t line;
    flash_clear();

    // A fill whose MSHR was closed by a store is delivered, not installed
    line            = line_at(5, 70);
    hold_line[line] = 1'b1;
    push(make_load(line));
    wait_reads(line, 1);
    push(make_store(line));
    step(20);
    hold_line[line] = 1'b0;
    drain();
    expect_miss(line, "after closed fill");

    // A load after the store does not join the closed MSHR
    line            = line_at(6, 71);
    hold_line[line] = 1'b1;
    push(make_load(line));
    wait_reads(line, 1);
    push(make_store(line, SCOPE_SYS));
    push(make_load(line));
    step(30);
    check(reads_of(line) == 2, "load after a store joined the closed MSHR");
    hold_line[line] = 1'b0;
    drain();
    expect_hit(line, "fill of the MSHR opened after the store");
  endtask

  task automatic case_fill_after_acquire();
    line_addr_t line;
    flash_clear();
    line            = line_at(7, 80);
    hold_line[line] = 1'b1;
    push(make_load(line));
    wait_reads(line, 1);
    mem_write(line, random_line(), '1, cycle + 1);
    pulse_inval();
    step(20);
    hold_line[line] = 1'b0;
    drain();
    expect_miss(line, "fill returned after an invalidate");
  endtask

  task automatic case_epoch_guard();
    line_addr_t  held;
    line_addr_t  other;
    int unsigned other_reads;
    longint      accepted_before;
    flash_clear();
    held            = line_at(8, 90);
    other           = line_at(9, 91);
    hold_line[held] = 1'b1;
    push(make_load(held));
    wait_reads(held, 1);

    // Advance the epoch to one short of the held miss's epoch
    for (int unsigned k = 0; k + 1 < EpochCount; k++) begin
      pulse_inval();
    end
    push(make_load(other));
    step(40);
    other_reads = reads_of(other);

    // The next advance must wait for the held fill, and holds the core off
    pulse_inval();
    accepted_before = accept_count;
    push(make_load(other));
    step(60);
    check(accept_count == accepted_before, "flash clear did not wait on the epoch guard");
    hold_line[held] = 1'b0;
    step(40);
    check(accept_count == accepted_before + 1, "load not accepted after the guard cleared");
    drain();
    check(reads_of(other) == other_reads + 1,
          "line installed before the guarded flash clear still hit");
    expect_miss(held, "stale-epoch fill");
  endtask

  task automatic case_fill_error();
    line_addr_t line;
    flash_clear();
    line             = line_at(10, 100);
    error_line[line] = 1'b1;
    push(make_load(line));
    drain();
    error_line[line] = 1'b0;
    expect_miss(line, "after a fill with err");
    expect_hit(line, "after a clean refill");
  endtask

  task automatic case_flash_clear();
    line_addr_t lines[$];
    flash_clear();
    for (int unsigned k = 0; k < 6; k++) begin
      lines.push_back(line_at(k, 110 + k / L1_SETS));
      push(make_load(lines[k]));
    end
    drain();
    pulse_inval();
    foreach (lines[k]) begin
      expect_miss(lines[k], "after invalidate-all");
    end
  endtask

  task automatic case_bypass();
    line_addr_t  line;
    kd_scope_e   scope;
    int unsigned reads_before;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      scope = (pass == 0) ? SCOPE_DEV : SCOPE_SYS;
      flash_clear();
      line = line_at(12 + pass, 120);
      expect_miss(line, "workgroup load");
      expect_hit(line, "workgroup reload");

      // The host changes the line; the bypassing load must see it
      mem_write(line, random_line(), '1, cycle + 1);
      step();
      reads_before = reads_of(line);
      push(make_load(line, scope));
      drain();
      check(reads_of(line) == reads_before + 1, "bypassing load was not sent to the L2");
      expect_miss(line, "workgroup load after bypass");

      // A bypassing load never joins and closes the open MSHR
      line            = line_at(14 + pass, 121);
      hold_line[line] = 1'b1;
      push(make_load(line));
      wait_reads(line, 1);
      push(make_load(line, scope));
      step(20);
      push(make_load(line));
      step(30);
      check(reads_of(line) == 3, "bypassing load joined, or the MSHR stayed open");
      hold_line[line] = 1'b0;
      drain();
      expect_hit(line, "fill of the MSHR opened after the bypass");
    end
  endtask

  task automatic case_hit_rate();
    line_addr_t  lines        [$];
    int unsigned count;
    longint      span;
    line_addr_t  bypass;
    int          reads_before;
    flash_clear();
    count = (L1_SETS * L1_WAYS < 16) ? L1_SETS * L1_WAYS : 16;
    for (int unsigned k = 0; k < count; k++) begin
      lines.push_back(line_at(k, 130 + k / L1_SETS));
      expect_miss(lines[k], "warm-up load");
    end
    count        = 2000;
    accept_count = 0;
    reads_before = 0;
    foreach (lines[k]) begin
      reads_before += reads_of(lines[k]);
    end
    for (int unsigned k = 0; k < count; k++) begin
      push(make_load(lines[k%lines.size()]));
    end
    drain();
    foreach (lines[k]) begin
      reads_before -= reads_of(lines[k]);
    end
    check(reads_before == 0, "hit stream sent reads to the L2");
    span = last_accept - first_accept + 1;
    $display("hit rate: %0d loads accepted in %0d cycles", accept_count, span);
    check(accept_count == longint'(count) && span == longint'(count), $sformatf(
          "hit stream took %0d cycles for %0d loads", span, count));

    // A bypassing load ahead of a long hit stream must not wait for its end
    accept_count = 0;
    bypass       = line_at(0, 139);
    push(make_load(bypass, SCOPE_DEV));
    for (int unsigned k = 0; k < 300; k++) begin
      push(make_load(lines[k%lines.size()]));
    end
    drain();
    check(last_response[bypass] - first_accept <= 50, $sformatf(
          "bypass response starved for %0d cycles by hits", last_response[bypass] - first_accept));
  endtask

  task automatic case_counter_limit();
    line_addr_t  line;
    int unsigned reads_before;
    flash_clear();
    hold_all     = 1'b1;
    reads_before = store_accepts;
    for (int unsigned k = 0; k < SCOPE_CNT_MAX + 8; k++) begin
      line = line_at(k, 140);
      while (slice_of(
          line
      ) != '0) begin
        line = line + L1_SETS;
      end
      push(make_store(line));
    end
    step(400);
    check(store_accepts - reads_before == SCOPE_CNT_MAX, $sformatf(
          "%0d stores to one slice accepted, limit %0d", store_accepts - reads_before, SCOPE_CNT_MAX
          ));
    hold_all = 1'b0;
    drain();

    hold_all     = 1'b1;
    reads_before = read_accepts;
    for (int unsigned k = 0; k < SCOPE_CNT_MAX + 8; k++) begin
      push(make_load(line_at(k, 150 + k / L1_SETS)));
    end
    step(400);
    check(read_accepts - reads_before == SCOPE_CNT_MAX, $sformatf(
          "%0d loads accepted, limit %0d", read_accepts - reads_before, SCOPE_CNT_MAX));
    hold_all = 1'b0;
    drain();
  endtask

  task automatic case_malformed();
    kd_core_req_t req;
    line_addr_t   line;
    flash_clear();
    line = line_at(17, 160);
    expect_miss(line, "install before malformed requests");

    push(make_load(line, SCOPE_RSVD));
    push(make_store(line, SCOPE_RSVD));
    req    = make_atomic(line);
    req.be = byte_mask_t'(8'h3c);
    push(req);
    req     = make_atomic(line);
    req.amo = kd_amo_e'(4'hf);
    push(req);
    push(make_atomic(line, SCOPE_RSVD));
    drain();
    expect_hit(line, "malformed requests change nothing");

    for (int unsigned k = 0; k < 12; k++) begin
      push(make_atomic(line, (k % 2 == 0) ? SCOPE_DEV : SCOPE_WG));
      drain();
      expect_miss(line, "after an atomic");
    end
  endtask

  task automatic case_fences();
    line_addr_t line;
    kd_fence_e  kind;
    kd_scope_e  scope;
    bit         acquire;
    bit         valid;
    latency_max = 30;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      ack_error_permille = (pass == 0) ? 0 : 400;
      for (int unsigned s = 0; s < 4; s++) begin
        for (int unsigned f = 0; f < 4; f++) begin
          scope   = kd_scope_e'(s);
          kind    = kd_fence_e'(f);
          valid   = (scope != SCOPE_RSVD) && (kind != FENCE_RSVD);
          acquire = valid && (scope != SCOPE_WG) && (kind == FENCE_ACQ || kind == FENCE_ACQREL);
          line    = line_at(18 + s, 170 + f);
          expect_miss(line, "before fence");
          for (int unsigned k = 0; k < 6; k++) begin
            push(make_store(line_at(20 + k, 180)));
            push(make_load(line_at(26 + k, 181 + pass), SCOPE_DEV));
          end
          push(make_fence(kind, scope));
          drain();
          if (acquire) begin
            expect_miss(line, "after acquire fence");
          end else begin
            expect_hit(line, "after fence without acquire");
          end
        end
      end
    end
    ack_error_permille = 0;
    latency_max        = 4;
  endtask

  task automatic run_directed();
    quiet_settings();
    case_hit_miss();
    case_secondary_miss();
    case_mshr_exhaustion();
    case_store_closes_mshr();
    case_fill_after_acquire();
    case_epoch_guard();
    case_fill_error();
    case_flash_clear();
    case_bypass();
    case_malformed();
    case_fences();
    case_counter_limit();
    case_hit_rate();
  endtask

  // --------------------------------------------------------------------------
  // Random traffic
  // --------------------------------------------------------------------------

  function automatic kd_core_req_t random_request(line_addr_t line);
    int unsigned pick;
    kd_scope_e   scope;
    pick  = $urandom_range(999);
    scope = kd_scope_e'($urandom_range(2));
    if (pick < 500) begin
      return make_load(line);
    end else if (pick < 580) begin
      return make_load(line, (scope == SCOPE_WG) ? SCOPE_DEV : scope);
    end else if (pick < 830) begin
      return make_store(line, scope);
    end else if (pick < 900) begin
      return make_atomic(line, scope);
    end else if (pick < 915) begin
      return make_load(line, SCOPE_RSVD);
    end else if (pick < 930) begin
      kd_core_req_t req;
      req    = make_atomic(line, scope);
      req.be = random_mask();
      return req;
    end else if (pick < 960) begin
      return make_fence(kd_fence_e'($urandom_range(3)), kd_scope_e'($urandom_range(3)));
    end
    return make_load(line);
  endfunction

  task automatic run_random(int unsigned count, bit with_reset);
    line_addr_t  pool     [$];
    longint      reset_at;
    int unsigned sets;
    sets = (L1_SETS < 8) ? L1_SETS : 8;
    for (int unsigned s = 0; s < sets; s++) begin
      for (int unsigned t = 0; t < L1_WAYS + 2; t++) begin
        pool.push_back(line_at(s, 200 + t));
      end
    end
    host_pool           = pool;
    ready_percent       = 70;
    latency_min         = 1;
    latency_max         = 40;
    read_error_permille = 15;
    ack_error_permille  = 100;
    host_write_permille = 10;
    inval_permille      = 3;
    starve_permille     = 4;
    reset_at            = $urandom_range(count * 3 / 4, count / 4);
    for (int unsigned k = 0; k < count; k++) begin
      push(random_request(pool[$urandom_range(pool.size()-1)]));
      while (req_queue.size() > 2) begin
        step();
      end
      if ($urandom_range(3) == 0) begin
        step($urandom_range(3));
      end
      if (with_reset && k == reset_at) begin
        req_queue.delete();
        do_reset_with_first_access(pool[0]);
      end
    end
    host_write_permille = 0;
    inval_permille      = 0;
    starve_permille     = 0;
    drain();
    host_pool.delete();
  endtask

  // --------------------------------------------------------------------------
  // Reset cases
  // --------------------------------------------------------------------------

  // The load is presented while reset is asserted, so it is offered in the
  // first cycle after reset and must be accepted there and miss.
  task automatic do_reset_with_first_access(line_addr_t line);
    longint      released;
    int unsigned reads_before;
    step();
    rst_ni = 1'b0;
    enable = 1'b0;
    step(2);
    reads_before = reads_of(line);
    accept_count = 0;
    push(make_load(line));
    step(3);
    released = cycle;
    rst_ni   = 1'b1;
    enable   = 1'b1;
    step();
    check(accept_count == 1 && first_accept == released + 1,
          "access in the first cycle after reset not accepted");
    drain();
    check(reads_of(line) == reads_before + 1, "first access after reset did not miss");
  endtask

  task automatic run_reset();
    line_addr_t line;
    longint     accepted_before;
    quiet_settings();

    // Hold enable low after reset with a request waiting
    line = line_at(1, 230);
    expect_miss(line, "before reset");
    expect_hit(line, "before reset");
    step();
    rst_ni = 1'b0;
    enable = 1'b0;
    step(3);
    rst_ni          = 1'b1;
    accepted_before = accept_count;
    push(make_load(line));
    step(30);
    check(accept_count == accepted_before, "request accepted while enable was low");
    enable = 1'b1;
    drain();
    check(reads_of(line) == 2, "cache not empty after reset");

    // Reset with responses and fills in flight, then the first-cycle access
    for (int unsigned round = 0; round < 4; round++) begin
      ready_percent = 80;
      latency_max   = 30;
      for (int unsigned k = 0; k < 40; k++) begin
        push(random_request(line_at(k, 240 + k % 3)));
      end
      step(25 + round * 7);
      req_queue.delete();
      do_reset_with_first_access(line_at(round, 240));
      quiet_settings();
    end
    run_random(1500, 1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    int unsigned requests;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "directed";
    end
    if (!$value$plusargs("requests=%d", requests)) begin
      requests = 20_000;
    end
    errors         = 0;
    checks         = 0;
    load_checks    = 0;
    cycle          = 0;
    inval_request  = 1'b0;
    in_reset       = 1'b0;
    presented      = 1'b0;
    presented_req  = '0;
    next_uid       = 0;
    acquire_floor  = 0;
    accept_count   = 0;
    first_accept   = 0;
    last_accept    = 0;
    store_accepts  = 0;
    read_accepts   = 0;
    rst_ni         = 1'b1;
    enable         = 1'b0;
    inval_all      = 1'b0;
    core_req_valid = 1'b0;
    core_req       = '0;
    xreq_ready     = 1'b0;
    xrsp_valid     = 1'b0;
    xrsp           = '0;
    quiet_settings();
    clear_model();
    #2;
    rst_ni = 1'b0;
    step(5);
    rst_ni = 1'b1;
    step(3);
    enable = 1'b1;

    unique case (test_name)
      "directed": run_directed();
      "random":   run_random(requests, 1'b0);
      "reset":    run_reset();
      default:    fail($sformatf("unknown test %s", test_name));
    endcase
    drain();
    step(20);

    $display("%s: %0d checks, %0d load values checked, %0d errors", test_name, checks, load_checks,
             errors);
    if (errors == 0 && checks >= MinChecks) begin
      $display("TEST PASSED");
    end else begin
      if (checks < MinChecks) begin
        $display("only %0d checks ran, at least %0d needed", checks, MinChecks);
      end
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
