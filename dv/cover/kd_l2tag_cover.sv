// ============================================================================
// kd_l2tag_cover.sv
// Cover points of the slice tag pipeline
// ============================================================================

module kd_l2tag_cover
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic             clk_i,
  input logic             rst_ni,
  input logic             scrub_locked_i,
  input logic             scrub_held_i,
  input logic             fill_short_i,
  input logic             core_reserved_i,
  input logic             fill_valid_i,
  input logic             fill_taken_i,
  input kd_l2_op_t        fill_op_i,
  input logic             core_taken_i,
  input kd_l2_op_t        core_op_i,
  input logic       [4:0] other_valid_i,
  input logic       [4:0] other_ready_i,
  input logic             counted_i,
  input logic             credit_take_i,
  input logic             allocate_i,
  input logic             victim_valid_i,
  input line_addr_t       victim_line_i
);

  // --------------------------------------------------------------------------
  // Ops taken at P0, by stage
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    KIND_OTHER,
    KIND_LOAD,
    KIND_STORE,
    KIND_FILL
  } kind_e;

  typedef struct packed {
    logic       valid;
    kind_e      kind;
    l2_set_t    set;
    line_addr_t line;
    logic       bank_write;
    logic       passed;
    logic       evicts;
    logic       allocates;
    logic       victim_known;
    line_addr_t victim;
  } entry_t;

  localparam int unsigned Depth = 6;

  entry_t taken;
  entry_t stage_q[1:Depth];
  entry_t stage_d[1:Depth];

  always_comb begin
    taken = '0;
    if (fill_taken_i) begin
      taken.valid      = 1'b1;
      taken.kind       = KIND_FILL;
      taken.set        = fill_op_i.set;
      taken.line       = fill_op_i.addr;
      taken.bank_write = fill_op_i.bank_write;
      taken.passed     = 1'b1;
    end else if (core_taken_i) begin
      taken.valid = 1'b1;
      taken.kind       = (core_op_i.op == XOP_READ) ? KIND_LOAD :
          (core_op_i.op == XOP_WRITE) ? KIND_STORE : KIND_OTHER;
      taken.set = core_op_i.set;
      taken.line = core_op_i.addr;
      taken.bank_write = core_op_i.bank_write;
    end else if ((other_valid_i & other_ready_i) != '0) begin
      taken.valid = 1'b1;
    end
  end

  // A write-back credit is taken at P3, and the hit or miss count, the MSHR
  // allocation and the victim of the data op come at P4
  always_comb begin
    stage_d[1] = taken;
    for (int unsigned stage = 2; stage <= Depth; stage++) begin
      stage_d[stage] = stage_q[stage-1];
    end
    stage_d[4].evicts       = stage_q[3].evicts || credit_take_i;
    stage_d[5].passed       = stage_q[4].passed || counted_i;
    stage_d[5].allocates    = allocate_i;
    stage_d[5].victim_known = victim_valid_i;
    stage_d[5].victim       = victim_line_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '{default: '0};
    end else begin
      stage_q <= stage_d;
    end
  end

  // --------------------------------------------------------------------------
  // Follow pairs
  // --------------------------------------------------------------------------

  // The follower is in P4 and the older op two stages ahead of it. A core op
  // without a hit or miss count at P4 was replayed.
  entry_t follower;
  entry_t older;
  logic   pair;

  always_comb begin
    follower = stage_q[4];
    older = stage_q[6];
    follower.passed = stage_q[4].passed || counted_i;
    pair = follower.valid && older.valid && follower.kind != KIND_OTHER
        && older.kind != KIND_OTHER && follower.set == older.set
        && follower.line != older.line && !older.bank_write && follower.passed
        && older.passed;
  end

  // --------------------------------------------------------------------------
  // Fill yield
  // --------------------------------------------------------------------------

  // A fill offered beside a core follower, with no other source offered, no
  // op of its set and no setless op in P1 to P3 and no writer in P2, is
  // refused while the core op is taken, and is taken in the next cycle
  logic       core_follows;
  logic       fill_set_free;
  logic       yield_q;
  line_addr_t yield_line_q;

  always_comb begin
    core_follows = core_taken_i && taken.kind != KIND_OTHER && stage_q[2].valid
        && stage_q[2].kind != KIND_OTHER && stage_q[2].set == core_op_i.set
        && stage_q[2].line != core_op_i.addr && !stage_q[2].bank_write;
    fill_set_free = fill_op_i.set != core_op_i.set;
    for (int unsigned stage = 1; stage <= 3; stage++) begin
      if (stage_q[stage].valid && (stage_q[stage].kind == KIND_OTHER
                                   || stage_q[stage].set == fill_op_i.set)) begin
        fill_set_free = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      yield_q      <= 1'b0;
      yield_line_q <= '0;
    end else begin
      yield_q      <= fill_valid_i && !fill_taken_i && core_follows && fill_set_free
          && (other_valid_i == '0);
      yield_line_q <= fill_op_i.addr;
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  scrub_on_locked_way :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_locked_i);
  scrub_held_by_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_held_i);
  fill_short_of_credits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_short_i);
  core_behind_reserved_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_short_i && core_reserved_i);

  follow_load_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pair && older.kind == KIND_LOAD && follower.kind == KIND_LOAD);
  follow_load_store :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pair && older.kind == KIND_LOAD && follower.kind == KIND_STORE);
  follow_load_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pair && older.kind == KIND_LOAD && follower.kind == KIND_FILL);
  follow_store_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pair && older.kind == KIND_STORE && follower.kind == KIND_LOAD);
  follow_store_store :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pair && older.kind == KIND_STORE && follower.kind == KIND_STORE);
  follow_store_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pair && older.kind == KIND_STORE && follower.kind == KIND_FILL);
  follow_fill_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pair && older.kind == KIND_FILL && follower.kind == KIND_LOAD);
  follow_fill_store :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pair && older.kind == KIND_FILL && follower.kind == KIND_STORE);
  follow_fill_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pair && older.kind == KIND_FILL && follower.kind == KIND_FILL);
  follow_behind_allocation :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair && older.allocates);
  follow_behind_dirty_victim :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair && older.evicts);
  follow_on_victim_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  pair && older.evicts && older.victim_known && follower.line == older.victim);
  fill_yield :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  yield_q && fill_taken_i && fill_op_i.addr == yield_line_q);

endmodule

bind kd_l2tag kd_l2tag_cover u_cover (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .scrub_locked_i (p3_valid_q && action.scrub && (p3_lookup_q.locked != '0)),
  .scrub_held_i   (scrub_valid_i && !(scrub_open && !(urgent && scrub_blocked))),
  .fill_short_i   (fill_valid_i && !fill_ready_o && (32'(rsp_credits_o) < 32'(fill_op_i.credits))),
  .core_reserved_i(core_valid_i && !core_ready_o && (rsp_credits_o != '0)),
  .fill_valid_i   (fill_valid_i),
  .fill_taken_i   (fill_valid_i && fill_ready_o),
  .fill_op_i      (fill_op_i),
  .core_taken_i   (core_valid_i && core_ready_o),
  .core_op_i      (core_op_i),
  .other_valid_i  ({target_valid_i, far_valid_i, maint_valid_i, scrub_valid_i, delayed_valid_i}),
  .other_ready_i  ({target_ready_o, far_ready_o, maint_ready_o, scrub_ready_o, delayed_ready_o}),
  .counted_i      (stat_hit_o || stat_miss_o),
  .credit_take_i  (wb_credit_take_o),
  .allocate_i     (mshr_cmd_valid_o && (mshr_cmd_o.cmd == MSHR_ALLOC)),
  .victim_valid_i (dop_valid_o && dop_o.evict),
  .victim_line_i  (dop_o.evict_addr)
);
