// ============================================================================
// kd_maint_wait_sva.sv
// Maintenance op contract of the release bound
// ============================================================================

`include "kd_assert.svh"

module kd_maint_wait_sva
  import kd_pkg::*;
  import kd_l2_pkg::*;
#(
  // verilog_format: off
  parameter int unsigned WAIT_MAX = MAINT_WAIT + URGENT_WAIT,
  parameter int unsigned DONE_LAT = 7,
  parameter int unsigned SCAN_LAT = 4
  // verilog_format: on
) (
  input logic clk_i,
  input logic rst_ni,

  input logic      head_valid_i,
  input logic      head_ready_i,
  input logic      hold_i,
  input logic      taken_i,
  input kd_l2_op_t op_i,
  input logic      done_i,
  input logic      scan_valid_i,
  input l2_set_t   scan_set_i
);

  localparam int unsigned WaitW = $clog2(WAIT_MAX + 2);

  typedef logic [WaitW-1:0] wait_t;

  // --------------------------------------------------------------------------
  // Wait at the head
  // --------------------------------------------------------------------------

  // Only cycles in which the op has its write-back credit and no write-back
  // hold count, because memory in simulation may keep every credit for far
  // longer than the maintenance wait
  wait_t wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!head_valid_i || taken_i) begin
      wait_q <= '0;
    end else if (head_ready_i && !hold_i && wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  `KD_PROVE(MaintWait_A, !(head_valid_i && 32'(wait_q) >= WAIT_MAX) || taken_i)

  // --------------------------------------------------------------------------
  // Scan report and completion
  // --------------------------------------------------------------------------

  logic                   scan_taken;
  logic    [DONE_LAT-1:0] done_line_q;
  logic    [SCAN_LAT-1:0] scan_line_q;
  l2_set_t                scan_sets_q [SCAN_LAT];

  assign scan_taken = taken_i && (op_i.maint inside {MAINT_SCAN_SYS, MAINT_SCAN_FLUSH,
                                                     MAINT_SCAN_INVAL});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_line_q <= '0;
      scan_line_q <= '0;
      for (int unsigned stage = 0; stage < SCAN_LAT; stage++) begin
        scan_sets_q[stage] <= '0;
      end
    end else begin
      done_line_q    <= {done_line_q[DONE_LAT-2:0], taken_i};
      scan_line_q    <= {scan_line_q[SCAN_LAT-2:0], scan_taken};
      scan_sets_q[0] <= op_i.set;
      for (int unsigned stage = 1; stage < SCAN_LAT; stage++) begin
        scan_sets_q[stage] <= scan_sets_q[stage-1];
      end
    end
  end

  `KD_PROVE(MaintDoneLat_A, done_i == done_line_q[DONE_LAT-1])
  `KD_PROVE(ScanLat_A, scan_valid_i == scan_line_q[SCAN_LAT-1])
  `KD_PROVE(ScanSet_A, !scan_valid_i || scan_set_i == scan_sets_q[SCAN_LAT-1])

endmodule
