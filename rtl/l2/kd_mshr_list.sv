// ============================================================================
// kd_mshr_list.sv
// MSHR target store, fill offers and target re-issue
// ============================================================================

`include "kd_assert.svh"

module kd_mshr_list
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input line_addr_t    [L2_MSHRS-1:0] entry_addr_i,
  input l2_set_t       [L2_MSHRS-1:0] entry_set_i,
  input target_idx_t   [L2_MSHRS-1:0] entry_head_i,
  input target_count_t [L2_MSHRS-1:0] entry_tail_i,
  input amo_lane_t     [L2_MSHRS-1:0] entry_lane_i,
  input mshr_vec_t                    entry_err_i,
  input mshr_vec_t                    entry_merge_i,
  input mshr_vec_t                    reissue_wait_i,

  input logic         cmd_valid_i,
  // Only the command, entry, target and payload are read here
  // verilator lint_off UNUSEDSIGNAL
  input kd_mshr_cmd_t cmd_i,
  // verilator lint_on UNUSEDSIGNAL
  input logic         join_refetch_i,

  input  logic      fill_in_valid_i,
  output logic      fill_in_ready_o,
  input  kd_fill_t  fill_in_i,
  output logic      fill_valid_o,
  input  logic      fill_ready_i,
  output kd_l2_op_t fill_op_o,

  output logic      reissue_start_o,
  output mshr_id_t  reissue_id_o,
  output logic      target_valid_o,
  input  logic      target_ready_i,
  output kd_l2_op_t target_op_o,

  input  logic        far_start_i,
  input  mshr_id_t    far_start_id_i,
  output logic        far_free_o,
  output logic        far_load_o,
  output mshr_id_t    far_id_o,
  output amo_lane_t   far_lane_o,
  output logic        far_sent_o,
  output logic        far_req_valid_o,
  input  logic        far_req_ready_i,
  output kd_far_req_t far_req_o,
  input  logic        far_rsp_valid_i,
  output logic        far_rsp_ready_o,
  input  kd_far_rsp_t far_rsp_i,
  output logic        far_valid_o,
  input  logic        far_ready_i,
  output kd_l2_op_t   far_op_o
);

  localparam int unsigned PayloadW = $bits(kd_mshr_payload_t);

  typedef logic [PAYLOAD_ADDR_W-1:0] payload_addr_t;
  typedef logic [L2_TARGETS-1:0] slot_vec_t;

  typedef enum logic [1:0] {
    TARGET_IDLE = 2'd0,
    TARGET_READ = 2'd1,
    TARGET_LOAD = 2'd2,
    TARGET_SHOW = 2'd3
  } target_state_e;

  // The refetch mark changes after the join, so it is kept in flops
  typedef struct packed {
    kd_xop_e      op;
    kd_scope_e    scope;
    kd_amo_e      amo;
    kd_amo_size_e size;
    core_id_t     src;
    src_tag_t     tag;
  } stored_target_t;

  localparam int unsigned StoredW = $bits(stored_target_t);

  // --------------------------------------------------------------------------
  // Target store
  // --------------------------------------------------------------------------

  // One bank per list slot, addressed by the entry, so that a fill reads its
  // whole list in one cycle and a join writes only its own slot
  slot_vec_t      refetch_q     [  L2_MSHRS];
  slot_vec_t      bank_we;
  stored_target_t bank_wdata;
  stored_target_t bank_rdata    [L2_TARGETS];
  logic           store_re;
  mshr_id_t       store_raddr;
  slot_vec_t      store_clash;
  slot_vec_t      store_clash_q;
  target_idx_t    cmd_slot;
  logic           cmd_write;

  assign cmd_write        = cmd_valid_i && (cmd_i.cmd inside {MSHR_ALLOC, MSHR_JOIN});
  assign cmd_slot         = (cmd_i.cmd == MSHR_ALLOC) ? '0 : target_idx_t'(entry_tail_i[cmd_i.id]);

  assign bank_wdata.op    = cmd_i.target.op;
  assign bank_wdata.scope = cmd_i.target.scope;
  assign bank_wdata.amo   = cmd_i.target.amo;
  assign bank_wdata.size  = cmd_i.target.size;
  assign bank_wdata.src   = cmd_i.target.src;
  assign bank_wdata.tag   = cmd_i.target.tag;

  always_comb begin
    for (int unsigned slot = 0; slot < L2_TARGETS; slot++) begin
      bank_we[slot] = cmd_write && (cmd_slot == target_idx_t'(slot));
    end
  end

  assign store_clash = (store_re && cmd_i.id == store_raddr) ? bank_we : '0;

  for (genvar slot = 0; slot < L2_TARGETS; slot++) begin : g_bank
    kd_ram_1r1w #(
      .WIDTH(StoredW),
      .DEPTH(L2_MSHRS)
    ) u_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (store_re),
      .raddr_i(store_raddr),
      .rdata_o(bank_rdata[slot]),
      .we_i   (bank_we[slot]),
      .waddr_i(cmd_i.id),
      .wdata_i(bank_wdata)
    );
  end

  // Refetch marks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < L2_MSHRS; e++) begin
        refetch_q[e] <= '0;
      end
    end else if (cmd_valid_i) begin
      unique case (cmd_i.cmd)
        MSHR_ALLOC:   refetch_q[cmd_i.id] <= slot_vec_t'(cmd_i.target.refetch);
        MSHR_JOIN:    refetch_q[cmd_i.id][cmd_slot] <= join_refetch_i;
        MSHR_REFETCH: refetch_q[cmd_i.id][entry_head_i[cmd_i.id]] <= 1'b0;
        default:      ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Store read port
  // --------------------------------------------------------------------------

  // The re-issue and far request reads go with the payload read and come
  // first, then the far answer, then the fill count. Each reader takes the
  // data in the cycle after its own read.
  logic     payload_re;
  mshr_id_t payload_id;
  logic     far_rsp_read;
  mshr_id_t far_rsp_id;
  logic     far_rsp_grant;
  logic     count_want;
  logic     count_read;
  mshr_id_t count_id;

  assign far_rsp_grant = far_rsp_read && !payload_re;
  assign count_read    = count_want && !payload_re && !far_rsp_read;
  assign store_re      = payload_re || far_rsp_read || count_want;

  always_comb begin
    if (payload_re) begin
      store_raddr = payload_id;
    end else if (far_rsp_read) begin
      store_raddr = far_rsp_id;
    end else begin
      store_raddr = count_id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_clash_q <= '0;
    end else begin
      store_clash_q <= store_clash;
    end
  end

  // --------------------------------------------------------------------------
  // Fill count
  // --------------------------------------------------------------------------

  // A fill is taken into a count register while its list is read, and goes
  // on to the offer queue in the next cycle with k and the requesters of its
  // leading loads. A fill held there by a full queue, or whose read lost the
  // port, reads its list again. The tail is sampled with the read because a
  // join in that cycle writes past it.
  logic          stage_valid_q;
  logic          stage_read_q;
  kd_fill_t      stage_fill_q;
  target_count_t stage_tail_q;
  logic          stage_push;
  logic          stage_free;
  logic          stage_take;
  logic          offer_ready;
  kd_l2_op_t     fill_in_op;
  target_idx_t   fill_head;
  slot_vec_t     fill_refetch;

  assign stage_push      = stage_valid_q && stage_read_q && offer_ready;
  assign stage_free      = !stage_valid_q || stage_push;
  assign stage_take      = fill_in_valid_i && stage_free;
  assign fill_in_ready_o = stage_free;
  assign count_want      = stage_take || (stage_valid_q && !stage_push);
  assign count_id        = stage_take ? fill_in_i.id : stage_fill_q.id;
  assign fill_head       = entry_head_i[stage_fill_q.id];
  assign fill_refetch    = refetch_q[stage_fill_q.id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_read_q  <= 1'b0;
      stage_fill_q  <= '0;
      stage_tail_q  <= '0;
    end else begin
      if (stage_take) begin
        stage_valid_q <= 1'b1;
        stage_fill_q  <= fill_in_i;
      end else if (stage_push) begin
        stage_valid_q <= 1'b0;
      end
      stage_read_q <= count_read;
      if (count_read) begin
        stage_tail_q <= entry_tail_i[count_id];
      end
    end
  end

  always_comb begin
    fill_in_op            = '0;
    fill_in_op.source     = SOURCE_FILL;
    fill_in_op.set        = entry_set_i[stage_fill_q.id];
    fill_in_op.bank_write = entry_merge_i[stage_fill_q.id];
    fill_in_op.op         = XOP_READ;
    fill_in_op.mshr       = stage_fill_q.id;
    fill_in_op.addr       = entry_addr_i[stage_fill_q.id];
    fill_in_op.data       = stage_fill_q.data;
    fill_in_op.err        = stage_fill_q.err;
    for (int unsigned k = 0; k < L2_TARGETS; k++) begin
      automatic int unsigned slot = 32'(fill_head) + k;
      automatic target_idx_t index = target_idx_t'(slot);
      if (slot < 32'(stage_tail_q) && fill_in_op.credits == target_count_t'(k)
          && bank_rdata[index].op == XOP_READ && !fill_refetch[index]) begin
        fill_in_op.credits     = fill_in_op.credits + 1'b1;
        fill_in_op.dest[k].src = bank_rdata[index].src;
        fill_in_op.dest[k].tag = bank_rdata[index].tag;
      end
    end
  end

  kd_fifo #(
    .T    (kd_l2_op_t),
    .DEPTH(2)
  ) u_fill_offers (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (stage_valid_q && stage_read_q),
    .in_ready_o (offer_ready),
    .in_data_i  (fill_in_op),
    .out_valid_o(fill_valid_o),
    .out_ready_i(fill_ready_i),
    .out_data_o (fill_op_o),
    // verilator lint_off PINCONNECTEMPTY
    .count_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // --------------------------------------------------------------------------
  // Target re-issue
  // --------------------------------------------------------------------------

  // One target at a time per entry, and one payload read at a time overall.
  // The pick is registered before the payload and store reads, and the op is
  // formed from both in TARGET_LOAD.
  mshr_id_t         reissue_pick;
  logic             reissue_pick_valid;
  target_state_e    target_state_q;
  mshr_id_t         target_id_q;
  target_idx_t      target_slot_q;
  kd_mshr_payload_t payload_rdata;
  logic             payload_we;
  payload_addr_t    payload_waddr;
  payload_addr_t    payload_raddr;
  logic             far_read;
  stored_target_t   target_stored;
  kd_l2_op_t        target_op_d;
  kd_l2_op_t        target_op_q;
  // Only the grant index of the re-issue arbiter is used
  // verilator lint_off UNUSEDSIGNAL
  mshr_vec_t        reissue_grant;
  // verilator lint_on UNUSEDSIGNAL

  // The far request reads the payload port only while no target holds it
  assign reissue_start_o = (target_state_q == TARGET_IDLE) && reissue_pick_valid && !far_read;
  assign reissue_id_o    = reissue_pick;

  kd_rr_arb #(
    .N(L2_MSHRS)
  ) u_reissue_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (reissue_wait_i),
    .advance_i  (reissue_start_o),
    .gnt_o      (reissue_grant),
    .gnt_idx_o  (reissue_pick),
    .gnt_valid_o(reissue_pick_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_state_q <= TARGET_IDLE;
      target_id_q    <= '0;
      target_slot_q  <= '0;
    end else begin
      unique case (target_state_q)
        TARGET_IDLE: begin
          if (reissue_start_o) begin
            target_state_q <= TARGET_READ;
            target_id_q    <= reissue_pick;
          end
        end
        TARGET_READ: begin
          target_state_q <= TARGET_LOAD;
          target_slot_q  <= entry_head_i[target_id_q];
        end
        TARGET_LOAD: begin
          target_state_q <= TARGET_SHOW;
        end
        TARGET_SHOW: begin
          if (target_ready_i) begin
            target_state_q <= TARGET_IDLE;
          end
        end
        default: target_state_q <= TARGET_IDLE;
      endcase
    end
  end

  // An allocating atomic is re-issued or sent far from its payload, so the
  // first target is written too
  assign payload_re    = (target_state_q == TARGET_READ) || far_read;
  assign payload_id    = far_read ? far_id_o : target_id_q;
  assign payload_raddr = {payload_id, entry_head_i[payload_id]};
  assign payload_we    = cmd_write;
  assign payload_waddr = {cmd_i.id, cmd_slot};

  kd_ram_1r1w #(
    .WIDTH(PayloadW),
    .DEPTH(PAYLOAD_ROWS)
  ) u_payload (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (payload_re),
    .raddr_i(payload_raddr),
    .rdata_o(payload_rdata),
    .we_i   (payload_we),
    .waddr_i(payload_waddr),
    .wdata_i(cmd_i.payload)
  );

  assign target_stored  = bank_rdata[target_slot_q];
  assign target_valid_o = (target_state_q == TARGET_SHOW);
  assign target_op_o    = target_op_q;

  always_comb begin
    target_op_d            = '0;
    target_op_d.source     = SOURCE_TARGET;
    target_op_d.set        = entry_set_i[target_id_q];
    target_op_d.credits    = target_count_t'(1);
    target_op_d.bank_write = may_write_d2(target_stored.op, target_stored.scope, payload_rdata.be);
    target_op_d.op         = target_stored.op;
    target_op_d.scope      = target_stored.scope;
    target_op_d.amo        = target_stored.amo;
    target_op_d.size       = target_stored.size;
    target_op_d.src        = target_stored.src;
    target_op_d.tag        = target_stored.tag;
    target_op_d.refetch    = refetch_q[target_id_q][target_slot_q];
    target_op_d.addr       = entry_addr_i[target_id_q];
    target_op_d.be         = payload_rdata.be;
    target_op_d.data       = payload_rdata.data;
    target_op_d.compare    = payload_rdata.compare;
    target_op_d.mshr       = target_id_q;
    target_op_d.err        = entry_err_i[target_id_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_op_q <= '0;
    end else if (target_state_q == TARGET_LOAD) begin
      target_op_q <= target_op_d;
    end
  end

  // --------------------------------------------------------------------------
  // Far-atomic channel
  // --------------------------------------------------------------------------

  kd_mshr_target_t far_head;
  kd_mshr_target_t far_rsp_head;
  target_idx_t     far_head_slot;
  target_idx_t     far_rsp_slot;

  assign far_head_slot = entry_head_i[far_id_o];
  assign far_rsp_slot  = entry_head_i[far_rsp_id];

  always_comb begin
    far_head.op          = bank_rdata[far_head_slot].op;
    far_head.scope       = bank_rdata[far_head_slot].scope;
    far_head.amo         = bank_rdata[far_head_slot].amo;
    far_head.size        = bank_rdata[far_head_slot].size;
    far_head.src         = bank_rdata[far_head_slot].src;
    far_head.tag         = bank_rdata[far_head_slot].tag;
    far_head.refetch     = 1'b0;
    far_rsp_head.op      = bank_rdata[far_rsp_slot].op;
    far_rsp_head.scope   = bank_rdata[far_rsp_slot].scope;
    far_rsp_head.amo     = bank_rdata[far_rsp_slot].amo;
    far_rsp_head.size    = bank_rdata[far_rsp_slot].size;
    far_rsp_head.src     = bank_rdata[far_rsp_slot].src;
    far_rsp_head.tag     = bank_rdata[far_rsp_slot].tag;
    far_rsp_head.refetch = 1'b0;
  end

  kd_far u_far (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (far_start_i),
    .start_id_i     (far_start_id_i),
    .free_o         (far_free_o),
    .port_idle_i    (target_state_q == TARGET_IDLE),
    .read_o         (far_read),
    .id_o           (far_id_o),
    .line_i         (entry_addr_i[far_id_o]),
    .head_i         (far_head),
    .payload_i      (payload_rdata),
    .lane_valid_o   (far_load_o),
    .lane_o         (far_lane_o),
    .sent_o         (far_sent_o),
    .far_req_valid_o(far_req_valid_o),
    .far_req_ready_i(far_req_ready_i),
    .far_req_o      (far_req_o),
    .far_rsp_valid_i(far_rsp_valid_i),
    .far_rsp_ready_o(far_rsp_ready_o),
    .far_rsp_i      (far_rsp_i),
    .rsp_id_o       (far_rsp_id),
    .rsp_read_o     (far_rsp_read),
    .rsp_grant_i    (far_rsp_grant),
    .rsp_set_i      (entry_set_i[far_rsp_id]),
    .rsp_line_i     (entry_addr_i[far_rsp_id]),
    .rsp_lane_i     (entry_lane_i[far_rsp_id]),
    .rsp_head_i     (far_rsp_head),
    .far_valid_o    (far_valid_o),
    .far_ready_i    (far_ready_i),
    .far_op_o       (far_op_o)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  logic target_clean;
  logic far_clean;
  logic count_clean;
  logic far_loading;
  logic far_answering;
  logic far_rsp_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_rsp_read_q <= 1'b0;
    end else begin
      far_rsp_read_q <= far_rsp_grant;
    end
  end

  assign target_clean  = !store_clash_q[target_slot_q];
  assign far_clean     = !store_clash_q[far_head_slot];
  assign count_clean   = (store_clash_q & ~(slot_vec_t'(1) << target_idx_t'(stage_tail_q))) == '0;
  assign far_loading   = far_load_o;
  assign far_answering = far_valid_o && far_ready_i;

  `KD_ASSERT(PayloadRowApart_A, payload_re && payload_we |-> payload_raddr != payload_waddr)
  `KD_ASSERT(TargetReadClean_A, target_state_q == TARGET_LOAD |-> target_clean)
  `KD_ASSERT(FarReadClean_A, far_loading |-> far_clean)
  `KD_ASSERT(CountReadClean_A, stage_valid_q && stage_read_q |-> count_clean)
  `KD_ASSERT(StageHeld_A, stage_valid_q && !stage_push |=> stage_valid_q && $stable(stage_fill_q))
  `KD_ASSERT(OneReaderTakes_A, $onehot0({target_state_q == TARGET_LOAD, far_loading, stage_read_q,
                                         far_rsp_read_q}))
  `KD_ASSERT(TargetHeld_A, target_valid_o && !target_ready_i |=> target_valid_o && $stable
                           (target_op_o))
  `KD_ASSERT(FillHeld_A, fill_valid_o && !fill_ready_i |=> fill_valid_o && $stable(fill_op_o))
  `KD_ASSERT(FarAnswerHeld_A, far_valid_o && !far_answering |=> far_valid_o)

endmodule
