// ============================================================================
// kd_slice_order_sva.sv
// Same-address order of one source through the slice
// ============================================================================

`include "kd_assert.svh"

// Checkers watch a few fields of wide port structs
/* verilator lint_off UNUSEDSIGNAL */

module kd_slice_order_sva
  import kd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Tracked pair, taken at the ingress in this order from one source to one
  // line. The second store's value is known to be unique when unique_i is set.
  input logic                first_pick_i,
  input logic                second_pick_i,
  input logic [OFFSET_W-1:0] track_lane_i,
  input logic                unique_i,

  input logic     req_valid_i,
  input kd_xreq_t req_i,
  input logic     rsp_valid_i,
  input logic     rsp_ready_i,
  input kd_xrsp_t rsp_i,

  // A write refused by memory loses its bytes, so a load after it may read
  // the older value
  input logic write_error_i,

  output logic first_open_o,
  output logic second_open_o,
  output logic first_done_o,
  output logic second_done_o
);

  typedef struct packed {
    kd_xop_e    op;
    src_tag_t   tag;
    logic       has_byte;
    logic [7:0] value;
  } track_t;

  // --------------------------------------------------------------------------
  // Tracked requests
  // --------------------------------------------------------------------------

  logic             first_in_q;
  logic             second_in_q;
  logic             first_done_q;
  logic             first_err_q;
  logic             second_done_q;
  logic             between_q;
  logic             lost_q;
  core_id_t         src_q;
  line_addr_t       line_q;
  track_t           first_q;
  track_t           second_q;
  track_t           picked;
  logic             rsp_fire;
  logic             first_rsp;
  logic             second_rsp;
  logic             byte_store;
  logic       [7:0] rsp_byte;

  always_comb begin
    picked          = '0;
    picked.op       = req_i.op;
    picked.tag      = req_i.tag;
    picked.has_byte = (req_i.op == XOP_WRITE) && req_i.be[track_lane_i];
    picked.value    = req_i.data[8*track_lane_i+:8];
  end

  assign rsp_fire   = rsp_valid_i && rsp_ready_i && (rsp_i.kind != XRSP_FENCE)
      && (rsp_i.dst == src_q);
  assign first_rsp = rsp_fire && first_in_q && !first_done_q && (rsp_i.tag == first_q.tag);
  assign second_rsp = rsp_fire && second_in_q && !second_done_q && !first_rsp
      && (rsp_i.tag == second_q.tag);
  assign rsp_byte = rsp_i.data[8*track_lane_i+:8];
  assign byte_store = req_valid_i && (req_i.op inside {XOP_WRITE, XOP_ATOMIC})
      && (req_i.addr == line_q) && req_i.be[track_lane_i];

  assign first_open_o = first_in_q;
  assign second_open_o = second_in_q;
  assign first_done_o = first_done_q;
  assign second_done_o = second_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_in_q    <= 1'b0;
      second_in_q   <= 1'b0;
      first_done_q  <= 1'b0;
      first_err_q   <= 1'b0;
      second_done_q <= 1'b0;
      between_q     <= 1'b0;
      lost_q        <= 1'b0;
      src_q         <= '0;
      line_q        <= '0;
      first_q       <= '0;
      second_q      <= '0;
    end else begin
      if (first_rsp) begin
        first_done_q <= 1'b1;
        first_err_q  <= rsp_i.err;
      end
      if (second_rsp) begin
        second_done_q <= 1'b1;
      end
      if (first_in_q && !second_in_q && byte_store && !second_pick_i) begin
        between_q <= 1'b1;
      end
      if (write_error_i) begin
        lost_q <= 1'b1;
      end
      if (second_pick_i) begin
        second_in_q   <= 1'b1;
        second_done_q <= 1'b0;
        second_q      <= picked;
      end
      if (first_pick_i) begin
        first_in_q    <= 1'b1;
        first_done_q  <= 1'b0;
        first_err_q   <= 1'b0;
        second_in_q   <= 1'b0;
        second_done_q <= 1'b0;
        between_q     <= 1'b0;
        lost_q        <= write_error_i;
        src_q         <= req_i.src;
        line_q        <= req_i.addr;
        first_q       <= picked;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // The second is answered after the first, a load after a store of the pair
  // returns the stored byte, and a load before a store never sees it. A
  // malformed atomic is answered with err at once and changes nothing, so an
  // answer with err may come early. A store answered with err has no effect,
  // for example one that waited on a failed read, so the load after it may
  // return the older byte.
  `KD_PROVE(SecondAfterFirst_A, !second_rsp || first_done_q || rsp_i.err)
  `KD_PROVE(
      LoadSeesStore_A,
      !(second_rsp && (second_q.op == XOP_READ) && first_q.has_byte && !first_err_q && !between_q && !lost_q && !rsp_i.err) || (rsp_byte == first_q.value))
  `KD_PROVE(
      LoadMissesLater_A,
      !(first_rsp && (first_q.op == XOP_READ) && second_in_q && second_q.has_byte && unique_i && !rsp_i.err) || (rsp_byte != second_q.value))

`ifndef FORMAL
`ifndef SYNTHESIS
  // Printed at the falling edge, ahead of the assertion at the next rising one
  always @(negedge clk_i) begin
    if (rst_ni && second_rsp && !first_done_q && !rsp_i.err) begin
      $display("%m: src %0d line %h first %s tag %h, second %s tag %h answered first", src_q,
               line_q, first_q.op.name(), first_q.tag, second_q.op.name(), second_q.tag);
    end
  end
`endif
`endif

  // Reach of the checks, for the cover task of the proof
`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
`ifdef KD_FV_REACH
`ifdef KD_FV_REACH_MISS
      LoadBeforeStore_R :
      assert (!(first_rsp && (first_q.op == XOP_READ) && second_in_q && second_q.has_byte));
`else
`ifndef KD_FV_REACH_LATE
      SecondAnswered_R : assert (!second_rsp);
`endif
      LoadAfterStore_R : assert (!(second_rsp && (second_q.op == XOP_READ) && first_q.has_byte));
`endif
`else
      SecondAnswered_C : cover (second_rsp);
      LoadAfterStore_C : cover (second_rsp && (second_q.op == XOP_READ) && first_q.has_byte);
      LoadBeforeStore_C :
      cover (first_rsp && (first_q.op == XOP_READ) && second_in_q && second_q.has_byte);
`endif
    end
  end
`endif

endmodule

/* verilator lint_on UNUSEDSIGNAL */
