// ============================================================================
// kd_far.sv
// Far-atomic request and response channel of one slice
// ============================================================================

`include "kd_assert.svh"

module kd_far
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic             start_i,
  input  mshr_id_t         start_id_i,
  output logic             free_o,
  input  logic             port_idle_i,
  output logic             read_o,
  output mshr_id_t         id_o,
  input  line_addr_t       line_i,
  // The tag and refetch mark of a head target are not needed here
  // verilator lint_off UNUSEDSIGNAL
  input  kd_mshr_target_t  head_i,
  // verilator lint_on UNUSEDSIGNAL
  input  kd_mshr_payload_t payload_i,
  output logic             lane_valid_o,
  output amo_lane_t        lane_o,
  output logic             sent_o,

  output logic        far_req_valid_o,
  input  logic        far_req_ready_i,
  output kd_far_req_t far_req_o,
  input  logic        far_rsp_valid_i,
  output logic        far_rsp_ready_o,
  input  kd_far_rsp_t far_rsp_i,

  output mshr_id_t        rsp_id_o,
  output logic            rsp_read_o,
  input  logic            rsp_grant_i,
  input  l2_set_t         rsp_set_i,
  input  line_addr_t      rsp_line_i,
  input  amo_lane_t       rsp_lane_i,
  // verilator lint_off UNUSEDSIGNAL
  input  kd_mshr_target_t rsp_head_i,
  // verilator lint_on UNUSEDSIGNAL
  output logic            far_valid_o,
  input  logic            far_ready_i,
  output kd_l2_op_t       far_op_o
);

  typedef enum logic [1:0] {
    FAR_IDLE = 2'd0,
    FAR_READ = 2'd1,
    FAR_LOAD = 2'd2,
    FAR_HOLD = 2'd3
  } far_state_e;

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------

  // One request is formed at a time. The payload is read when the MSHR
  // payload port is free, captured in the next cycle because the RAM output
  // is not held, and kept on the channel until taken.
  far_state_e  state_q;
  mshr_id_t    id_q;
  kd_far_req_t req_q;
  amo_data_t   compare;

  assign free_o = (state_q == FAR_IDLE);
  assign read_o = (state_q == FAR_READ) && port_idle_i;
  assign id_o = id_q;
  assign lane_valid_o = (state_q == FAR_LOAD);
  assign lane_o = amo_lane_of(payload_i.be);
  assign sent_o = far_req_valid_o && far_req_ready_i;
  assign far_req_valid_o = (state_q == FAR_HOLD);
  assign far_req_o = req_q;

  assign compare = (head_i.size == AMO_SIZE_64) ? payload_i.compare
                                                : {32'h0, payload_i.compare[31:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FAR_IDLE;
      id_q    <= '0;
      req_q   <= '0;
    end else begin
      unique case (state_q)
        FAR_IDLE: begin
          if (start_i) begin
            state_q <= FAR_READ;
            id_q    <= start_id_i;
          end
        end
        FAR_READ: begin
          if (read_o) begin
            state_q <= FAR_LOAD;
          end
        end
        FAR_LOAD: begin
          state_q       <= FAR_HOLD;
          req_q.id      <= id_q;
          req_q.addr    <= {line_i, lane_o, 2'b00};
          req_q.amo     <= head_i.amo;
          req_q.size    <= head_i.size;
          req_q.operand <= amo_word(payload_i.data, payload_i.be, head_i.size);
          req_q.compare <= compare;
        end
        FAR_HOLD: begin
          if (far_req_ready_i) begin
            state_q <= FAR_IDLE;
          end
        end
        default: state_q <= FAR_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------

  // A response enters the pipeline as a far op with the atomic's own fields
  // and the old value copied to every lane of its size. The head target of
  // the queue head is read from the target store while the offer register is
  // empty, and the op is formed in the next cycle, when the read data is
  // valid. The ready of kd_l2tag moves nothing but that register.
  kd_far_rsp_t rsp_head;
  logic        rsp_valid;
  logic        rsp_take;
  logic        rsp_read_q;
  amo_data_t   old_word;
  kd_l2_op_t   far_op_d;
  logic        far_valid_q;
  kd_l2_op_t   far_op_q;

  assign rsp_read_o = rsp_valid && !far_valid_q && !rsp_read_q;
  assign rsp_take   = rsp_read_q;

  kd_fifo #(
    .T    (kd_far_rsp_t),
    .DEPTH(2)
  ) u_rsp_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (far_rsp_valid_i),
    .in_ready_o (far_rsp_ready_o),
    .in_data_i  (far_rsp_i),
    .out_valid_o(rsp_valid),
    .out_ready_i(rsp_take),
    .out_data_o (rsp_head),
    // verilator lint_off PINCONNECTEMPTY
    .count_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  assign rsp_id_o = rsp_head.id;
  assign old_word = (rsp_head_i.size == AMO_SIZE_64) ? rsp_head.data : {32'h0, rsp_head.data[31:0]};

  always_comb begin
    far_op_d         = '0;
    far_op_d.source  = SOURCE_FAR;
    far_op_d.set     = rsp_set_i;
    far_op_d.credits = target_count_t'(1);
    far_op_d.op      = XOP_ATOMIC;
    far_op_d.scope   = rsp_head_i.scope;
    far_op_d.amo     = rsp_head_i.amo;
    far_op_d.size    = rsp_head_i.size;
    far_op_d.src     = rsp_head_i.src;
    far_op_d.tag     = rsp_head_i.tag;
    far_op_d.addr    = rsp_line_i;
    far_op_d.be      = amo_be_of(rsp_lane_i, rsp_head_i.size);
    far_op_d.data    = amo_spread(old_word, rsp_head_i.size);
    far_op_d.mshr    = rsp_head.id;
    far_op_d.err     = rsp_head.err;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_read_q <= 1'b0;
    end else begin
      rsp_read_q <= rsp_read_o && rsp_grant_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_valid_q <= 1'b0;
      far_op_q    <= '0;
    end else if (rsp_take) begin
      far_valid_q <= 1'b1;
      far_op_q    <= far_op_d;
    end else if (far_ready_i) begin
      far_valid_q <= 1'b0;
    end
  end

  assign far_valid_o = far_valid_q;
  assign far_op_o    = far_op_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `KD_ASSERT(RequestHeld_A, far_req_valid_o && !far_req_ready_i |=> far_req_valid_o && $stable
                            (far_req_o))
  `KD_ASSERT(StartWhenFree_A, start_i |-> free_o)
  `KD_ASSERT(SystemAtomicHead_A,
             lane_valid_o |-> head_i.op == XOP_ATOMIC && head_i.scope == SCOPE_SYS)
  `KD_ASSERT(AnswerHead_A,
             rsp_take |-> rsp_head_i.op == XOP_ATOMIC && rsp_head_i.scope == SCOPE_SYS)
  `KD_ASSERT(AnswerRead_A, rsp_read_q |-> rsp_valid && !far_valid_q)
  `KD_ASSERT(GrantRequested_A, rsp_grant_i |-> rsp_read_o)
  `KD_ASSERT(WellFormed_A, lane_valid_o |-> amo_be_ok(payload_i.be, head_i.size))
  `KD_ASSERT(FarOpHeld_A, far_valid_o && !far_ready_i |=> far_valid_o && $stable(far_op_o))
  `KD_ASSERT(TakenWhenOffered_A, far_ready_i |-> far_valid_o)

endmodule
