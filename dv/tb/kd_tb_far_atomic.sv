// ============================================================================
// kd_tb_far_atomic.sv
// Far end of one slice's far-atomic channel
// ============================================================================

`include "kd_assert.svh"

module kd_tb_far_atomic
  import kd_pkg::*;
  import kd_ref_pkg::*;
  import kd_tb_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        req_valid_i,
  output logic        req_ready_o,
  input  kd_far_req_t req_i,
  output logic        rsp_valid_o,
  input  logic        rsp_ready_i,
  output kd_far_rsp_t rsp_o,
  input  logic        aw_valid_i,
  input  logic        aw_ready_i,
  input  kd_axi_aw_t  aw_i,
  input  logic        b_valid_i,
  input  logic        b_ready_i,
  input  kd_axi_b_t   b_i
);

  localparam int unsigned WriteIds = 1 << AXI_WID_W;

  class kd_tb_far_pending;
    mshr_id_t  id;
    amo_data_t data;
    bit        err;
    int        due;
  endclass

  kd_tb_random      random;
  kd_tb_far_pending pending   [       $];
  kd_tb_far_pending sent;
  line_addr_t       write_line[WriteIds];
  bit               write_open[WriteIds];

  function automatic string where();
    return $sformatf("far port %0d", PORT);
  endfunction

  // Far atomics in flight at reset stay performed, but no core will claim
  // their old values
  function automatic void reset_state();
    kd_tb_far_record kept[$];
    foreach (env.far_done[position]) begin
      if (env.far_done[position].port != PORT) begin
        kept.push_back(env.far_done[position]);
      end
    end
    env.far_done = kept;
    pending.delete();
    sent = null;
    foreach (write_open[id]) begin
      write_open[id] = 1'b0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Writes waiting for B
  // --------------------------------------------------------------------------

  function automatic void track_writes();
    if (aw_valid_i && aw_ready_i) begin
      write_line[aw_i.id] = line_addr_t'(aw_i.addr >> OFFSET_W);
      write_open[aw_i.id] = 1'b1;
    end
    if (b_valid_i && b_ready_i) begin
      write_open[b_i.id] = 1'b0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Request rules
  // --------------------------------------------------------------------------

  function automatic void check_request();
    line_addr_t  line;
    amo_data_t   unused;
    int unsigned alignment;

    line      = line_addr_t'(req_i.addr >> OFFSET_W);
    alignment = (req_i.size == AMO_SIZE_64) ? 8 : 4;
    unused    = ~amo_size_mask(req_i.size);
    if (req_i.addr % alignment != 0) begin
      env.fail($sformatf(
               "%s request id %0d addr 0x%010h not aligned to %0d bytes",
               where(),
               req_i.id,
               req_i.addr,
               alignment
               ));
    end
    if ((req_i.operand & unused) != '0 || (req_i.compare & unused) != '0) begin
      env.fail($sformatf(
               "%s request id %0d operand 0x%016h compare 0x%016h, upper bits of a 32-bit word set",
               where(),
               req_i.id,
               req_i.operand,
               req_i.compare
               ));
    end
    if (!amo_op_ok(req_i.amo)) begin
      env.fail($sformatf("%s request id %0d with reserved code %0d", where(), req_i.id, req_i.amo));
    end
    if (int'(req_i.id) >= int'(L2_MSHRS)) begin
      env.fail($sformatf("%s request id %0d is not an MSHR index", where(), req_i.id));
    end
    if (slice_of_line(line) != PORT) begin
      env.fail(
          $sformatf(
          "%s request addr 0x%010h belongs to slice %0d", where(), req_i.addr, slice_of_line(line)
          ));
    end
    foreach (pending[position]) begin
      if (pending[position].id == req_i.id) begin
        env.fail($sformatf("%s request id %0d reused before its response", where(), req_i.id));
      end
    end
    foreach (write_open[id]) begin
      if (write_open[id] && write_line[id] == line) begin
        env.fail($sformatf(
                 "%s request for line 0x%09h while write id %0d of the line waits for B",
                 where(),
                 line,
                 id
                 ));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Operation at memory
  // --------------------------------------------------------------------------

  // The operation is performed on the shared memory image at acceptance. An
  // injected error leaves memory alone and returns junk data, and a 32-bit
  // old value carries junk in its upper half, which the slice must ignore.
  function automatic void perform();
    kd_tb_far_record  record;
    kd_tb_far_pending entry;
    line_addr_t       line;
    line_data_t       contents;
    byte_mask_t       be;

    line = line_addr_t'(req_i.addr >> OFFSET_W);
    be = byte_mask_t'((req_i.size == AMO_SIZE_64) ? 8'hff : 8'h0f) << req_i.addr[OFFSET_W-1:0];
    record = new();
    record.port = PORT;
    record.addr = req_i.addr;
    record.amo = req_i.amo;
    record.size = req_i.size;
    record.operand = req_i.operand;
    record.compare = req_i.compare;
    record.err = random.chance(env.far_error_percent);
    record.accepted = env.cycle;
    contents = env.memory.read(line);
    record.old = amo_extract(contents, be, req_i.size);
    record.result = amo_result(req_i.amo, req_i.size, record.old, req_i.operand, req_i.compare);
    if (env.far_error_due && env.far_error_percent != 0) begin
      record.err        = 1'b1;
      env.far_error_due = 1'b0;
    end
    if (!record.err) begin
      env.memory.write(line, amo_place(record.result, be, req_i.size), be);
    end
    env.far_done.push_back(record);
    env.far_requests++;
    env.far_errors += record.err;

    entry = new();
    entry.id = req_i.id;
    entry.err = record.err;
    entry.data = record.err ? random.next64() :
        record.old | (random.next64() & ~amo_size_mask(req_i.size));
    entry.due = env.cycle + int'(env.far_latency) + int'(random.below(env.far_jitter + 1));
    pending.push_back(entry);
  endfunction

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------

  // Any due response may go next, so responses overtake each other
  function automatic void offer();
    kd_tb_far_pending ready[$];
    rsp_valid_o <= 1'b0;
    sent = null;
    if (env.far_hold[PORT]) begin
      return;
    end
    foreach (pending[position]) begin
      if (pending[position].due <= env.cycle + 1) begin
        ready.push_back(pending[position]);
      end
    end
    if (ready.size() == 0) begin
      return;
    end
    sent = ready[random.below(ready.size())];
    rsp_valid_o <= 1'b1;
    rsp_o.id    <= sent.id;
    rsp_o.err   <= sent.err;
    rsp_o.data  <= sent.data;
  endfunction

  function automatic void finish();
    foreach (pending[position]) begin
      if (pending[position] == sent) begin
        pending.delete(position);
        break;
      end
    end
    sent = null;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle behaviour
  // --------------------------------------------------------------------------

  always @(posedge clk_i or negedge rst_ni) begin
    if (random == null) begin
      random = new(env.seed, 2000 + PORT);
    end
    if (!rst_ni) begin
      reset_state();
      rsp_valid_o <= 1'b0;
      rsp_o       <= '0;
      req_ready_o <= 1'b0;
    end else begin
      if (rsp_valid_o && rsp_ready_i) begin
        finish();
      end
      if (req_valid_i && req_ready_o) begin
        check_request();
        perform();
      end
      track_writes();
      if (!(rsp_valid_o && !rsp_ready_i)) begin
        offer();
      end
      req_ready_o <= random.chance(env.far_ready_percent);
    end
  end

  // --------------------------------------------------------------------------
  // Handshake rules
  // --------------------------------------------------------------------------

  `KD_ASSERT(FarRequestHeld, req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i))

endmodule
