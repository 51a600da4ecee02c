// ============================================================================
// kd_tb_core_agent.sv
// Coalescer-side driver and response checker for one core
// ============================================================================

`include "kd_assert.svh"

module kd_tb_core_agent
  import kd_pkg::*;
  import kd_ref_pkg::*;
  import kd_tb_pkg::*;
#(
  parameter int unsigned CORE = 0
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  output logic         req_valid_o,
  input  logic         req_ready_i,
  output kd_core_req_t req_o,
  input  logic         rsp_valid_i,
  input  kd_core_rsp_t rsp_i
);

  // --------------------------------------------------------------------------
  // Outstanding requests
  // --------------------------------------------------------------------------

  class kd_tb_pending;
    kd_tb_op_t   op;
    int          accepted;
    kd_ref_store store;
  endclass

  kd_tb_pending pending    [IDS];
  int unsigned  free_ids   [  $];
  kd_tb_op_t    presented;
  bit           fence_open;
  req_id_t      fence_id;

  function automatic void release_all();
    free_ids.delete();
    foreach (pending[id]) begin
      pending[id] = null;
      if (!(env.hold_in_reset && req_valid_o && req_o.id == req_id_t'(id))) begin
        free_ids.push_back(id);
      end
    end
    fence_open            = 1'b0;
    env.outstanding[CORE] = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Response check
  // --------------------------------------------------------------------------

  function automatic string case_of(kd_tb_pending entry, req_id_t id);
    string request;
    request = op_name(entry.op);
    return $sformatf(
        "core %0d id 0x%02h %s accepted %0d answered %0d",
        CORE,
        id,
        request,
        entry.accepted,
        env.cycle
    );
  endfunction

  function automatic void take_response();
    kd_tb_pending entry;
    kd_rsp_kind_e expected;
    string        verdict;

    entry = pending[rsp_i.id];
    if (entry == null) begin
      env.fail($sformatf(
               "core %0d response kind %s id 0x%02h matches no outstanding request",
               CORE,
               rsp_i.kind.name(),
               rsp_i.id
               ));
      return;
    end
    case (entry.op.op)
      OP_LOAD:  expected = RSP_LOAD;
      OP_STORE: expected = RSP_STORE;
      OP_FENCE: expected = RSP_FENCE;
      default:  expected = RSP_ATOMIC;
    endcase
    if (rsp_i.kind != expected) begin
      env.fail($sformatf(
               "%s: response kind %s, expected %s",
               case_of(
                   entry, rsp_i.id
               ),
               rsp_i.kind.name(),
               expected.name()
               ));
    end
    if (rsp_i.err && !env.error_allowed(entry.op) && !atomic_error_allowed(entry.op)) begin
      env.fail($sformatf("%s: error response, none expected", case_of(entry, rsp_i.id)));
    end
    if (!rsp_i.err && request_malformed(entry.op)) begin
      env.fail($sformatf("%s: malformed request answered without err", case_of(entry, rsp_i.id)));
    end
    // The data of an error response is not defined
    if (!rsp_i.err && !(rsp_i.kind inside {RSP_LOAD, RSP_ATOMIC}) && rsp_i.data != '0) begin
      env.fail($sformatf("%s: data not zero", case_of(entry, rsp_i.id)));
    end

    case (entry.op.op)
      OP_LOAD: begin
        if (rsp_i.err) begin
          void'(env.model.load_drop(CORE, entry.accepted));
          env.load_errors++;
        end else begin
          verdict = env.model.load_check(CORE, entry.op.addr, entry.op.scope, entry.accepted,
                                         env.cycle, rsp_i.data);
          if (verdict != "") begin
            env.fail($sformatf("%s: %s", case_of(entry, rsp_i.id), verdict));
          end
          env.loads_checked++;
        end
        if (env.measuring) begin
          env.window_loads++;
        end
      end
      OP_STORE: begin
        if (rsp_i.err) begin
          env.model.store_drop(CORE, entry.store, entry.op.addr, entry.accepted);
          env.store_errors++;
        end else begin
          env.model.store_answer(entry.store, env.cycle);
          env.stores_answered++;
        end
      end
      OP_FENCE: begin
        check_fence(entry, rsp_i.id);
        fence_open = 1'b0;
        env.fences_answered++;
      end
      default: take_atomic(entry, rsp_i.id);
    endcase

    if (!rsp_i.err) begin
      env.streams[CORE].observe(entry.op, rsp_i.data);
    end
    pending[rsp_i.id] = null;
    free_ids.push_back(int'(rsp_i.id));
    env.outstanding[CORE]--;
    env.progress();
  endfunction

  // --------------------------------------------------------------------------
  // Atomics
  // --------------------------------------------------------------------------

  // Malformed atomics must fail, and a system atomic may fail when the far
  // end injects errors. A read error fails every request waiting on it.
  function automatic bit atomic_error_allowed(kd_tb_op_t op);
    if (op.op != OP_ATOMIC) begin
      return 1'b0;
    end
    return atomic_malformed(
        op
    ) || env.errors_expected || (op.scope == SCOPE_SYS && env.far_error_percent != 0);
  endfunction

  function automatic void take_atomic(kd_tb_pending entry, req_id_t id);
    kd_tb_op_t       op;
    kd_tb_far_record far;
    amo_data_t       old;
    amo_data_t       result;
    line_data_t      lanes;
    string           verdict;

    op = entry.op;
    if (atomic_malformed(op)) begin
      if (!rsp_i.err) begin
        env.fail($sformatf("%s: malformed atomic answered without err", case_of(entry, id)));
      end
      env.malformed_answered++;
      return;
    end

    lanes = amo_lanes(op.be);
    if (!rsp_i.err && (rsp_i.data & ~lanes) != '0) begin
      env.fail($sformatf("%s: data outside the word's lanes not zero", case_of(entry, id)));
    end
    old = amo_extract(rsp_i.data, op.be, op.size);

    // A system atomic's old value must come from a far atomic with the same
    // request. One that waited on a failed read fails without a far atomic.
    if (op.scope == SCOPE_SYS) begin
      far = env.far_claim(op, old, rsp_i.err);
      if (far == null && !(rsp_i.err && env.errors_expected)) begin
        env.fail($sformatf(
                 "%s: %s 0x%016h matches no far atomic performed for it",
                 case_of(
                     entry, id
                 ),
                 rsp_i.err ? "error response" : "old value",
                 old
                 ));
      end
    end

    if (rsp_i.err) begin
      env.model.atomic_drop(CORE, entry.store, op.addr, entry.accepted);
      env.atomic_errors++;
      return;
    end
    result = amo_result(op.amo, op.size, old, amo_extract(op.data, op.be, op.size), op.compare);
    verdict = env.model.atomic_answer(
        CORE,
        entry.store,
        op.addr,
        entry.accepted,
        env.cycle,
        rsp_i.data,
        amo_place(
            result, op.be, op.size)
    );
    if (verdict != "") begin
      env.fail($sformatf("%s: old value %s", case_of(entry, id), verdict));
    end
    env.atomics_answered++;
  endfunction

  // Responses of earlier requests may still follow a device release, but
  // every earlier store is known to be performed from its response on
  function automatic void check_fence(kd_tb_pending entry, req_id_t id);
    bit release_part;
    bit acquire_part;
    release_part = entry.op.fence inside {FENCE_REL, FENCE_ACQREL};
    acquire_part = entry.op.fence inside {FENCE_ACQ, FENCE_ACQREL};
    if (entry.op.scope == SCOPE_WG || request_malformed(entry.op)) begin
      return;
    end
    foreach (pending[other]) begin
      if (pending[other] != null && other != int'(id)) begin
        env.fences_overtaken++;
        if (release_part) begin
          env.model.store_performed(pending[other].store, env.cycle);
        end
      end
    end
    if (acquire_part) begin
      env.model.acquire_done(CORE, entry.accepted, entry.op.scope);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Acceptance
  // --------------------------------------------------------------------------

  function automatic void take_request();
    kd_tb_pending entry;
    if (fence_open) begin
      env.fail(
          $sformatf(
          "core %0d accepted %s while fence id 0x%02h was open", CORE, op_name(presented), fence_id
          ));
    end
    entry          = new();
    entry.op       = presented;
    entry.accepted = env.cycle;
    case (presented.op)
      OP_LOAD: env.model.load_accept(CORE, env.cycle);
      OP_STORE: begin
        entry.store = env.model.store_accept(CORE, presented.addr, presented.be, presented.data,
                                             env.cycle, presented.scope);
      end
      OP_FENCE: begin
        fence_open = 1'b1;
        fence_id   = req_o.id;
      end
      default: begin
        if (!atomic_malformed(presented)) begin
          entry.store = env.model.atomic_accept(
              CORE,
              presented.addr,
              presented.be,
              presented.scope == SCOPE_SYS,
              env.cycle,
              presented.amo,
              amo_extract(
                  presented.data, presented.be, presented.size)
          );
        end
      end
    endcase
    pending[req_o.id] = entry;
    env.outstanding[CORE]++;
    env.presenting[CORE] = 0;
  endfunction

  function automatic void present_next();
    kd_tb_op_t    op;
    kd_core_req_t request;
    if (free_ids.size() == 0 || env.outstanding[CORE] >= env.outstanding_limit) begin
      req_valid_o <= 1'b0;
      return;
    end
    if (!env.streams[CORE].next(op)) begin
      req_valid_o <= 1'b0;
      return;
    end
    presented       = op;
    request         = '0;
    request.op      = op.op;
    request.scope   = op.scope;
    request.fence   = op.fence;
    request.id      = req_id_t'(free_ids.pop_front());
    request.addr    = op.addr;
    request.be      = op.be;
    request.data    = op.data;
    request.amo     = op.amo;
    request.size    = op.size;
    request.compare = op.compare;
    req_valid_o <= 1'b1;
    req_o       <= request;
    env.presenting[CORE] = 1;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle behaviour
  // --------------------------------------------------------------------------

  // Responses are taken before acceptance, because a fence may complete at
  // the edge that accepts the next request.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_all();
      if (!env.hold_in_reset) begin
        req_valid_o <= 1'b0;
        env.presenting[CORE] = 0;
      end
    end else begin
      if (rsp_valid_i) begin
        take_response();
      end
      if (req_valid_o && req_ready_i) begin
        take_request();
      end
      if (!req_valid_o || req_ready_i) begin
        present_next();
      end
    end
  end

  // --------------------------------------------------------------------------
  // Port rules
  // --------------------------------------------------------------------------

  `KD_ASSERT(RequestHeld, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))

  always @(posedge clk_i) begin
    if (env.reset_age > 1 && req_ready_i) begin
      env.fail($sformatf("core %0d ready high in reset", CORE));
    end
    if (env.reset_age > 1 && rsp_valid_i) begin
      env.fail($sformatf("core %0d response valid in reset", CORE));
    end
  end

endmodule
