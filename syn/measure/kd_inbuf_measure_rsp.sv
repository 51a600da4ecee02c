// ============================================================================
// kd_inbuf_measure_rsp.sv
// Response-side crossbar input buffer for unit synthesis
// ============================================================================

`include "kd_assert.svh"

module kd_inbuf_measure_rsp
  import kd_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 enable_i,
  input  logic                 in_valid_i,
  output logic                 in_ready_o,
  input  kd_xrsp_t             in_data_i,
  input  core_id_t             in_dst_i,
  output logic     [CORES-1:0] head_valid_o,
  input  logic     [CORES-1:0] pop_i,
  output kd_xrsp_t             read_data_o
);

  kd_xbar_inbuf #(
    .T      (kd_xrsp_t),
    .OUTPUTS(CORES),
    .DEPTH  (XBAR_IN_DEPTH)
  ) u_inbuf (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .enable_i    (enable_i),
    .in_valid_i  (in_valid_i),
    .in_ready_o  (in_ready_o),
    .in_data_i   (in_data_i),
    .in_dst_i    (in_dst_i),
    .head_valid_o(head_valid_o),
    .pop_i       (pop_i),
    .read_data_o (read_data_o)
  );

endmodule
