// ============================================================================
// kd_l2data_cover.sv
// Cover points of slice atomics
// ============================================================================

module kd_l2data_cover
  import kd_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input logic         atomic_go_i,
  input logic         near_i,
  input kd_amo_e      amo_i,
  input kd_amo_size_e size_i
);

  // --------------------------------------------------------------------------
  // Operations performed in the slice, each at both sizes
  // --------------------------------------------------------------------------

  for (genvar code = 0; code < 10; code++) begin : g_amo
    near_32: cover property (@(posedge clk_i) disable iff (!rst_ni)
      atomic_go_i && near_i && amo_i == kd_amo_e'(code) && size_i == AMO_SIZE_32);
    near_64: cover property (@(posedge clk_i) disable iff (!rst_ni)
      atomic_go_i && near_i && amo_i == kd_amo_e'(code) && size_i == AMO_SIZE_64);
  end

  // A far result passes the ALU to reach the line
  far_result: cover property (@(posedge clk_i) disable iff (!rst_ni) atomic_go_i && !near_i);

endmodule

bind kd_l2data kd_l2data_cover u_cover (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .atomic_go_i(d2_advance && d1_valid_q && d1_q.atomic),
  .near_i     (d1_q.read),
  .amo_i      (d1_q.amo),
  .size_i     (d1_q.size)
);
