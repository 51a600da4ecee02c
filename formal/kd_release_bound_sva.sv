// ============================================================================
// kd_release_bound_sva.sv
// System release answered within a bound at its slice
// ============================================================================

`include "kd_assert.svh"

// Checkers watch a few fields of wide port structs
/* verilator lint_off UNUSEDSIGNAL */

module kd_release_bound_sva
  import kd_pkg::*;
#(
  // Cycles from the release at the ingress to its acknowledgement
  parameter int unsigned BOUND = 64
) (
  input logic clk_i,
  input logic rst_ni,

  input logic     req_valid_i,
  input kd_xreq_t req_i,
  input logic     rsp_valid_i,
  input logic     rsp_ready_i,
  input kd_xrsp_t rsp_i,

  output logic [CORES-1:0] open_o
);

  localparam int unsigned AgeW = $clog2(BOUND + 2);

  typedef logic [AgeW-1:0] age_t;

  // --------------------------------------------------------------------------
  // Release age per core
  // --------------------------------------------------------------------------

  // An acquire is answered with the same kind. A core has one release open
  // at a time and sends no acquire while it is open, so an answer closes the
  // release if one is open
  logic [CORES-1:0] open_q;
  logic [      3:0] acquires_q[CORES];
  age_t             age_q     [CORES];

  for (genvar core = 0; core < CORES; core++) begin : g_core
    logic arrive;
    logic acquire;
    logic answer;

    assign arrive = req_valid_i && (req_i.op == XOP_SYS_REL) && (req_i.src == core_id_t'(core));
    assign acquire = req_valid_i && (req_i.op == XOP_SYS_ACQ) && (req_i.src == core_id_t'(core));
    assign answer = rsp_valid_i && rsp_ready_i && (rsp_i.kind == XRSP_FENCE)
        && (rsp_i.dst == core_id_t'(core));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[core]     <= 1'b0;
        acquires_q[core] <= '0;
        age_q[core]      <= '0;
      end else begin
        acquires_q[core] <= acquires_q[core] + 4'(acquire) - 4'(answer && !open_q[core]);
        if (answer && open_q[core]) begin
          open_q[core] <= 1'b0;
          age_q[core]  <= '0;
        end else if (arrive) begin
          open_q[core] <= 1'b1;
          age_q[core]  <= '0;
        end else if (open_q[core] && age_q[core] <= age_t'(BOUND)) begin
          age_q[core] <= age_q[core] + 1'b1;
        end
      end
    end

    // Answered only while open, and no later than BOUND cycles after arrival
    `KD_PROVE(AnswerOpen_A, !answer || open_q[core] || acquires_q[core] != '0)
    `KD_PROVE(ReleaseBound_A, !open_q[core] || age_q[core] < age_t'(BOUND))

`ifdef FORMAL
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
`ifdef KD_FV_REACH
        ReleaseAnswered_R : assert (!(answer && open_q[core]));
`else
        ReleaseAnswered_C : cover (answer && open_q[core]);
`endif
      end
    end
`endif
  end

  assign open_o = open_q;

endmodule

/* verilator lint_on UNUSEDSIGNAL */
