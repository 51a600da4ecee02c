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

  near_add_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_ADD && size_i == AMO_SIZE_32);
  near_add_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_ADD && size_i == AMO_SIZE_64);
  near_and_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_AND && size_i == AMO_SIZE_32);
  near_and_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_AND && size_i == AMO_SIZE_64);
  near_or_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_OR && size_i == AMO_SIZE_32);
  near_or_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_OR && size_i == AMO_SIZE_64);
  near_xor_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_XOR && size_i == AMO_SIZE_32);
  near_xor_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_XOR && size_i == AMO_SIZE_64);
  near_smin_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_SMIN && size_i == AMO_SIZE_32);
  near_smin_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_SMIN && size_i == AMO_SIZE_64);
  near_smax_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_SMAX && size_i == AMO_SIZE_32);
  near_smax_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_SMAX && size_i == AMO_SIZE_64);
  near_umin_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_UMIN && size_i == AMO_SIZE_32);
  near_umin_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_UMIN && size_i == AMO_SIZE_64);
  near_umax_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_UMAX && size_i == AMO_SIZE_32);
  near_umax_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_UMAX && size_i == AMO_SIZE_64);
  near_xchg_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_XCHG && size_i == AMO_SIZE_32);
  near_xchg_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_XCHG && size_i == AMO_SIZE_64);
  near_cas_32 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_CAS && size_i == AMO_SIZE_32);
  near_cas_64 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_go_i && near_i && amo_i == AMO_CAS && size_i == AMO_SIZE_64);

  // A far result passes the ALU to reach the line
  far_result :
  cover property (@(posedge clk_i) disable iff (!rst_ni) atomic_go_i && !near_i);

endmodule

bind kd_l2data kd_l2data_cover u_cover (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .atomic_go_i(d2_advance && d1_valid_q && d1_q.atomic),
  .near_i     (d1_q.read),
  .amo_i      (d1_q.amo),
  .size_i     (d1_q.size)
);
